// Dispatcher types: the checked job record that the dispatcher keeps from its window to the
// engine header, the read commands and the retire path, a window job's copy of its slot table
// entry, and the kinds of issue.
//
// Function: shared by hce_disp, hce_disp_win and the dispatcher checkers. Latency and
// handshakes: none.

`default_nettype none

package hce_disp_pkg;

  import hce_pkg::*;

  // A checked job: the descriptor fields the dispatcher and the engine need, the check's
  // status, and the class decoded from it.
  typedef struct packed {
    job_id_t               id;
    status_e               status;     // ST_OK or the first failed descriptor check
    logic                  core_job;   // it runs on a core (checks passed, not OP_NOP)
    logic                  pairable;   // core job, OP_HASH, SHA-224/256, FLAG_NO_PAIR clear
    logic                  seq_pair;   // SHA-256 plain chain or tree, no FLAG_NO_PAIR (see disp)
    logic                  part;       // core job that uses its context slot (ctx_slot)
    logic                  seq_ctx;    // ... a chain or tree job with SEQ_PRE_CTX, not a part
    logic                  fence;      // FLAG_FENCE
    logic                  keep_ctx;   // FLAG_KEEP_CTX
    logic                  hmac;       // FLAG_HMAC of an OP_INIT: an HMAC session
    logic [7:0]            opcode;
    logic [7:0]            mode;
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [CTX_W-1:0]      ctx_slot;
    logic [ADDR_W-1:0]     src_addr;
    logic [LEN_W-1:0]      src_len;
    logic [ADDR_W-1:0]     dst_addr;
    logic [LEN_W-1:0]      out_len;    // effective output bytes (digest size for 0)
    logic [TAG_W-1:0]      tag;
    logic [ADDR_W-1:0]     cust_addr;  // N and S, customization modes only
    logic [15:0]           n_len;      // 0 unless a customization mode
    logic [15:0]           s_len;      // 0 unless a customization mode
    logic [16:0]           cust_len;   // n_len + s_len (chain: prefix and template bytes)
    logic                  cust_rd;    // cust_len is not 0: a read precedes the message
    logic [255:0]          view;       // OP_CHAIN, OP_TREE: descriptor bytes 32..63, else 0
    logic                  spill;      // OP_TREE whose node stack may spill: holds its core
  } disp_job_t;

  // Parts of multi-part sessions: the opcodes that use the job's context slot.
  function automatic logic opcode_is_part(opcode_e opcode);
    return (opcode == OP_INIT) || (opcode == OP_UPDATE) || (opcode == OP_FINAL) ||
           (opcode == OP_SQUEEZE) || (opcode == OP_CLEAR);
  endfunction

  // Parts in flight on one context slot: 0 to MaxJobs (at most 4).
  localparam int unsigned SLOT_HELD_W = 3;

  // One slot table entry as a window job keeps it: a copy of its slot's entry, looked up once
  // as the job enters the window and then updated with the table's own events.
  typedef struct packed {
    logic [SLOT_HELD_W-1:0] held;        // parts in flight
    logic [QUEUE_W-1:0]     hold_queue;  // queue of the holders
    logic [CORE_W-1:0]      hold_core;   // core of the holders
  } slot_ent_t;

  // What the issue stage does with the job or jobs the window picked.
  typedef enum logic [1:0] {
    ISS_DIRECT = 2'd0,  // completion without a core (failed check, OP_NOP)
    ISS_WHOLE  = 2'd1,  // whole-core job (paired = 0) in lane 0, both lanes held
    ISS_PAIR   = 2'd2,  // two dual-lane jobs, lane 0 then lane 1, as consecutive headers
    ISS_LANE   = 2'd3   // one dual-lane job (paired = 1) into one free lane
  } iss_kind_e;

endpackage

`default_nettype wire
