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
  localparam int unsigned VAL1_BYTES = 32;  // job lane 1's value register: a SHA-256 value
  localparam int unsigned MID_WORDS = 8;  // SHA-2 chaining words of the midstate
  localparam int unsigned BYTE_CNT_W = 9;  // stream bytes: prefix, template, first value
  localparam int unsigned KECCAK_RATE_SHAKE256 = 17;  // SHAKE256 rate in 64-bit lanes
  localparam int unsigned LEAF_BUF_BYTES = 136;  // leaf buffer: two 64-byte leaves and a beat
  localparam int unsigned STACK_WORDS = STK_WORDS;  // node stack words per core
  localparam int unsigned STACK_ADDR_W = $clog2(STACK_WORDS);
  localparam int unsigned LEVEL_W = 4;  // tree heights 0 to 12
  localparam int unsigned LEAF_W = 13;  // leaf counts and node positions, up to 4,096
  localparam int unsigned NODE_BYTES = 32;  // a SHA-256 node: the node FIFO's largest
  localparam int unsigned NODE_FIFO_WORDS = 16;  // node FIFO of a split tree: 64-bit words
  localparam int unsigned MIN_SPLIT_LEAVES = 3;  // a split tree's lane 0 reduces two or more
  localparam int unsigned LEN_FIELD_W = 128;  // SHA-2 length field: message bits
  localparam int unsigned LEN_CHUNK_W = 32;  // the length's add runs one chunk a cycle
  localparam int unsigned LEN_CHUNKS = LEN_FIELD_W / LEN_CHUNK_W;

  // Hash function of a chain or tree job.
  typedef enum logic [1:0] {
    SFN_SHA256   = 2'd0,
    SFN_SHA512   = 2'd1,
    SFN_SHAKE256 = 2'd2
  } seq_fn_e;

  // Source of the value that a patch writes into the template image.
  typedef enum logic [1:0] {
    SRC_VAL  = 2'd0,  // the value register: chain value, or a node's right child
    SRC_LEFT = 2'd1,  // the node stack's popped left child, one word a cycle
    SRC_LEAF = 2'd2,  // the leaf buffer: a leaf pair's left and right children
    SRC_CAP  = 2'd3   // the core's final state in its capture cycle: the next chain value
  } seq_src_e;

  // A chain or tree job as the sequencer runs it, decoded from its header once at job start.
  // A tree job's height and node index fields use the chain's counter and chain index fields.
  typedef struct packed {
    logic [CORE_W-1:0]  core;
    job_id_t            id;
    logic               lane;        // job lane of a paired SHA-256 chain job (1: lane 1)
    logic               tree;        // OP_TREE
    seq_fn_e            fn;
    logic               pre;         // SEQ_PRE_MEM: the first block of the stream is the prefix
    logic               pre_ctx;     // SEQ_PRE_CTX: the midstate is the chaining value of a slot
    logic               mid;         // SEQ_PRE_MEM or SEQ_PRE_CTX: passes start from the midstate
    logic [CTX_W-1:0]   ctx_slot;    // SEQ_PRE_CTX: the context slot
    logic [7:0]         pre_bytes;   // prefix bytes in the stream: 0, 64 or 128
    logic [7:0]         tmpl_len;
    logic [7:0]         n_bytes;
    logic [7:0]         cv_off;      // chain value; tree: left child
    logic [7:0]         right_off;   // tree: right child
    logic [7:0]         ctr_off;     // step counter; tree: height
    logic [2:0]         ctr_bytes;
    logic [7:0]         cidx_off;    // chain index; tree: node index
    logic [2:0]         cidx_bytes;
    logic [31:0]        cidx_val;    // chain index value; tree: node index base B
    logic [15:0]        start_ctr;
    logic [7:0]         step_count;
    logic               hgt_child;   // tree: the height field is the children's height
    logic [LEAF_W-1:0]  leaf_count;  // tree: N
    logic [LEVEL_W-1:0] top;         // tree: the root's height ceil(log2 N)
    logic [3:0]         words;       // tree: stack words of a node, ceil(n / 8)
    logic               two_blocks;  // SHA-2: the padded template takes two blocks
    logic               split;       // tree: lane 1 hashes the leaf pairs, lane 0 the rest
    logic               xmss;        // XMSS form: PRF calls, then F or H from the IV
  } seq_job_t;

  // A SHA-256 plain-form tree job that the dispatcher marked splittable (FLAG_NO_PAIR clear)
  // runs in both lanes: lane 1 hashes the leaf pairs into the node FIFO, lane 0 reduces the
  // nodes above them (sequencer document, "Tree reduction order").
  /* verilator lint_off UNUSEDSIGNAL */  // a few header and view fields decide
  function automatic logic tree_splits(hce_pkg::eng_job_t job);
    hce_pkg::desc_tree_t tre;
    tre = hce_pkg::desc_tree_t'(job.view);
    return (job.opcode == hce_pkg::OP_TREE) && job.split && (job.mode == hce_pkg::MODE_SHA256) &&
           (tre.leaf_count >= 16'(MIN_SPLIT_LEAVES)) && (tre.n_bytes <= 8'(NODE_BYTES));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

`default_nettype wire
