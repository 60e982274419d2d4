// Types of the chain and tree sequencer (hce_seq and its submodules).
//
// Function: the sizes of the template image and of the value registers, and the job record
// that the step control decodes from a chain job's header (hce_pkg::desc_chain_t, programming
// model, "Chain and tree jobs") and holds for the job.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_seq_pkg;

  import hce_pkg::*;

  localparam int unsigned IMG_BYTES = 256;  // template image: two SHA-512 blocks
  localparam int unsigned IMG_WORDS = IMG_BYTES / 8;  // 64-bit words of the image
  localparam int unsigned IMG_WORD_W = $clog2(IMG_WORDS);
  localparam int unsigned VAL_BYTES = 64;  // chain value register: the largest n
  localparam int unsigned VAL_BEATS = VAL_BYTES / EBEAT_BYTES;
  localparam int unsigned MID_WORDS = 8;  // SHA-2 chaining words of the midstate
  localparam int unsigned BYTE_CNT_W = 9;  // stream bytes: prefix, template, first value
  localparam int unsigned KECCAK_RATE_SHAKE256 = 17;  // SHAKE256 rate in 64-bit lanes

  // Hash function of a chain or tree job.
  typedef enum logic [1:0] {
    SFN_SHA256   = 2'd0,
    SFN_SHA512   = 2'd1,
    SFN_SHAKE256 = 2'd2
  } seq_fn_e;

  // A chain job as the sequencer runs it, decoded from its header once at job start.
  typedef struct packed {
    logic [CORE_W-1:0] core;
    job_id_t           id;
    seq_fn_e           fn;
    logic              pre;         // SEQ_PRE_MEM: the first block of the stream is the prefix
    logic [7:0]        pre_bytes;   // 0, 64 or 128
    logic [7:0]        tmpl_len;
    logic [7:0]        n_bytes;
    logic [7:0]        cv_off;
    logic [7:0]        ctr_off;
    logic [2:0]        ctr_bytes;
    logic [7:0]        cidx_off;
    logic [2:0]        cidx_bytes;
    logic [31:0]       cidx_val;
    logic [15:0]       start_ctr;
    logic [7:0]        step_count;
    logic              two_blocks;  // SHA-2: the padded template takes two blocks
  } seq_job_t;

endpackage

`default_nettype wire
