// Abacus-HCE shared definitions.
//
// Function: named widths, encodings and the packed structs of every interface between units,
// the two shipped configurations and the elaboration checks that apply to all of them.
// Byte order: every byte vector in this package is little-endian, byte i in bits [8i+7:8i],
// as it sits in memory. The descriptor and completion record layouts are the programming
// model of the architecture specification, section "Programming model".
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_pkg;

  // ---------------------------------------------------------------------------------------------
  // Global widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 64;  // AXI and descriptor address width
  localparam int unsigned AXI_ID_W = 6;  // AXI4 manager ID width
  localparam int unsigned LEN_W = 32;  // byte length fields
  localparam int unsigned TAG_W = 16;  // software tag echoed in the completion record
  localparam int unsigned DESC_BYTES = 64;  // one descriptor
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;  // one completion record
  localparam int unsigned CPL_W = CPL_BYTES * 8;
  localparam int unsigned MAX_QUEUES = 8;
  localparam int unsigned QUEUE_W = 3;  // queue index
  localparam int unsigned MAX_CORES = 4;
  localparam int unsigned CORE_W = 2;  // core index
  localparam int unsigned MAX_CTX = 64;
  localparam int unsigned CTX_W = 6;  // context slot index
  localparam int unsigned MAX_KEYS = 16;
  localparam int unsigned KEY_SLOT_W = 4;  // key slot index
  localparam int unsigned KEY_W = 512;  // key slot payload
  localparam int unsigned KEY_LEN_W = 7;  // key length in bytes, 0 to 64
  localparam int unsigned RING_IDX_W = 16;  // ring index (ring sizes up to 2^15 entries)
  localparam int unsigned RING_LOG2_W = 4;  // log2 of ring entries, 1 to 15
  localparam int unsigned STATUS_W = 8;

  // Engine-side byte stream (eclk): 64 bits per beat, one beat per eclk cycle.
  localparam int unsigned EBEAT_BYTES = 8;
  localparam int unsigned EBEAT_W = EBEAT_BYTES * 8;
  localparam int unsigned EKEEP_CNT_W = 4;  // 0 to 8 valid bytes

  // Unified core state bank: 25 lanes of 64 bits.
  localparam int unsigned LANES = 25;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned STATE_W = LANES * LANE_W;
  localparam int unsigned LANE_IDX_W = 5;
  localparam int unsigned MAX_RATE_LANES = 21;  // SHAKE128 rate, 1344 bits

  // ---------------------------------------------------------------------------------------------
  // Descriptor encodings
  // ---------------------------------------------------------------------------------------------
  // Job types. Values not listed here end the job with ST_BAD_OPCODE.
  typedef enum logic [7:0] {
    OP_NOP     = 8'h00,  // no work; writes a completion record (queue fence and test)
    OP_HASH    = 8'h01,  // one-shot hash or XOF of the source buffer
    OP_MAC     = 8'h02,  // one-shot HMAC-SHA2 or KMAC with the key in key_slot
    OP_CHAIN   = 8'h03,  // hash chain: step_count iterations of a patched template
    OP_TREE    = 8'h04,  // pairwise reduction of leaf_count leaves to a root
    OP_INIT    = 8'h05,  // start a multi-part session in ctx_slot, absorb the source
    OP_UPDATE  = 8'h06,  // restore ctx_slot, absorb the source, save ctx_slot
    OP_FINAL   = 8'h07,  // restore ctx_slot, absorb, pad, write the output
    OP_CLEAR   = 8'h09,  // end the session in ctx_slot and zeroize its state
    OP_SQUEEZE = 8'h08   // restore an XOF context saved after FINAL, squeeze more output
  } opcode_e;

  // Algorithms. The opcode decides keyed or unkeyed use: OP_MAC with a SHA-2 mode is HMAC.
  typedef enum logic [7:0] {
    MODE_SHA224     = 8'h00,
    MODE_SHA256     = 8'h01,
    MODE_SHA384     = 8'h02,
    MODE_SHA512     = 8'h03,
    MODE_SHA512_224 = 8'h04,
    MODE_SHA512_256 = 8'h05,
    MODE_SHA3_224   = 8'h08,
    MODE_SHA3_256   = 8'h09,
    MODE_SHA3_384   = 8'h0a,
    MODE_SHA3_512   = 8'h0b,
    MODE_SHAKE128   = 8'h0c,
    MODE_SHAKE256   = 8'h0d,
    MODE_CSHAKE128  = 8'h0e,
    MODE_CSHAKE256  = 8'h0f,
    MODE_KMAC128    = 8'h10,
    MODE_KMAC256    = 8'h11,
    MODE_KMACXOF128 = 8'h12,
    MODE_KMACXOF256 = 8'h13
  } mode_e;

  // Descriptor flag bits (byte 2).
  localparam int unsigned FLAG_IRQ = 0;  // raise the queue interrupt on this completion
  localparam int unsigned FLAG_FENCE = 1;  // start only after every earlier job of the queue
  localparam int unsigned FLAG_KEEP_CTX = 2;  // OP_FINAL of an XOF: save the squeeze position
  localparam int unsigned FLAG_NO_PAIR = 3;  // never pair this job into a dual-lane core
  localparam int unsigned FLAG_HMAC = 4;  // OP_INIT with a SHA-2 mode: an HMAC session

  // Completion status codes (completion record byte 2).
  typedef enum logic [7:0] {
    ST_OK           = 8'h00,
    ST_DESC_SLVERR  = 8'h01,  // AXI SLVERR on the descriptor read
    ST_DESC_DECERR  = 8'h02,  // AXI DECERR on the descriptor read
    ST_RD_SLVERR    = 8'h03,  // AXI SLVERR on a source, key-string or template read
    ST_RD_DECERR    = 8'h04,  // AXI DECERR on a source, key-string or template read
    ST_WR_SLVERR    = 8'h05,  // AXI SLVERR on an output write
    ST_WR_DECERR    = 8'h06,  // AXI DECERR on an output write
    ST_RD_TIMEOUT   = 8'h07,  // no read response within TIMEOUT_CTRL.RD_LIMIT
    ST_WR_TIMEOUT   = 8'h08,  // no write response within TIMEOUT_CTRL.WR_LIMIT
    ST_DESC_TIMEOUT = 8'h09,  // no response to the descriptor read within RD_LIMIT
    ST_CPL_SLVERR   = 8'h0a,  // SLVERR on a completion-record write (QSTATUS only)
    ST_CPL_DECERR   = 8'h0b,  // DECERR on a completion-record write (QSTATUS only)
    ST_CPL_TIMEOUT  = 8'h0c,  // completion-record write timed out (QSTATUS only)
    ST_ECC_DESC     = 8'h10,  // uncorrectable error in the descriptor prefetch buffer
    ST_ECC_RDBUF    = 8'h11,  // uncorrectable error in the read buffer
    ST_ECC_CTX      = 8'h12,  // uncorrectable error in the context store
    ST_ECC_KEY      = 8'h13,  // uncorrectable error in the key store
    ST_ECC_STACK    = 8'h14,  // uncorrectable error in the tree node stack
    ST_ECC_WRBUF    = 8'h15,  // uncorrectable error in the write buffer
    ST_STATE_PARITY = 8'h18,  // state bank lane parity error
    ST_KEY_POLICY   = 8'h20,  // key slot policy forbids this algorithm
    ST_KEY_ZEROIZED = 8'h21,  // key slot zeroized while the job used it
    ST_KEY_EMPTY    = 8'h22,  // key slot holds no key
    ST_KEY_CHANGED  = 8'h23,  // key slot of a keyed session reloaded or zeroized since INIT
    ST_BAD_OPCODE   = 8'h30,  // opcode not defined
    ST_BAD_MODE     = 8'h31,  // mode not defined or not allowed with this opcode
    ST_BAD_LENGTH   = 8'h32,  // length field out of range for the mode
    ST_BAD_FIELD    = 8'h33,  // another field out of range (slot, offset, count)
    ST_BAD_SPILL    = 8'h34,  // tree job: spill area shorter than the job needs
    ST_CTX_INVALID  = 8'h38,  // context slot holds no session of this mode
    ST_CTX_BUSY     = 8'h39,  // context slot in use by a job in flight
    ST_ABORTED      = 8'h3f   // queue disabled or engine aborted while the job ran
  } status_e;

  // ---------------------------------------------------------------------------------------------
  // Descriptor: 64 bytes in memory, declared from byte 63 down to byte 0.
  // ---------------------------------------------------------------------------------------------
  // Bytes 32..63 depend on the opcode; see the three views below.
  typedef struct packed {
    logic [255:0]      spec;      // bytes 32..63: opcode-specific fields
    logic [ADDR_W-1:0] dst_addr;  // bytes 24..31: output address, any byte alignment
    logic [LEN_W-1:0]  out_len;   // bytes 20..23: output bytes (XOF length; 0 = digest size)
    logic [LEN_W-1:0]  src_len;   // bytes 16..19: source bytes
    logic [ADDR_W-1:0] src_addr;  // bytes 8..15: source address, any byte alignment
    logic [TAG_W-1:0]  tag;       // bytes 6..7: echoed in the completion record
    logic [7:0]        ctx_slot;  // byte 5: context slot (multi-part, chain midstate)
    logic [7:0]        rsvd4;     // byte 4: reserved, must be zero
    logic [7:0]        key_slot;  // byte 3: key slot (OP_MAC)
    logic [7:0]        flags;     // byte 2: FLAG_* bits
    logic [7:0]        mode;      // byte 1: mode_e
    logic [7:0]        opcode;    // byte 0: opcode_e
  } desc_t;

  // Bytes 32..63 for cSHAKE, KMAC and KMACXOF: the customization strings N and S are read from
  // cust_addr, N first and S right after it.
  typedef struct packed {
    logic [159:0]      rsvd;       // bytes 44..63
    logic [15:0]       s_len;      // bytes 42..43: S length in bytes
    logic [15:0]       n_len;      // bytes 40..41: N length in bytes
    logic [ADDR_W-1:0] cust_addr;  // bytes 32..39
  } desc_cust_t;

  // Chain and tree jobs (OP_CHAIN, OP_TREE): where the cached prefix comes from.
  typedef enum logic [1:0] {
    SEQ_PRE_NONE = 2'd0,  // no prefix: every step or node hashes the template from the IV
    SEQ_PRE_MEM  = 2'd1,  // one block at tmpl_addr, compressed once per job, then the template
    SEQ_PRE_CTX  = 2'd2   // the chaining value saved in context slot ctx_slot
  } seq_pre_e;

  // Byte 63 of the chain and tree views.
  typedef struct packed {
    logic [3:0] rsvd;       // bits 7:4, zero
    logic       hgt_child;  // tree: patch the children's height (RFC 8391), not the node's
    logic       xmss;       // 1 = XMSS form: PRF-derived key and bitmasks (RFC 8391)
    seq_pre_e   pre_src;    // bits 1:0
  } seq_ctl_t;

  // Byte 62 of the chain and tree views: widths in bytes of the two big-endian patch fields.
  typedef struct packed {
    logic       rsvd7;
    logic [2:0] idx_bytes;  // chain index (chain) or node index (tree) field, 0 to 4
    logic       rsvd3;
    logic [2:0] ctr_bytes;  // step counter (chain, 1 to 4) or height (tree, 0 to 4) field
  } seq_widths_t;

  // Bytes 32..63 for OP_CHAIN. Step k (0 to step_count - 1) hashes the prefix and the template
  // with the counter start_ctr + k at ctr_off, cidx_val at cidx_off and the chain value at
  // cv_off (plain form); the first chain value is read from src_addr (n_bytes), the last is
  // written to dst_addr. Programming model, section "Chain and tree jobs".
  typedef struct packed {
    seq_ctl_t          ctl;         // byte 63
    seq_widths_t       widths;      // byte 62: ctr_bytes, idx_bytes (chain index)
    logic [7:0]        cidx_off;    // byte 61: chain index field offset in the template
    logic [7:0]        ctr_off;     // byte 60: step counter field offset in the template
    logic [7:0]        step_count;  // byte 59: steps, 1 to 255
    logic [7:0]        cv_off;      // byte 58: chain value offset in the template (plain form)
    logic [7:0]        n_bytes;     // byte 57: chain value and output bytes n
    logic [7:0]        tmpl_len;    // byte 56: template bytes, after the prefix
    logic [15:0]       rsvd54;      // bytes 54..55, zero
    logic [15:0]       start_ctr;   // bytes 52..53: counter value of the first step
    logic [31:0]       cidx_val;    // bytes 48..51: chain index value
    logic [ADDR_W-1:0] rsvd40;      // bytes 40..47, zero
    logic [ADDR_W-1:0] tmpl_addr;   // bytes 32..39: prefix block (SEQ_PRE_MEM), then template
  } desc_chain_t;

  // Bytes 32..63 for OP_TREE. leaf_count leaves of n_bytes each, consecutive at src_addr, are
  // reduced to a root written to dst_addr. Node (z, p), z = 1 at the leaves' parents, hashes the
  // prefix and the template with the children at left_off and right_off (plain form), z (or
  // z - 1 with hgt_child) at hgt_off and (idx_base >> z) + p at idx_off. Programming model,
  // section "Chain and tree jobs".
  typedef struct packed {
    seq_ctl_t          ctl;         // byte 63
    seq_widths_t       widths;      // byte 62: ctr_bytes is the height field's width
    logic [7:0]        idx_off;     // byte 61: node index field offset in the template
    logic [7:0]        hgt_off;     // byte 60: height field offset in the template
    logic [7:0]        right_off;   // byte 59: right child offset in the template (plain form)
    logic [7:0]        left_off;    // byte 58: left child offset in the template (plain form)
    logic [7:0]        n_bytes;     // byte 57: leaf, node and output bytes n
    logic [7:0]        tmpl_len;    // byte 56: template bytes, after the prefix
    logic [15:0]       spill_len;   // bytes 54..55: spill area bytes
    logic [15:0]       leaf_count;  // bytes 52..53: 2 to 4096
    logic [31:0]       idx_base;    // bytes 48..51: node index base (LMS: 2^h + first leaf)
    logic [ADDR_W-1:0] spill_addr;  // bytes 40..47: spill area, any byte alignment
    logic [ADDR_W-1:0] tmpl_addr;   // bytes 32..39: prefix block (SEQ_PRE_MEM), then template
  } desc_tree_t;

  // ---------------------------------------------------------------------------------------------
  // Completion record: 16 bytes in memory, declared from byte 15 down to byte 0.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]           detail;     // bytes 12..15: error detail (RAM id, failing address)
    logic [31:0]           out_bytes;  // bytes 8..11: bytes written to dst_addr
    logic [RING_IDX_W-1:0] sq_index;   // bytes 6..7: submission ring index of the descriptor
    logic [7:0]            queue;      // byte 5: queue index
    logic [7:0]            phase;      // byte 4: bit 0 flips on each pass over the ring
    logic [7:0]            status;     // byte 3: status_e
    logic [7:0]            opcode;     // byte 2: opcode of the descriptor
    logic [TAG_W-1:0]      tag;        // bytes 0..1: descriptor tag
  } cpl_t;

  // ---------------------------------------------------------------------------------------------
  // Read result of a landed descriptor, kept per prefetch slot from the landing to the
  // dispatch read (queue manager), which turns it into the job's status.
  typedef enum logic [2:0] {
    QM_LAND_OK      = 3'd0,  // read without error
    QM_LAND_SLVERR  = 3'd1,  // ST_DESC_SLVERR
    QM_LAND_DECERR  = 3'd2,  // ST_DESC_DECERR
    QM_LAND_ECC     = 3'd3,  // ST_ECC_RDBUF: an uncorrectable read buffer beat
    QM_LAND_TIMEOUT = 3'd4   // ST_DESC_TIMEOUT: the read's response timed out
  } qm_land_e;

  // Job identity carried from the queue manager to the completion writer.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [QUEUE_W-1:0]    queue;
    logic [RING_IDX_W-1:0] sq_index;
  } job_id_t;

  // Internal job (aclk): a checked descriptor with its identity, from the queue manager to the
  // dispatcher. A descriptor that failed its checks arrives with status != ST_OK and no work.
  typedef struct packed {
    desc_t   desc;
    job_id_t id;
    status_e status;
  } job_t;

  // ---------------------------------------------------------------------------------------------
  // Engine interface (one per core, crosses aclk to eclk in an asynchronous FIFO)
  // ---------------------------------------------------------------------------------------------
  // Job header for one engine lane. The message bytes follow on the data stream of the same
  // lane: for cSHAKE, KMAC and KMACXOF first n_len bytes of N, then s_len bytes of S, then
  // msg_len bytes of message; for other modes msg_len bytes of message only.
  // view: descriptor bytes 32..63 of OP_CHAIN and OP_TREE (desc_chain_t, desc_tree_t) for the
  // chain and tree sequencer, zero for every other opcode; split: the tree job may run in both
  // lanes of its core; hmac: FLAG_HMAC of an OP_INIT with a SHA-2 mode (an HMAC session). All
  // three first, so that the other fields keep their bit positions.
  typedef struct packed {
    logic                  hmac;      // OP_INIT of an HMAC session
    logic                  split;     // OP_TREE: SHA-256 plain form, FLAG_NO_PAIR clear
    logic [255:0]          view;
    logic [CORE_W-1:0]     core;      // core the dispatcher assigned (for the status path)
    job_id_t               id;
    opcode_e               opcode;
    mode_e                 mode;
    logic                  lane;      // dual-lane SHA-224/256: 0 lower, 1 upper
    logic                  paired;    // another job runs in the other lane of this core
    logic                  keep_ctx;  // FLAG_KEEP_CTX
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [CTX_W-1:0]      ctx_slot;
    logic [LEN_W-1:0]      msg_len;   // message bytes
    logic [LEN_W-1:0]      out_len;   // output bytes (0 = the mode's digest size)
    logic [15:0]           n_len;     // cSHAKE function name N bytes
    logic [15:0]           s_len;     // customization string S bytes
  } eng_job_t;

  // Byte stream beat, engine side. keep is a count: bytes 0 .. keep-1 are valid. Any count
  // from 1 to 8 may appear on any beat; a count of 0 is allowed only on a last beat (empty
  // message). poison marks bytes that came from a failed read or an uncorrectable RAM word;
  // the job that receives it ends with the status carried in the engine's status path.
  typedef struct packed {
    logic [EBEAT_W-1:0]     data;
    logic [EKEEP_CNT_W-1:0] keep;
    logic                   last;
    logic                   poison;
    logic                   lane;
  } ebeat_t;

  // Engine completion status, one per job lane, after its last output byte left the engine.
  // err_addr names the failing word of an engine-side error for the completion record's detail: the
  // node stack word of ST_ECC_STACK, the parity word of ST_STATE_PARITY (the first failing word of
  // the job lane, as its parity report gave it), the key word {slot, word} of ST_ECC_KEY (put in by
  // the engine bridge from the key store's response); it is 0 with every other status. err_src is
  // the RAS source (ras_src_e, declared in the RAS section below) of an ST_STATE_PARITY status, the
  // parity group's (BANK to CAPTURE), and ERESET for the ST_ABORTED status that the bridge makes
  // for a job lost to a reset of the engine domain alone; 0 where the status names its source
  // alone.
  localparam int unsigned ENG_ERR_ADDR_W = 9;  // engine-side word address in a status
  localparam int unsigned ENG_ERR_SRC_W = 5;  // ras_src_e in a status

  typedef struct packed {
    logic [ENG_ERR_SRC_W-1:0]  err_src;
    logic [ENG_ERR_ADDR_W-1:0] err_addr;
    logic [CORE_W-1:0]         core;
    job_id_t                   id;
    logic                      lane;
    status_e                   status;
    logic [LEN_W-1:0]          out_bytes;
  } eng_sts_t;

  // Key request from an engine to the key store (eclk) and its response. id names the job (its
  // queue for the policy check; the key store matches its release and end by it); kind and gen
  // are key_use_e and key_gen_t of the key store section, as plain bits here because that
  // section comes later in this package. sess (first, so that the other fields keep their bit
  // positions): a part of a keyed session after its OP_INIT, bound to gen.
  typedef struct packed {
    logic                  sess;  // session part: gen checked, a closing slot is ST_KEY_ZEROIZED
    logic [KEY_SLOT_W-1:0] slot;
    mode_e                 mode;  // checked against the slot's policy
    logic                  lane;
    job_id_t               id;    // the job: its queue is checked against the policy
    logic                  kind;  // key_use_e: 0 FETCH (return the key), 1 HOLD (user only)
    logic [15:0]           gen;   // sess: the slot's load count the session was bound to
  } key_req_t;

  typedef struct packed {
    logic [KEY_W-1:0]     key;     // byte 0 of the key in bits [7:0]; zero on error
    logic [KEY_LEN_W-1:0] len;     // key bytes
    status_e              status;  // ST_OK, ST_KEY_POLICY, _EMPTY, _CHANGED, _ZEROIZED, ST_ECC_KEY
    logic                 lane;
  } key_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Inside an engine: framing unit -> unified core -> squeeze unit
  // ---------------------------------------------------------------------------------------------
  // Compression function selected in the core.
  typedef enum logic [2:0] {
    CALG_SHA224     = 3'd0,
    CALG_SHA256     = 3'd1,
    CALG_SHA384     = 3'd2,
    CALG_SHA512     = 3'd3,
    CALG_SHA512_224 = 3'd4,
    CALG_SHA512_256 = 3'd5,
    CALG_KECCAK     = 3'd6
  } core_alg_e;

  // Where a pass starts from.
  typedef enum logic [1:0] {
    CINIT_IV       = 2'd0,  // the algorithm's IV (SHA-2) or the all-zero state (Keccak)
    CINIT_MIDSTATE = 2'd1,  // the midstate port (chain prefix, HMAC key block)
    CINIT_RESTORE  = 2'd2,  // the context restore port
    CINIT_KEEP     = 2'd3   // go on from the present state (multi-pass sequences)
  } core_init_e;

  // One hash pass, from the framing unit to the core, before the pass's first block word.
  // lanes names the job lanes of the pass: 2'b01 for a whole-core pass (any function) or lane 0
  // of a pair alone, 2'b10 for lane 1 alone, 2'b11 for both lanes of a dual-lane pair. A pass
  // with lane 1 runs SHA-224 or SHA-256 in the 32-bit halves: alg is lane 0's function and
  // alg_hi lane 1's (both carry lane 1's function when lane 0 is not in the pass). noblk (a
  // whole-core Keccak pass of OP_SQUEEZE, restored or kept) takes no block: the core offers
  // its state as soon as it is loaded, as after a final block.
  typedef struct packed {
    logic                  noblk;       // Keccak: no block, offer the loaded state at once
    core_alg_e             alg;
    core_alg_e             alg_hi;
    logic [1:0]            lanes;
    logic [LANE_IDX_W-1:0] rate_lanes;  // Keccak rate in 64-bit lanes: 21, 18, 17, 13, 9
    core_init_e            init;
  } core_cmd_t;

  // One 64-bit block word, from the framing unit to the core's message block buffer, already
  // padded and in the core's word order:
  //   SHA-224/256: data = {W[2i], W[2i+1]}, eight words a block (W[2i] is the first 4 bytes).
  //   SHA-384/512: data = W[i], sixteen words a block, big-endian as FIPS 180-4 section 3.1.
  //   Keccak: data = lane i of the rate, little-endian as FIPS 202 section B.1, rate_lanes
  //   words a block.
  // In dual-lane mode each word belongs to one lane (lane); each lane sends whole blocks.
  typedef struct packed {
    logic [LANE_W-1:0] data;
    logic              lane;      // dual-lane: 0 lower, 1 upper
    logic              blk_last;  // last word of a block
    logic              msg_last;  // the block that this word ends is the pass's final block
  } blk_word_t;

  // Per-lane jobs in a dual-lane core (unified core specification, "Per-lane jobs"): a
  // SHA-224/256 command with lanes 2'b01 or 2'b10 is one job lane's pass. When its lane is not
  // live in the running SHA-224/256 pass, it joins that pass at its next block boundary (its
  // half starts from its own IV, midstate or restored value); otherwise it waits for the
  // running pass to end. Each lane's words follow that lane's words of its previous pass, and
  // each lane's final state is offered alone (core_sqz_lanes_o) when its final block ends.

  // SHA-2 chaining value of one pass in one cycle, from the chain and tree sequencer's midstate
  // register into the core's second chaining register set (CINIT_MIDSTATE). 64-bit modes: word
  // k is H_k and lanes is 2'b01. SHA-224/256: word k holds lane 0's H_k in bits 31:0 and lane
  // 1's in bits 63:32, and lanes names the job lanes whose half is loaded.
  localparam int unsigned CORE_CHAIN_WORDS = 8;
  typedef struct packed {
    logic [CORE_CHAIN_WORDS-1:0][LANE_W-1:0] h;
    logic [1:0]                              lanes;
  } core_mid_t;

  // One whole padded block in one cycle, from the chain and tree sequencer into the core's block
  // buffer, in the buffer's entry layout: SHA-384/512 entry i is W[i], Keccak entry i is lane i
  // of the rate (entries at and above the rate are ignored), SHA-224/256 entry i holds lane 0's
  // W[i] in bits 31:0 and lane 1's W[i] in bits 63:32 (entries 16 to 20 ignored). lanes names
  // the job lanes whose block this carries (2'b01 in 64-bit modes); msg_last[l] marks lane l's
  // final block of the pass.
  typedef struct packed {
    logic [MAX_RATE_LANES-1:0][LANE_W-1:0] data;
    logic [1:0]                            lanes;
    logic [1:0]                            msg_last;
  } core_blk_t;

  // Parity error report of one core to the RAS unit (a pulse with a valid bit), one per job
  // lane and pass: the first failing word. group is a par_grp_e value (RAS unit section);
  // addr is the error word's address field of the RAS unit specification, "Error sources"
  // (word or lane index, with the upper-half bit of the group); lanes names the job lanes the
  // error ends (both for a bank lane in SHA-224/256 mode; 2'b01 in other modes).
  typedef struct packed {
    logic [2:0]  group;
    logic [1:0]  lanes;
    logic [15:0] addr;
  } core_par_err_t;

  // Parity error report of one engine to the RAS unit: a core report with the job lane that it
  // ended (rep.lanes names that one lane), sent when the job lane's status leaves the engine.
  typedef struct packed {
    job_id_t       id;
    core_par_err_t rep;
  } lane_par_err_t;

  // Output request, from the framing unit to the squeeze unit, one per pass that produces
  // bytes: either the job's output (to the write DMA) or a digest fed back to the framing unit
  // (HMAC inner hash, hashed long key). start is the byte of the first captured Keccak rate
  // block where the output begins (OP_SQUEEZE: the slot's squeeze offset, 1 to the rate; the
  // rate means the first capture gives no byte and is permuted again); 0 for every other pass.
  localparam int unsigned SQZ_POS_W = 8;  // byte position within a rate block, 0 to 168
  typedef logic [SQZ_POS_W-1:0] sqz_pos_t;

  typedef struct packed {
    core_alg_e         alg;
    logic              lane;
    logic [LEN_W-1:0]  out_len;   // bytes to produce; more than one rate block re-permutes
    sqz_pos_t          start;     // Keccak: first output byte within the first capture
    logic              feedback;  // 1 = send to the framing unit, 0 = job output
    logic              suppress;  // 1 = produce nothing (job ended in error)
    logic              no_state;  // 1 = no final state to take: the lane was aborted (abort_i)
    job_id_t           id;
    logic [CORE_W-1:0] core;
    status_e           status;    // status for the engine status path
  } sqz_cmd_t;

  // ---------------------------------------------------------------------------------------------
  // Read DMA and write DMA commands (aclk)
  // ---------------------------------------------------------------------------------------------
  // Read DMA client numbers: 0 the descriptor fetch, then two per core (lane 0, lane 1).
  localparam int unsigned RD_CLIENT_DESC = 0;
  localparam int unsigned RD_CLIENT_CORE0 = 1;
  localparam int unsigned RD_CLIENTS_PER_CORE = 2;

  // Read command: one contiguous byte range, any alignment, delivered to client `client` as a
  // packed byte stream. last marks the final range of a client's job (the stream's last beat).
  // job names the job the bytes are for, for the read DMA's error events (job_valid = 0: none);
  // a descriptor fetch names its first descriptor (the fetch reads consecutive ring entries).
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [3:0]        client;     // 0 = descriptor fetch, 1 + 2n + l = core n, lane l
    logic              last;
    logic              job_valid;
    job_id_t           job;
  } rd_cmd_t;

  // Failing address of a read error beat, as the RAS error word gives it: {slot, beat} of the
  // read-buffer word for ST_ECC_RDBUF, else the AXI ID (the slot). It travels with the poisoned
  // beat to the job's status (the completion record's detail).
  localparam int unsigned RD_ERR_ADDR_W = 8;

  // Write command: one contiguous byte range, any alignment, taken from write source `source`
  // (core n, or the completion writer). The write DMA reports done after every BRESP. job
  // names the job whose output it is, for the write DMA's error events (0 from the completion
  // writer, whose record-write events the queue manager reports).
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [2:0]        source;  // 0 = completion writer, 1 + n = core n
    job_id_t           job;
  } wr_cmd_t;

  localparam int unsigned WR_ERR_ADDR_W = 16;  // wr_done_t.err_addr: ras_err_word_t.addr

  typedef struct packed {
    logic [2:0]               source;
    status_e                  status;    // ST_OK, ST_WR_SLVERR, ST_WR_DECERR, ST_ECC_WRBUF
    logic [WR_ERR_ADDR_W-1:0] err_addr;  // status != ST_OK: AXI ID, or the buffer beat
  } wr_done_t;

  // ---------------------------------------------------------------------------------------------
  // Context store (eclk): slot format and the interfaces of multi-part sessions. Context store
  // microarchitecture, sections "Slot format" and "Interfaces".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CTX_WORD_W = 64;  // data bits of one slot word (SECDED adds 8)
  localparam int unsigned CTX_SLOT_WORDS = 64;  // address stride of a slot, in words
  localparam int unsigned CTX_WORD_IDX_W = 6;  // word index within a slot
  localparam int unsigned CTX_ADDR_W = CTX_W + CTX_WORD_IDX_W;  // RAM word address {slot, word}
  localparam int unsigned CTX_WORD_HDR = 0;  // header word, ctx_hdr_t
  localparam int unsigned CTX_WORD_CNT = 1;  // byte count bits 63:0; the next word bits 127:64
  localparam int unsigned CTX_CNT_WORDS = 2;
  localparam int unsigned CTX_WORD_STATE = 3;  // SHA-2 H0..H7, or Keccak lane x + 5y
  localparam int unsigned CTX_SHA2_STATE_WORDS = 8;
  localparam int unsigned CTX_KECCAK_STATE_WORDS = 25;
  localparam int unsigned CTX_WORD_PART = 28;  // partial block, byte j in word 28 + j / 8
  localparam int unsigned CTX_PART_WORDS = 21;  // up to 167 bytes (SHAKE128 rate less one)
  localparam int unsigned CTX_USED_WORDS = CTX_WORD_PART + CTX_PART_WORDS;  // 49
  localparam int unsigned CTX_CNT_W = 128;  // session byte count
  localparam int unsigned CTX_OFF_W = 8;  // partial block bytes and squeeze offset
  localparam int unsigned KEY_GEN_W = 16;  // load and zeroization count of a key slot

  // Load count of one key slot, kept by the key store and bound into a keyed session.
  typedef logic [KEY_GEN_W-1:0] key_gen_t;

  // Session state of a slot (header bits 1:0); 2'd3 is never written and reads as invalid.
  typedef enum logic [1:0] {
    CTX_ST_EMPTY   = 2'd0,  // no session
    CTX_ST_ABSORB  = 2'd1,  // takes OP_UPDATE and OP_FINAL
    CTX_ST_SQUEEZE = 2'd2   // XOF after OP_FINAL with FLAG_KEEP_CTX: takes OP_SQUEEZE
  } ctx_state_e;

  // Header word of a slot (word 0), declared from bit 63 down to bit 0.
  typedef struct packed {
    key_gen_t              key_gen;     // 63:48: key slot load count at OP_INIT (keyed)
    logic [11:0]           rsvd36;      // 47:36: zero
    logic [KEY_SLOT_W-1:0] key_slot;    // 35:32: key slot of a keyed session
    logic [CTX_OFF_W-1:0]  sqz_off;     // 31:24: output bytes taken of the present rate block
    logic [CTX_OFF_W-1:0]  part_bytes;  // 23:16: bytes in the partial block
    mode_e                 mode;        // 15:8
    logic [2:0]            rsvd5;       // 7:5: zero
    logic                  at_iv;       // 4: no whole block absorbed; state words not stored
    logic                  no_cust;     // 3: cSHAKE with N and S empty, padded as SHAKE
    logic                  keyed;       // 2: HMAC or KMAC session
    ctx_state_e            state;       // 1:0
  } ctx_hdr_t;

  // Requests of one engine to the context store. RELEASE ends a part whose restore was
  // answered with ST_OK but whose pass failed (read error, poison, parity, abort): the slot is
  // left as it was, and the request takes no RAM cycle.
  typedef enum logic [2:0] {
    CTX_OP_RESTORE = 3'd0,  // checks C1 to C4, byte count, state and partial block out
    CTX_OP_COMMIT  = 3'd1,  // state, byte count, partial block and header in
    CTX_OP_CLEAR   = 3'd2,  // valid flag cleared, the slot's words zeroized
    CTX_OP_PREFIX  = 3'd3,  // SEQ_PRE_CTX: header and count checked, chaining value out
    CTX_OP_RELEASE = 3'd4   // the part failed: nothing written
  } ctx_op_e;

  // Request of one engine (framing unit or sequencer) to the context store.
  typedef struct packed {
    ctx_op_e              op;
    logic [CTX_W-1:0]     slot;
    opcode_e              opcode;      // the part's opcode: the state C2 needs
    mode_e                mode;        // the part's mode (C2)
    logic [LEN_W-1:0]     msg_len;     // restore: message bytes of the part
    logic                 state_kept;  // restore: no pass on this core since its last commit
    logic                 state_wr;    // commit: the part absorbed a block, write the state
    ctx_hdr_t             hdr;         // commit: header to write (key_gen filled in here)
    logic [CTX_CNT_W-1:0] byte_cnt;    // commit: byte count to write
  } ctx_req_t;

  // Response to a restore, prefix read or commit, before the state words of a restore.
  typedef struct packed {
    status_e              status;      // ST_OK, ST_ECC_CTX, ST_CTX_INVALID, ST_KEY_CHANGED
    ctx_hdr_t             hdr;         // restore: the slot's header
    logic [CTX_CNT_W-1:0] byte_cnt;    // restore: the slot's byte count
    logic                 state_skip;  // restore: no state words follow (resident, IV, none)
  } ctx_rsp_t;

  // Dispatcher slot table: what becomes of a pick candidate that uses a context slot.
  typedef enum logic [1:0] {
    CTX_ACT_RUN   = 2'd0,  // dispatched to the decided core
    CTX_ACT_BUSY  = 2'd1,  // held by another queue: completes at once with ST_CTX_BUSY
    CTX_ACT_PARK  = 2'd2,  // waits in its queue's park register
    CTX_ACT_STALL = 2'd3   // waits where it is (and holds its queue)
  } ctx_slot_act_e;

  // Scrub request from the RAS unit: one RAM word.
  typedef struct packed {logic [CTX_ADDR_W-1:0] addr;} ctx_scrub_req_t;

  // Error report of one context store read to the RAS unit (pulse).
  typedef struct packed {
    logic                  corr;    // single-bit error, corrected
    logic                  uncorr;  // uncorrectable error
    logic                  scrub;   // found by the scrubber (else by a job's read)
    logic [CTX_ADDR_W-1:0] addr;    // RAM word address {slot, word}
  } ctx_err_t;

  // ---------------------------------------------------------------------------------------------
  // Key store (eclk; its load port in aclk): slot format, policy word, operations and the
  // interfaces of loads, zeroizations and key use. Key store microarchitecture, sections
  // "Slot format", "Policy", "Operations" and "Interfaces".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned KEY_WORD_W = 64;  // data bits of one key RAM word (SECDED adds 8)
  localparam int unsigned KEY_SLOT_WORDS = 8;  // RAM words of one slot: the 512 key bits
  localparam int unsigned KEY_WORD_IDX_W = 3;  // word index within a slot
  localparam int unsigned KEY_ADDR_W = KEY_SLOT_W + KEY_WORD_IDX_W;  // RAM word address
  localparam int unsigned KEY_MAX_BYTES = 64;  // longest key a slot holds
  localparam int unsigned KEY_POLICY_W = 32;  // policy word of the port and of KEY_POLICY
  localparam int unsigned KEY_CSR_WORDS = 16;  // KEY_DATA0 to KEY_DATA15, 32 bits each
  localparam int unsigned KEY_MODE_BITS = 20;  // policy bits 19:0, bit m for mode_e value m

  // What one load-port transfer or one KEY_CMD write asks for.
  typedef enum logic [1:0] {
    KEY_OP_LOAD      = 2'd0,  // zeroize the slot, then store key, length and policy
    KEY_OP_LOAD_LOCK = 2'd1,  // as LOAD, then set the slot's lock bit
    KEY_OP_ZEROIZE   = 2'd2,  // end the slot's users, then clear the slot
    KEY_OP_LOCK      = 2'd3   // set the lock bit of the slot as it is
  } key_op_e;

  // Slot policy, declared from bit 31 down to bit 0. Bits 19:0 allow a mode by its mode_e
  // value: bits 5:0 HMAC with the six SHA-2 modes, bits 19:16 the four KMAC modes; the
  // reserved bits are stored as zero whatever the load carries.
  typedef struct packed {
    logic [MAX_QUEUES-1:0] queues;  // 31:24: bit q, queue q may use the key
    logic [3:0]            rsvd20;  // 23:20: zero
    logic [3:0]            kmac;    // 19:16: KMAC128, KMAC256, KMACXOF128, KMACXOF256
    logic [9:0]            rsvd6;   // 15:6: zero (unkeyed modes never use a key)
    logic [5:0]            hmac;    // 5:0: SHA-224, SHA-256, SHA-384, SHA-512, /224, /256
  } key_policy_t;

  // Why a load, zeroization or lock was refused (KEY_STATUS.REASON, the port's done report).
  typedef enum logic [2:0] {
    KEY_REF_NONE    = 3'd0,  // taken
    KEY_REF_LOCKED  = 3'd1,  // a load of a locked slot, or a zeroization of one from the CSRs
    KEY_REF_SLOT    = 3'd2,  // slot index not below the number of slots
    KEY_REF_LENGTH  = 3'd3,  // length above KEY_MAX_BYTES
    KEY_REF_BUSY    = 3'd4,  // a KEY_CMD write while the CSR path's operation is in flight
    KEY_REF_CSR_OFF = 3'd5,  // CFG_LOCK.KEY_CSR set: loads and locks over the CSRs refused
    KEY_REF_RESET   = 3'd6   // an engine-domain reset ended it in flight: every slot is empty
  } key_refuse_e;

  // Per-slot state in flops (the key bits are in the SECDED RAM, words {slot, word}).
  typedef struct packed {
    key_gen_t             gen;      // load count: every load and zeroization that took effect
    key_policy_t          policy;   // zero while the slot is empty
    logic [KEY_LEN_W-1:0] len;      // key bytes, 0 to 64; zero while empty
    logic                 locked;   // set by LOAD_LOCK or LOCK, cleared only by reset
    logic                 closing;  // a load or zeroization is under way: no new user
    logic                 valid;    // the slot holds a key
  } key_meta_t;

  // One operation from the aclk intake register (load port or CSR path) to the key store.
  typedef struct packed {
    key_op_e               op;
    logic [KEY_SLOT_W-1:0] slot;
    logic [KEY_LEN_W-1:0]  len;       // LOAD, LOAD_LOCK
    key_policy_t           policy;    // LOAD, LOAD_LOCK
    logic [KEY_W-1:0]      key;       // LOAD, LOAD_LOCK: byte 0 in bits 7:0; else zero
    logic                  from_csr;  // the CSR path (a locked slot refuses its zeroization)
  } key_load_t;

  // Report of one operation back to aclk: KEY_STATUS or the port's key_done_o.
  typedef struct packed {
    logic                  from_csr;
    key_op_e               op;
    logic [KEY_SLOT_W-1:0] slot;
    key_refuse_e           reason;    // KEY_REF_NONE: the operation took effect
  } key_done_t;

  // Kind of a key request from an engine. A FETCH returns the key; a HOLD (a keyed session
  // part that needs no key bytes) registers the engine as a user of the slot and returns none.
  typedef enum logic {
    KEY_USE_FETCH = 1'b0,
    KEY_USE_HOLD  = 1'b1
  } key_use_e;

  // Error report of one key store read to the RAS unit (pulse).
  typedef struct packed {
    logic                  corr;    // single-bit error, corrected
    logic                  uncorr;  // uncorrectable error
    logic                  scrub;   // found by the scrubber (else by a key fetch)
    logic [KEY_ADDR_W-1:0] addr;    // RAM word address {slot, word}
  } key_err_t;

  // ---------------------------------------------------------------------------------------------
  // Node stack of one core (eclk), as the RAS unit sees it: injection, scrubbing and error
  // reports. Chain and tree sequencer microarchitecture, section "Node stack".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned STK_WORDS = 64;  // node stack words per core
  localparam int unsigned STK_ADDR_W = $clog2(STK_WORDS);  // node stack word address
  localparam int unsigned STK_WORD_W = 64;  // data bits of one node stack word (SECDED adds 8)
  localparam int unsigned STK_CODE_W = STK_WORD_W + secded_check_bits(STK_WORD_W);  // codeword

  // Error report of one node stack read to the RAS unit (pulse).
  typedef struct packed {
    logic                  corr;    // single-bit error, corrected
    logic                  uncorr;  // uncorrectable error
    logic                  scrub;   // found by the scrubber (else by a node read)
    logic [STK_ADDR_W-1:0] addr;    // RAM word address
  } stk_err_t;

  // Spill and refill of a tree job's node stack: a node of W words goes to the job's spill area
  // at a byte offset and comes back from it (chain and tree sequencer microarchitecture,
  // "Window, spill and refill" and "Spill and refill interfaces").
  localparam int unsigned SPILL_OFF_W = 16;  // byte offset in the spill area (spill_len bits)
  localparam int unsigned SPILL_LEN_W = 7;  // bytes of one node, 8 x W: 16 to 64

  // One word of a spilled node, word 0 first; every word carries the node's offset and size.
  typedef struct packed {
    logic [SPILL_OFF_W-1:0] off;
    logic [SPILL_LEN_W-1:0] len;   // bytes of the node, 8 x W
    logic [STK_WORD_W-1:0]  data;  // bytes in memory order from bits 7:0
    logic                   last;  // the node's last word
  } spill_beat_t;

  // Refill request: the node at `off` of the spill area, `len` bytes.
  typedef struct packed {
    logic [SPILL_OFF_W-1:0] off;
    logic [SPILL_LEN_W-1:0] len;
  } rf_req_t;

  // One word of a refilled node, as the read DMA returned it.
  typedef struct packed {
    logic [STK_WORD_W-1:0] data;
    logic                  last;    // the node's last word
    logic                  poison;  // from a failed read
    status_e               status;  // why poisoned (ST_RD_*), else ST_OK
  } rf_beat_t;

  // ---------------------------------------------------------------------------------------------
  // CSR periphery (aclk): access rules, configuration locks and the causes behind the error
  // interrupt. CSR periphery specification, sections "Access rules", "Configuration locks"
  // and "Error causes".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AXPROT_PRIV = 0;  // AxPROT[0]: 1 privileged access
  localparam int unsigned AXPROT_NONSEC = 1;  // AxPROT[1]: 1 non-secure access
  localparam int unsigned COAL_CNT_W = 8;  // IRQ_COAL.COUNT
  localparam int unsigned COAL_TIME_W = 16;  // IRQ_COAL.TIMEOUT, in COAL_CTRL ticks
  localparam int unsigned PERF_CNT_W = 48;  // performance counters, read as LO and HI

  // Who may access a register (AxPROT). A refused access answers SLVERR, writes nothing and
  // reads 0.
  typedef enum logic [1:0] {
    CSR_ACC_ANY      = 2'd0,  // any AxPROT
    CSR_ACC_PRIV     = 2'd1,  // AxPROT[0] = 1 (privileged), secure or not
    CSR_ACC_PRIV_SEC = 2'd2   // AxPROT[0] = 1 and AxPROT[1] = 0 (privileged and secure)
  } csr_acc_e;

  // CFG_LOCK bits: each set by writing 1, cleared only by a reset of the bus domain.
  typedef enum logic [1:0] {
    CFG_LOCK_QCFG    = 2'd0,  // queue ring bases, SIZE, SQ_HEAD, QCTRL policy, coalescing
    CFG_LOCK_KEY_CSR = 2'd1,  // key loads and locks over the CSRs (zeroization stays open)
    CFG_LOCK_RAS_INJ = 2'd2   // the RAS injection registers
  } cfg_lock_e;

  // ERR_CAUSE bits: each sets IRQ_STATUS.ERR while ERR_CAUSE_EN enables it.
  typedef enum logic [3:0] {
    ERR_CAUSE_CPL      = 4'd0,  // a completion record with a status other than ST_OK
    ERR_CAUSE_CPL_FAIL = 4'd1,  // a completion-record write failed
    ERR_CAUSE_RAS      = 4'd2,  // a RAS_CAUSE bit that RAS_CAUSE_EN enables
    ERR_CAUSE_DECODE   = 4'd3,  // an access to an unmapped address or a read-only register
    ERR_CAUSE_PROT     = 4'd4,  // an access refused by its AxPROT
    ERR_CAUSE_LOCKED   = 4'd5,  // a write refused by CFG_LOCK or by a refused ring write
    ERR_CAUSE_KEY      = 4'd6,  // a key load, zeroization or lock refused
    ERR_CAUSE_KEY_USE  = 4'd7   // a job ended with ST_KEY_POLICY, ST_KEY_ZEROIZED or ST_ECC_KEY
  } err_cause_e;

  // ---------------------------------------------------------------------------------------------
  // RAS unit (aclk): error sources, syndrome classes, the detail word of the completion record
  // and the error log record. RAS unit microarchitecture, sections "Error record" and
  // "Injection".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RAS_SRC_W = 5;  // error source field
  localparam int unsigned RAS_CLASS_W = 3;  // syndrome class field
  localparam int unsigned RAS_ADDR_W = 16;  // word address, lane index or AXI ID
  localparam int unsigned RAS_CNT_W = 16;  // saturating event counters
  localparam int unsigned RAS_TS_W = 32;  // time stamp: aclk cycles, wrapping
  localparam int unsigned RAS_SEQ_W = 16;  // error log sequence number, wrapping
  localparam int unsigned RAS_NUM_RAMS = 7;  // SECDED RAMs with a counter and an injector
  localparam int unsigned RAS_NUM_SCRUB = 4;  // scrubbed RAMs (SCRUB_CTRL.ENABLE bits)
  localparam int unsigned RAS_LOG_DEPTH = 32;  // error log records
  localparam int unsigned RAS_BITPOS_W = 8;  // injected codeword bit position
  localparam int unsigned RAS_TO_LIMIT_W = 8;  // response time-out limit in ticks
  localparam int unsigned RAS_TO_PRESCALE_W = 4;  // tick = 2^PRESCALE aclk cycles
  // Dropped engine-side reports: one Gray-coded counter per drop point in eclk (eclk at most
  // 2^RAS_DROP_CNT_W - 2 times aclk), and the drops one crossing gives aclk in one cycle.
  localparam int unsigned RAS_DROP_CNT_W = 3;
  localparam int unsigned RAS_DROP_W = 5;
  typedef logic [RAS_DROP_W-1:0] ras_drops_t;  // drops one crossing gives aclk in a cycle
  localparam int unsigned PAR_WORD_W = 5;  // word index inside a parity group
  localparam int unsigned PAR_BIT_W = 6;  // data bit inside a parity word

  // Where an error was found. The seven RAM sources come first (1 to 7): their value minus 1
  // indexes the counter and injection registers.
  typedef enum logic [RAS_SRC_W-1:0] {
    RAS_SRC_NONE     = 5'd0,   // no error (detail of ST_OK and of field-check statuses)
    RAS_SRC_PREFETCH = 5'd1,   // descriptor prefetch buffer (queue manager)
    RAS_SRC_RDBUF    = 5'd2,   // read buffer (read DMA)
    RAS_SRC_WRBUF    = 5'd3,   // burst buffer (write DMA)
    RAS_SRC_CTX      = 5'd4,   // context store
    RAS_SRC_KEY      = 5'd5,   // key store
    RAS_SRC_STACK    = 5'd6,   // tree node stack of a core
    RAS_SRC_ERRLOG   = 5'd7,   // the error log RAM itself
    RAS_SRC_BANK     = 5'd8,   // state bank lanes of a core
    RAS_SRC_CHAIN    = 5'd9,   // SHA-2 chaining registers H0..H7 of a core
    RAS_SRC_BLKBUF   = 5'd10,  // message block buffer of a core
    RAS_SRC_PRECOMP  = 5'd11,  // SHA-2 precompute registers of a core
    RAS_SRC_CONST    = 5'd12,  // constant register of a core
    RAS_SRC_CAPTURE  = 5'd13,  // squeeze unit capture register of a core
    RAS_SRC_AXI_DESC = 5'd16,  // AXI descriptor read
    RAS_SRC_AXI_RD   = 5'd17,  // AXI data read (source, N and S, template, leaves, refill)
    RAS_SRC_AXI_WR   = 5'd18,  // AXI data write (output, spill)
    RAS_SRC_AXI_CPL  = 5'd19,  // AXI completion-record write
    RAS_SRC_ERESET   = 5'd20   // a job ended by a reset of the engine domain alone
  } ras_src_e;

  // Syndrome class of an error.
  typedef enum logic [RAS_CLASS_W-1:0] {
    RAS_CLASS_NONE    = 3'd0,
    RAS_CLASS_CORR    = 3'd1,  // single-bit error, corrected
    RAS_CLASS_UNCORR  = 3'd2,  // uncorrectable SECDED syndrome
    RAS_CLASS_PARITY  = 3'd3,  // parity check failed
    RAS_CLASS_SLVERR  = 3'd4,  // AXI SLVERR response
    RAS_CLASS_DECERR  = 3'd5,  // AXI DECERR response
    RAS_CLASS_TIMEOUT = 3'd6,  // response missing past its time-out
    RAS_CLASS_RESET   = 3'd7   // job ended by a domain reset
  } ras_class_e;

  // Error word: the completion record's detail field and word 0 of an error log record,
  // declared from bit 31 down to bit 0.
  typedef struct packed {
    ras_src_e              src;        // 31:27
    ras_class_e            cls;        // 26:24
    logic [1:0]            rsvd22;     // 23:22: zero
    logic [QUEUE_W-1:0]    queue;      // 21:19: queue of the job (job_valid)
    logic                  job_valid;  // 18: queue and sq_index name the affected job
    logic [CORE_W-1:0]     core;       // 17:16: core of an engine-side source, else 0
    logic [RAS_ADDR_W-1:0] addr;       // 15:0: RAM word, parity word index or AXI ID
  } ras_err_word_t;

  // One error log record (three CSR words), declared from the last word down to word 0.
  typedef struct packed {
    logic [RAS_TS_W-1:0]   time_stamp;  // word 2: RAS_TIME when the event reached the log
    logic [RAS_SEQ_W-1:0]  seq;         // word 1, 31:16: events seen, dropped ones included
    logic [RING_IDX_W-1:0] sq_index;    // word 1, 15:0: submission index (job_valid)
    ras_err_word_t         err;         // word 0
  } ras_log_rec_t;

  // Error event from a unit to the RAS unit (aclk pulse; engine-side events cross first).
  typedef struct packed {
    ras_err_word_t         err;
    logic [RING_IDX_W-1:0] sq_index;
    logic                  scrub;     // found by a scrubber, not by a job's read
  } ras_event_t;

  // Injection command of one SECDED RAM, a level while armed (INJ_RAM register fields).
  typedef struct packed {
    logic                    armed;    // flip the bits on the next access of the kind below
    logic                    on_read;  // 0: next write stores the flip; 1: next read sees it
    logic                    double;   // flip bit1 as well
    logic [RAS_BITPOS_W-1:0] bit0;     // codeword bit position
    logic [RAS_BITPOS_W-1:0] bit1;     // second position (double)
  } ras_inj_t;

  // Parity-protected register groups of one core (INJ_PAR.GROUP).
  typedef enum logic [2:0] {
    PAR_GRP_BANK    = 3'd0,  // state bank lanes 0..24
    PAR_GRP_CHAIN   = 3'd1,  // chaining registers H0..H7
    PAR_GRP_BLKBUF  = 3'd2,  // block buffer words 0..20
    PAR_GRP_PRECOMP = 3'd3,  // pre_q and dpre_q
    PAR_GRP_CONST   = 3'd4,  // constant register
    PAR_GRP_CAPTURE = 3'd5   // squeeze capture words 0..20
  } par_grp_e;

  // What a parity injection flips (INJ_PAR.KIND).
  typedef enum logic [1:0] {
    PAR_INJ_CHECK = 2'd0,  // the parity bit of word0
    PAR_INJ_DATA  = 2'd1,  // data bit bit_idx of word0
    PAR_INJ_TWO   = 2'd2   // data bit bit_idx of word0 and of word1 (two parity words)
  } par_inj_e;

  // Parity injection command of one core, a level while armed (INJ_PAR register fields).
  typedef struct packed {
    logic                  armed;
    par_grp_e              group;
    par_inj_e              kind;
    logic [PAR_WORD_W-1:0] word0;
    logic [PAR_WORD_W-1:0] word1;
    logic [PAR_BIT_W-1:0]  bit_idx;
  } par_inj_t;

  // Source of a core's parity group (RAS unit microarchitecture, "Error sources").
  function automatic ras_src_e par_group_src(par_grp_e group);
    ras_src_e src;
    unique case (group)
      PAR_GRP_BANK:    src = RAS_SRC_BANK;
      PAR_GRP_CHAIN:   src = RAS_SRC_CHAIN;
      PAR_GRP_BLKBUF:  src = RAS_SRC_BLKBUF;
      PAR_GRP_PRECOMP: src = RAS_SRC_PRECOMP;
      PAR_GRP_CONST:   src = RAS_SRC_CONST;
      PAR_GRP_CAPTURE: src = RAS_SRC_CAPTURE;
      default:         src = RAS_SRC_BANK;
    endcase
    return src;
  endfunction

  // Error word of a completion record from the job's status: the source and class that the
  // status stands for, the job's queue, the core (engine-side sources only) and the failing
  // address. eng_src, where given and not RAS_SRC_NONE, is the source that the engine found
  // for an ST_STATE_PARITY status (its parity group's); the status alone stands for BANK. An
  // ST_ABORTED status with eng_src ERESET (a job lost to a reset of the engine domain alone)
  // gives ERESET, class RESET, with the core in the core field and in the address. A status
  // that no RAS source gives (ST_OK, field checks, key and context states, other aborts)
  // gives 0.
  // RAS unit microarchitecture, section "Error word and record".
  function automatic ras_err_word_t ras_status_word(
      status_e status, logic [QUEUE_W-1:0] queue, logic [CORE_W-1:0] core,
      logic [RAS_ADDR_W-1:0] addr, ras_src_e eng_src = RAS_SRC_NONE);
    ras_err_word_t w;
    w     = '0;
    w.src = RAS_SRC_NONE;
    w.cls = RAS_CLASS_NONE;
    unique case (status)
      ST_DESC_SLVERR:  {w.src, w.cls} = {RAS_SRC_AXI_DESC, RAS_CLASS_SLVERR};
      ST_DESC_DECERR:  {w.src, w.cls} = {RAS_SRC_AXI_DESC, RAS_CLASS_DECERR};
      ST_DESC_TIMEOUT: {w.src, w.cls} = {RAS_SRC_AXI_DESC, RAS_CLASS_TIMEOUT};
      ST_RD_SLVERR:    {w.src, w.cls} = {RAS_SRC_AXI_RD, RAS_CLASS_SLVERR};
      ST_RD_DECERR:    {w.src, w.cls} = {RAS_SRC_AXI_RD, RAS_CLASS_DECERR};
      ST_RD_TIMEOUT:   {w.src, w.cls} = {RAS_SRC_AXI_RD, RAS_CLASS_TIMEOUT};
      ST_WR_SLVERR:    {w.src, w.cls} = {RAS_SRC_AXI_WR, RAS_CLASS_SLVERR};
      ST_WR_DECERR:    {w.src, w.cls} = {RAS_SRC_AXI_WR, RAS_CLASS_DECERR};
      ST_WR_TIMEOUT:   {w.src, w.cls} = {RAS_SRC_AXI_WR, RAS_CLASS_TIMEOUT};
      ST_ECC_DESC:     {w.src, w.cls} = {RAS_SRC_PREFETCH, RAS_CLASS_UNCORR};
      ST_ECC_RDBUF:    {w.src, w.cls} = {RAS_SRC_RDBUF, RAS_CLASS_UNCORR};
      ST_ECC_WRBUF:    {w.src, w.cls} = {RAS_SRC_WRBUF, RAS_CLASS_UNCORR};
      ST_ECC_CTX:      {w.src, w.cls} = {RAS_SRC_CTX, RAS_CLASS_UNCORR};
      ST_ECC_KEY:      {w.src, w.cls} = {RAS_SRC_KEY, RAS_CLASS_UNCORR};
      ST_ECC_STACK:    {w.src, w.cls} = {RAS_SRC_STACK, RAS_CLASS_UNCORR};
      ST_STATE_PARITY: {w.src, w.cls} = {RAS_SRC_BANK, RAS_CLASS_PARITY};
      default:         {w.src, w.cls} = {RAS_SRC_NONE, RAS_CLASS_NONE};
    endcase
    if (status == ST_STATE_PARITY && eng_src != RAS_SRC_NONE) begin
      w.src = eng_src;
    end
    if (status == ST_ABORTED && eng_src == RAS_SRC_ERESET) begin
      {w.src, w.cls} = {RAS_SRC_ERESET, RAS_CLASS_RESET};
    end
    if (w.src != RAS_SRC_NONE) begin
      w.queue     = queue;
      w.job_valid = 1'b1;
      w.addr      = addr;
      if (w.src == RAS_SRC_STACK || (w.src >= RAS_SRC_BANK && w.src <= RAS_SRC_CAPTURE)) begin
        w.core = core;
      end
      if (w.src == RAS_SRC_ERESET) begin
        w.core = core;
        w.addr = RAS_ADDR_W'(core);
      end
    end
    return w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] num_cores;         // unified cores, 1 to 4
    logic [31:0] num_queues;        // submission/completion ring pairs, 1 to 8
    logic [31:0] num_ctx;           // saved context slots, 1 to 64
    logic [31:0] num_keys;          // key slots, 1 to 16
    logic [31:0] axi_data_w;        // AXI4 manager data width, 64 or 128
    logic [31:0] rd_outstanding;    // read bursts in flight, 1 to 16
    logic [31:0] rd_buf_bytes;      // read buffer bytes, 16 beats per outstanding burst
    logic [31:0] wr_outstanding;    // write bursts in flight, 1 to 8
    logic [31:0] tree_stack_depth;  // tree node stack entries
  } cfg_t;

  localparam cfg_t CFG_DATACENTER_ROT = '{
      num_cores: 32'd4,
      num_queues: 32'd8,
      num_ctx: 32'd64,
      num_keys: 32'd16,
      axi_data_w: 32'd128,
      rd_outstanding: 32'd16,
      rd_buf_bytes: 32'd4096,
      wr_outstanding: 32'd8,
      tree_stack_depth: 32'd256
  };

  localparam cfg_t CFG_SECURE_BOOT = '{
      num_cores: 32'd1,
      num_queues: 32'd2,
      num_ctx: 32'd4,
      num_keys: 32'd2,
      axi_data_w: 32'd64,
      rd_outstanding: 32'd2,
      rd_buf_bytes: 32'd512,
      wr_outstanding: 32'd2,
      tree_stack_depth: 32'd64
  };

  // Configuration selector for hce_top.
  typedef enum int unsigned {
    CONFIG_DATACENTER_ROT = 0,
    CONFIG_SECURE_BOOT    = 1
  } config_e;

  function automatic cfg_t cfg_of(config_e sel);
    return (sel == CONFIG_SECURE_BOOT) ? CFG_SECURE_BOOT : CFG_DATACENTER_ROT;
  endfunction

  // Check bits of the SECDED code for data_w data bits: the smallest r with 2^(r-1) >= data_w + r
  // (an extended Hamming or Hsiao code); 7 for 32 bits, 8 for 64, 9 for 128.
  function automatic int unsigned secded_check_bits(int unsigned data_w);
    int unsigned r;
    r = 2;
    while ((1 << (r - 1)) < (data_w + r)) begin
      r++;
    end
    return r;
  endfunction

  // Ceiling log2 for sizing index fields (at least 1 bit).
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : unsigned'($clog2(value));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Mode properties, one decode used by every unit
  // ---------------------------------------------------------------------------------------------
  function automatic logic mode_is_sha2(mode_e mode);
    return mode inside {MODE_SHA224, MODE_SHA256, MODE_SHA384, MODE_SHA512, MODE_SHA512_224,
                        MODE_SHA512_256};
  endfunction

  function automatic logic mode_is_sha256_family(mode_e mode);
    return mode inside {MODE_SHA224, MODE_SHA256};
  endfunction

  function automatic logic mode_is_keccak(mode_e mode);
    return mode inside {MODE_SHA3_224, MODE_SHA3_256, MODE_SHA3_384, MODE_SHA3_512,
                        MODE_SHAKE128, MODE_SHAKE256, MODE_CSHAKE128, MODE_CSHAKE256,
                        MODE_KMAC128, MODE_KMAC256, MODE_KMACXOF128, MODE_KMACXOF256};
  endfunction

  function automatic logic mode_is_xof(mode_e mode);
    return mode inside {MODE_SHAKE128, MODE_SHAKE256, MODE_CSHAKE128, MODE_CSHAKE256,
                        MODE_KMACXOF128, MODE_KMACXOF256};
  endfunction

  function automatic logic mode_is_kmac(mode_e mode);
    return mode inside {MODE_KMAC128, MODE_KMAC256, MODE_KMACXOF128, MODE_KMACXOF256};
  endfunction

  function automatic logic mode_has_cust(mode_e mode);
    return mode inside {MODE_CSHAKE128, MODE_CSHAKE256, MODE_KMAC128, MODE_KMAC256,
                        MODE_KMACXOF128, MODE_KMACXOF256};
  endfunction

  function automatic logic mode_is_valid(mode_e mode);
    return mode_is_sha2(mode) || mode_is_keccak(mode);
  endfunction

  // Core compression function of a mode.
  function automatic core_alg_e mode_core_alg(mode_e mode);
    unique case (mode)
      MODE_SHA224:     return CALG_SHA224;
      MODE_SHA256:     return CALG_SHA256;
      MODE_SHA384:     return CALG_SHA384;
      MODE_SHA512:     return CALG_SHA512;
      MODE_SHA512_224: return CALG_SHA512_224;
      MODE_SHA512_256: return CALG_SHA512_256;
      default:         return CALG_KECCAK;
    endcase
  endfunction

  // Block size (SHA-2) or rate (Keccak) in bytes.
  function automatic logic [7:0] mode_block_bytes(mode_e mode);
    unique case (mode)
      MODE_SHA224, MODE_SHA256:                                     return 8'd64;
      MODE_SHA384, MODE_SHA512, MODE_SHA512_224, MODE_SHA512_256:   return 8'd128;
      MODE_SHA3_224:                                                return 8'd144;
      MODE_SHA3_256:                                                return 8'd136;
      MODE_SHA3_384:                                                return 8'd104;
      MODE_SHA3_512:                                                return 8'd72;
      MODE_SHAKE128, MODE_CSHAKE128, MODE_KMAC128, MODE_KMACXOF128: return 8'd168;
      default:                                                      return 8'd136;
    endcase
  endfunction

  // Digest bytes of a fixed-output mode; the default output length of an XOF mode (the
  // security strength doubled, as the SHAKE128 and SHAKE256 fixed-output test modes use).
  function automatic logic [7:0] mode_digest_bytes(mode_e mode);
    unique case (mode)
      MODE_SHA224, MODE_SHA512_224, MODE_SHA3_224:                  return 8'd28;
      MODE_SHA256, MODE_SHA512_256, MODE_SHA3_256:                  return 8'd32;
      MODE_SHA384, MODE_SHA3_384:                                   return 8'd48;
      MODE_SHA512, MODE_SHA3_512:                                   return 8'd64;
      MODE_SHAKE128, MODE_CSHAKE128, MODE_KMAC128, MODE_KMACXOF128: return 8'd32;
      default:                                                      return 8'd64;
    endcase
  endfunction

endpackage

`default_nettype wire
