// Step control of the chain and tree sequencer: one chain or tree job at a time in one job lane
// (lane 0: any job; lane 1: a pair's second SHA-256 chain job, or a split tree's leaf pairs).
// Function: decodes a job's header; reads a SEQ_PRE_CTX slot's chaining value from the context
// store (lane 0); takes its stream (SEQ_PRE_MEM prefix block, template, then the first chain
// value or the leaves) into the image, the value register or the leaf buffer; runs the prefix
// pass once; finalizes the image. Chain: per step the counter and chain value patch, the
// command, the midstate, the one-cycle block load, the capture. Tree: the post-order reduction
// (sequencer document, "Tree reduction order"), a pop of the left sibling or a push per node,
// its height and index patched; split tree (Lane1): lane 1 hashes the leaf pairs into the node
// FIFO, lane 0 reduces the FIFO's nodes. XMSS form (lane 0): two PRF passes and F per step,
// three and H per node, one after another. The n-byte result goes out with one status. A read,
// context, parity, stack, spill or refill error or an abort ends the job with no output once no
// pass is in flight and its stream has been taken; the status waits for the stack to be quiet.
// Latency per chain step: the next step's command and midstate go to the core during the
// compression, the capture cycle patches the next block, the block load follows: 4 cycles above
// the 64 rounds (sequencer document, "Cycle budgets"). A tree node: its command early (unsplit)
// or in its last patch cycle, one patch cycle per child, the stack's pop or push between passes.
// Handshakes: valid/ready on the header, stream, core, context store, output and status ports;
// the core's final state is captured in the sqz handshake cycle (the prefix read's response and
// words in their own); abort_i is a pulse.

`default_nettype none

module hce_seq_ctl #(
    parameter bit Lane1 = 1'b0  // job lane 1: a pair's second chain job, a split tree's leaves
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Chain or tree job header
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::eng_job_t job_i,
    // Stream of lane 0
    input wire logic dat_valid_i,
    output logic dat_ready_o,
    input wire hce_pkg::ebeat_t dat_i,
    // Core: pass commands, one-cycle block loads, midstate, final state
    output logic cmd_valid_o,
    input wire logic cmd_ready_i,
    output hce_pkg::core_cmd_t cmd_o,
    output logic blk_valid_o,
    input wire logic blk_ready_i,
    output hce_pkg::core_blk_t blk_o,
    output logic mid_valid_o,
    input wire logic mid_ready_i,
    output hce_pkg::core_mid_t mid_o,  // the midstate register, whole
    input wire logic sqz_valid_i,
    output logic sqz_ready_o,
    input wire logic sqz_err_i,  // parity error in the pass
    // Output stream and status
    output logic out_valid_o,
    input wire logic out_ready_i,
    output hce_pkg::ebeat_t out_o,
    output logic sts_valid_o,
    input wire logic sts_ready_i,
    output hce_pkg::eng_sts_t sts_o,
    // Template image
    output hce_seq_pkg::seq_job_t job_o,
    output logic img_wr_o,
    output logic [hce_seq_pkg::IMG_WORD_W-1:0] img_wr_word_o,
    output logic img_fin_o,
    output logic img_patch_o,
    output logic [31:0] img_ctr_o,
    output logic [31:0] img_idx_o,
    output logic [7:0] img_val_off_o,
    output logic [7:0] img_rot_o,
    output hce_seq_pkg::seq_src_e img_src_o,
    output logic img_blk_idx_o,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] img_blk_i,
    output logic [hce_seq_pkg::LEN_FIELD_W-1:0] img_len_o,  // the padding's message bits
    output logic [1:0] img_km_o,  // XMSS form: the key-and-mask word of the PRF call
    // XMSS form: the F or H pass's blocks (hce_seq_xmsg), its register operations
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] xm_blk_i,
    output logic [1:0] xm_blk_idx_o,
    output logic xm_key_cap_o,  // KEY into the key register
    output logic xm_lft_load_o,  // a leaf pair's left leaf into the left-child register
    output logic xm_lft_xor_o,  // BM0 into the left child
    output logic val_xor_o,  // BM (chain) or BM1 (tree) into the value register
    output logic val_align_o,  // the first chain value moved down by val_align_keep_o bytes
    output logic [hce_pkg::EKEEP_CNT_W-1:0] val_align_keep_o,
    // Value registers
    output logic val_shift_o,
    output logic val_cap_o,
    output logic val_mid_cap_o,
    output logic val_mid_wr_o,  // the context word ctx_word_i into the midstate register
    output logic val_load_o,
    output logic [$clog2(hce_seq_pkg::VAL_BEATS)-1:0] val_beat_o,
    input wire logic [hce_pkg::EBEAT_W-1:0] val_beat_data_i,
    input wire logic [hce_seq_pkg::MID_WORDS-1:0][hce_pkg::LANE_W-1:0] val_mid_i,
    // Leaf buffer
    output logic leaf_clear_o,
    output logic leaf_push_o,
    output logic [3:0] leaf_skip_o,
    input wire logic leaf_room_i,
    output logic leaf_pop_o,
    output logic leaf_pop_two_o,
    input wire logic [7:0] leaf_fill_i,
    // Node stack
    output logic stk_clear_o,
    output logic stk_push_o,
    output logic stk_pop_o,
    input wire logic stk_busy_i,
    input wire logic stk_ecc_err_i,
    input wire logic stk_xfer_err_i,  // a spill write or refill read failed
    input wire hce_pkg::status_e stk_xfer_sts_i,  // its status
    input wire logic stk_quiet_i,  // no spill or refill of the job is outstanding
    // Control
    input wire logic abort_i,  // pulse: end the job of lane 0
    output logic idle_o,  // no job
    output logic cmd_soon_o,  // a command of its own follows (pass pairing)
    output logic whole_o,  // the job takes the whole core (not a plain SHA-256 chain, a split tree)
    // Split tree (hce_seq_pkg::tree_splits): lane 1 hashes the leaf pairs into the node FIFO,
    // lane 0 reduces the FIFO's nodes; the other lane's signals
    output logic stop_o,  // lane 0: the job has failed or was aborted
    input wire logic peer_stop_i,  // lane 1: lane 0's stop_o
    input wire logic peer_fin_i,  // lane 1: lane 0's image was finalized in the last cycle
    output logic copy_o,  // lane 1: take lane 0's image and midstate register now
    input wire logic [$clog2(hce_seq_pkg::NODE_FIFO_WORDS+1)-1:0] fifo_count_i,  // lane 0
    input wire logic fifo_room_i,  // lane 1: a node fits in the FIFO
    output logic fifo_push_o,  // lane 1: the value register into the FIFO
    output logic part_err_o,  // lane 1: a parity error ended its part (held to the next job)
    input wire logic part_err_i,  // lane 0: lane 1's part_err_o
    input wire logic peer_idle_i,  // lane 0: lane 1 is idle (its part has ended)
    // Context store: the prefix read of a SEQ_PRE_CTX job (lane 0), its response and the
    // slot's chaining words
    output logic ctx_req_valid_o,
    input wire logic ctx_req_ready_i,
    output hce_pkg::ctx_req_t ctx_req_o,
    input wire logic ctx_rsp_valid_i,
    output logic ctx_rsp_ready_o,
    input wire hce_pkg::ctx_rsp_t ctx_rsp_i,
    input wire logic ctx_word_valid_i,
    output logic ctx_word_ready_o,
    input wire hce_core_pkg::core_state_word_t ctx_word_i,
    input wire logic ctx_ecc_i  // pulse: an uncorrectable chaining word of the slot
);

  import hce_pkg::*;
  import hce_core_pkg::*;
  import hce_seq_pkg::*;

  typedef enum logic [4:0] {
    S_IDLE,     // no job
    S_IN,       // prefix and template (chain: the whole stream) into the image
    S_COPY,     // split tree, lane 1: waits for lane 0's finalized image
    S_CTX_REQ,  // SEQ_PRE_CTX: the prefix read request to the context store
    S_CTX_RSP,  // ... its response: the slot's checks and byte count
    S_CTX_MID,  // ... the slot's chaining words into the midstate register
    S_PRE_CMD,  // prefix pass command
    S_PRE_BLK,  // prefix block load
    S_PRE_CAP,  // prefix pass final state into the midstate register
    S_FIN,      // padding and length into the image
    S_NEXT,     // tree: the next leaf pair, or the last leaf carried
    S_PATCH,    // counter or height, index, chain value or left child into the image
    S_PATCH2,   // tree: right child into the image
    S_KM,       // XMSS form: the next PRF call's key-and-mask word into the image
    S_CMD,      // pass command, when the core did not take it in the last patch cycle
    S_LOAD,     // midstate and block loads of the pass
    S_CAP,      // pass final state into the value register
    S_DEC,      // tree: push, pop, carry or root
    S_POP,      // tree: left sibling from the stack
    S_PUSH,     // tree: value onto the stack
    S_OUT,      // output beats
    S_DRAIN,    // after an error or abort: the rest of the stream is dropped
    S_STS       // status
  } state_e;

  localparam int unsigned BeatIdxW = $clog2(VAL_BEATS);
  localparam int unsigned ValBytes = Lane1 ? VAL1_BYTES : VAL_BYTES;  // value register bytes
  // Counter values: start_ctr (16 bits) plus at most 255 steps stay below 2^17.
  localparam int unsigned CtrW = 17;

  state_e                    state_q;
  state_e                    state_d;
  seq_job_t                  job_q;
  seq_job_t                  job_dec;
  status_e                   sts_q;  // status of the job so far
  logic                      err_q;  // the job has failed or was aborted
  logic                      in_last_q;  // the stream's last beat was taken
  logic                      pre_done_q;  // the prefix block has been taken from the stream
  logic                      first_q;  // the next patch is the first chain step's
  logic     [BYTE_CNT_W-1:0] bc_q;  // stream bytes taken (prefix and template)
  logic     [           1:0] bk_q;  // blocks loaded in this pass (0 to 2)
  logic                      md_done_q;  // the pass's midstate is loaded (or none is due)
  logic                      nxt_cmd_q;  // the next pass's command has been taken early
  logic                      nxt_off_q;  // tree: it is offered and not yet taken
  logic                      more_passes;  // a pass follows, its command may go early
  logic                      pend_pass;  // a pass is offered or taken and not yet fed
  logic                      bk_done_q;  // every block of the pass is loaded
  logic     [           7:0] step_q;  // chain steps done
  logic     [      CtrW-1:0] ctr_q;  // counter value of the next step
  logic     [  BeatIdxW-1:0] ob_q;  // output beats sent
  logic                      pair_q;  // tree: the node being hashed is a leaf pair's
  logic     [   LEVEL_W-1:0] z_q;  // tree: height of the value (or of the node being hashed)
  logic     [    LEAF_W-1:0] p_q;  // tree: its position in its level
  logic     [    LEAF_W-1:0] q_q;  // tree: next input (leaf pair) index

  // Events
  logic                      job_fire;
  logic                      dat_fire;
  logic                      cmd_fire;
  logic                      blk_fire;
  logic                      mid_fire;
  logic                      cap_fire;
  logic                      out_fire;
  logic                      sts_fire;
  logic                      abort_now;  // an abort that ends the job in this cycle
  logic                      pre_end;  // this beat completes the prefix block
  logic                      tmpl_end;  // tree: this beat holds the template's last byte
  logic     [BYTE_CNT_W-1:0] head_bytes;  // prefix and template bytes
  logic                      blk_last;  // the offered block is the pass's last
  logic                      cmd_patch;  // the command is offered in this patch cycle
  logic                      out_last;  // the offered beat is the job's last
  logic     [           7:0] out_left;  // output bytes not yet sent, this beat's included
  logic                      tree_in;  // tree: leaf beats are taken
  logic                      leaf_pair;  // tree: the next input is a leaf pair
  logic                      leaf_ready;  // tree: its leaves are in the buffer
  logic     [    LEAF_W-1:0] level_count;  // tree: nodes at height z_q, ceil(N / 2^z)
  logic                      safe_stop;  // tree: no pass in flight, an error ends the job here
  logic                      more_steps;  // chain: a step follows the one being captured
  logic                      leaves_a;  // split tree, lane 1: hashes the leaf pairs
  logic                      nodes_b;  // split tree, lane 0: reduces the FIFO's nodes
  logic                      part_err_q;
  logic     [    LEAF_W-1:0] in_count;  // tree: inputs of the reduction (leaves or nodes)
  logic                      a_done;  // lane 1: every leaf has been taken
  logic                      early_cmd;  // chain: the next step's command is offered early
  logic                      cap_patch;  // chain: the next step is patched in this capture

  // XMSS form: the PRF calls and the F or H call of a step or node, in that order
  typedef enum logic [1:0] {
    XP_KEY   = 2'd0,  // PRF with key-and-mask word 0: KEY
    XP_MASK0 = 2'd1,  // PRF with word 1: BM (chain) or BM0 (tree)
    XP_MASK1 = 2'd2,  // PRF with word 2: BM1 (tree)
    XP_HASH  = 2'd3   // F (chain) or H (tree) from the IV
  } xpass_e;

  xpass_e xk_q;  // the pass of the step or node that runs next or now
  logic   xfh;  // the F or H pass
  logic   xprf_last;  // the step's or node's last PRF call
  logic   xcap;  // a capture of an XMSS-form pass
  localparam int unsigned AlignW = 7;  // 0 to VAL_BYTES
  logic [AlignW-1:0] align_q;  // bytes the first chain value still moves down

  // Prefix read (SEQ_PRE_CTX) and the padding's message length
  logic              ctx_req_q;  // the prefix read is owed to the context store
  logic              ctx_req_fire;
  logic              ctx_rsp_fire;
  logic              ctx_word_fire;
  logic              ctx_words_q;  // the last chaining word has been taken
  logic              ctx_mid_end;  // ... or is taken now
  localparam int unsigned LenLeftW = $clog2(LEN_CHUNKS + 1);

  logic        [ LEN_FIELD_W-1:0] len_q;
  logic        [    LenLeftW-1:0] len_left_q;  // chunks still to add
  logic                           len_c_q;  // carry into the next chunk
  logic        [   LEN_CHUNK_W:0] len_sum;  // the bottom chunk's add, with its carry out
  logic        [ LEN_CHUNK_W-1:0] len_addend;
  logic                           len_step;
  logic        [BYTE_CNT_W+3-1:0] len_stream;  // bits of the stream's prefix and template

  // ---------------------------------------------------------------------------------------------
  // Header decode
  // ---------------------------------------------------------------------------------------------
  desc_chain_t                    chn;
  /* verilator lint_off UNUSEDSIGNAL */  // the fields shared with the chain view
  desc_tree_t                     tre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           hdr_tree;

  assign chn      = desc_chain_t'(job_i.view);
  assign tre      = desc_tree_t'(job_i.view);
  assign hdr_tree = job_i.opcode == OP_TREE;

  // ceil(log2 N) for N of 2 to 4,096: the bit length of N - 1.
  function automatic logic [LEVEL_W-1:0] tree_height(logic [LEAF_W-1:0] leaves);
    logic [ LEAF_W-1:0] last;
    logic [LEVEL_W-1:0] h;
    last = leaves - 1'b1;
    h = '0;
    for (int unsigned b = 0; b < LEAF_W; b++) begin
      if (last[b]) begin
        h = LEVEL_W'(b + 1);
      end
    end
    return h;
  endfunction

  always_comb begin : header_decode
    job_dec = '0;
    job_dec.core = job_i.core;
    job_dec.id = job_i.id;
    job_dec.lane = job_i.paired && job_i.lane;
    job_dec.tree = hdr_tree;
    // Job lane 1 runs SHA-256 jobs only (a pair's second chain job, a split tree's leaves):
    // its image share, value register and the pass pairing hold SHA-256 words only.
    job_dec.fn         = Lane1 ? SFN_SHA256 :
                         (job_i.mode == MODE_SHA512) ? SFN_SHA512 :
                         (job_i.mode == MODE_SHAKE256) ? SFN_SHAKE256 : SFN_SHA256;
    job_dec.pre = chn.ctl.pre_src == SEQ_PRE_MEM;
    job_dec.pre_ctx = !Lane1 && (chn.ctl.pre_src == SEQ_PRE_CTX);
    job_dec.mid = job_dec.pre || job_dec.pre_ctx;
    job_dec.ctx_slot = job_i.ctx_slot;
    job_dec.pre_bytes = job_dec.pre ? mode_block_bytes(job_i.mode) : 8'd0;
    job_dec.tmpl_len = chn.tmpl_len;
    job_dec.n_bytes = chn.n_bytes;
    job_dec.cv_off = chn.cv_off;
    job_dec.right_off = tre.right_off;
    job_dec.ctr_off = chn.ctr_off;
    job_dec.ctr_bytes = chn.widths.ctr_bytes;
    job_dec.cidx_off = chn.cidx_off;
    job_dec.cidx_bytes = chn.widths.idx_bytes;
    job_dec.cidx_val = chn.cidx_val;
    job_dec.start_ctr = chn.start_ctr;
    job_dec.step_count = chn.step_count;
    job_dec.hgt_child = tre.ctl.hgt_child;
    job_dec.leaf_count = LEAF_W'(tre.leaf_count);
    job_dec.top = tree_height(LEAF_W'(tre.leaf_count));
    job_dec.words = 4'((5'(chn.n_bytes[6:3]) + 5'(chn.n_bytes[2:0] != '0)));
    job_dec.split = tree_splits(job_i);
    job_dec.xmss = chn.ctl.xmss;
    // Padding: 0x80 and the 64- or 128-bit length after the template.
    unique case (job_i.mode)
      MODE_SHA512: job_dec.two_blocks = chn.tmpl_len > 8'd111;
      MODE_SHA256: job_dec.two_blocks = chn.tmpl_len > 8'd55;
      default: job_dec.two_blocks = 1'b0;  // SHAKE256: one rate block
    endcase
  end

  assign job_o = job_q;

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  assign leaves_a = Lane1 && job_q.tree && job_q.split;
  assign nodes_b = !Lane1 && job_q.tree && job_q.split;
  assign tree_in = job_q.tree && !leaves_a && !in_last_q && leaf_room_i &&
                   ((state_q == S_FIN) || (state_q == S_NEXT) || (state_q == S_PATCH) ||
                    (state_q == S_PATCH2) || (state_q == S_CMD) || (state_q == S_LOAD) ||
                    (state_q == S_CAP) || (state_q == S_DEC) || (state_q == S_POP) ||
                    (state_q == S_PUSH));
  assign job_ready_o = state_q == S_IDLE;
  assign job_fire = job_valid_i && job_ready_o;
  assign dat_ready_o = (state_q == S_IN) || tree_in || ((state_q == S_DRAIN) && !in_last_q);
  assign dat_fire = dat_valid_i && dat_ready_o;
  // The command does not depend on the patch: it goes with the last patch cycle.
  // A pass's command goes with its last patch, or, for every pass but the first, early: in the
  // capture state of the pass before, once its loads are done (the core holds it as its waiting
  // pass), unless the job has failed. A tree's early command stays offered until taken.
  assign cmd_patch = (state_q == S_KM) ||
                     (job_q.tree ? ((state_q == S_PATCH2) && !nxt_cmd_q && !nxt_off_q) :
                      ((state_q == S_PATCH) && !nxt_cmd_q));
  assign more_steps = (9'(step_q) + 9'd1) < 9'(job_q.step_count);
  // A split tree takes no early command: one lane's early command could join the other lane's
  // next pass, whose block waits for a node that the first lane's pass computes.
  // The XMSS form takes no early command: each of its passes follows the capture before it.
  assign more_passes = job_q.xmss ? 1'b0 :
                       !job_q.tree ? more_steps : (!job_q.split && (z_q != job_q.top));
  assign early_cmd = (state_q == S_CAP) && more_passes && !nxt_cmd_q && !nxt_off_q && !safe_stop;
  assign cmd_valid_o = (state_q == S_PRE_CMD) || (state_q == S_CMD) || cmd_patch || early_cmd ||
                       nxt_off_q;
  assign pend_pass = nxt_cmd_q || nxt_off_q || early_cmd;
  assign cmd_fire = cmd_valid_o && cmd_ready_i;
  assign blk_valid_o = (state_q == S_PRE_BLK) || ((state_q == S_LOAD) && !bk_done_q);
  assign blk_fire = blk_valid_o && blk_ready_i;
  // The midstate follows its command: in the load state, or after an early command.
  assign mid_valid_o = !md_done_q &&
                       ((state_q == S_LOAD) || (state_q == S_CAP) || (state_q == S_PATCH) ||
                        (state_q == S_PATCH2) || (state_q == S_KM) || (state_q == S_CMD) ||
                        (state_q == S_DEC) ||
                        (state_q == S_POP) || (state_q == S_PUSH) || (state_q == S_NEXT));
  assign mid_fire = mid_valid_o && mid_ready_i;
  assign sqz_ready_o = (state_q == S_PRE_CAP) || (state_q == S_CAP);
  assign cap_fire = sqz_valid_i && sqz_ready_o;
  assign out_valid_o = state_q == S_OUT;
  assign out_fire = out_valid_o && out_ready_i;
  // A split tree's status waits for lane 1 to end its part.
  // ... and for every spill write's response and refill of the job (the stack's counts are per
  // job, and the completion record follows every write of the job).
  assign sts_valid_o = (state_q == S_STS) && (!nodes_b || peer_idle_i) && stk_quiet_i && !ctx_req_q;
  assign sts_fire = sts_valid_o && sts_ready_i;
  assign idle_o = state_q == S_IDLE;
  assign whole_o = (job_q.tree && !job_q.split) || (job_q.fn != SFN_SHA256) || job_q.xmss;
  assign stop_o = err_q;
  assign copy_o = (state_q == S_COPY) && peer_fin_i && !peer_stop_i;
  assign fifo_push_o = leaves_a && (state_q == S_DEC);
  assign part_err_o = part_err_q;
  assign a_done = {q_q, 1'b0} >= (LEAF_W + 1)'(job_q.leaf_count);
  // States from which a command offer follows without the other lane's command: the pass
  // pairing holds the other lane's command for a lane in them, so that the two lanes' passes
  // stay together (a lane whose pass is in flight offers its next command after the capture).
  assign cmd_soon_o = (state_q == S_IN) || (state_q == S_FIN) || (state_q == S_DEC) ||
                      (state_q == S_PRE_BLK) || (state_q == S_PRE_CAP) || (state_q == S_LOAD) ||
                      (state_q == S_CAP) ||
                      (state_q == S_POP) || (state_q == S_PUSH) ||
                      ((state_q == S_NEXT) && leaf_ready && (!leaves_a || fifo_room_i)) ||
                      ((state_q == S_PATCH) && !nxt_cmd_q) || (state_q == S_KM);

  // An abort ends a job that has not reached its output; the core drops its pass itself.
  assign abort_now = abort_i && (state_q != S_IDLE) && (state_q != S_OUT) &&
                     (state_q != S_STS) && (state_q != S_DRAIN);

  // The prefix block ends on a beat boundary: every beat but the stream's last is full.
  assign head_bytes = BYTE_CNT_W'(job_q.pre_bytes) + BYTE_CNT_W'(job_q.tmpl_len);
  assign pre_end = job_q.pre && !pre_done_q &&
                   (bc_q + BYTE_CNT_W'(EBEAT_BYTES) == BYTE_CNT_W'(job_q.pre_bytes));
  assign tmpl_end = job_q.tree && (bc_q + BYTE_CNT_W'(dat_i.keep) >= head_bytes);

  // The prefix pass has one block; a step or node pass one or two; an XMSS-form F or H pass
  // one (SHAKE256), two (SHA-2 F) or three (SHA-2 H).
  always_comb begin : block_last
    if (state_q == S_PRE_BLK) begin
      blk_last = 1'b1;
    end else if (xfh) begin
      blk_last = (job_q.fn == SFN_SHAKE256) || (bk_q == (job_q.tree ? 2'd2 : 2'd1));
    end else begin
      blk_last = !job_q.two_blocks || (bk_q != 2'd0);
    end
  end

  // Tree inputs and levels.
  // A split tree's lane 0 takes the leaf pairs' parents from the node FIFO as its inputs.
  assign in_count = nodes_b ? LEAF_W'(((LEAF_W + 1)'(job_q.leaf_count) + 1'b1) >> 1) :
                    job_q.leaf_count;
  assign leaf_pair = {q_q, 1'b1} < (LEAF_W + 1)'(in_count);
  assign leaf_ready = nodes_b ? (32'(fifo_count_i) >= (leaf_pair ? 32'd2 : 32'd1)) :
                      (leaf_fill_i >= (leaf_pair ? {job_q.n_bytes[6:0], 1'b0} : job_q.n_bytes));
  assign level_count = LEAF_W'(((LEAF_W + 1)'(job_q.leaf_count) +
                                ((LEAF_W + 1)'(1) << z_q) - 1'b1) >> z_q);
  assign safe_stop = err_q || stk_ecc_err_i || stk_xfer_err_i || (nodes_b && part_err_i);

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : next_state
    state_d = state_q;
    if (abort_now) begin
      state_d = leaves_a ? S_IDLE : (in_last_q ? S_STS : S_DRAIN);
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (job_fire) begin
            state_d = (Lane1 && job_dec.split) ? S_COPY : job_dec.pre_ctx ? S_CTX_REQ : S_IN;
          end
        end
        // The prefix read: a failed check ends the job before its first hash; the chaining
        // words are taken to the last, also after an uncorrectable one, so that none is left in
        // the context store's buffer; the length's chunked add is done by then (four cycles
        // against eight words).
        S_CTX_REQ: begin
          if (ctx_req_fire) begin
            state_d = S_CTX_RSP;
          end
        end
        S_CTX_RSP: begin
          if (ctx_rsp_fire) begin
            state_d = (ctx_rsp_i.status == ST_OK) ? S_CTX_MID : S_DRAIN;
          end
        end
        S_CTX_MID: begin
          if (ctx_mid_end && (len_left_q == '0)) begin
            state_d = (err_q || ctx_ecc_i) ? S_DRAIN : S_IN;
          end
        end
        S_COPY: begin
          if (peer_stop_i) begin
            state_d = S_IDLE;
          end else if (peer_fin_i) begin
            state_d = S_NEXT;
          end
        end
        S_IN: begin
          if (dat_fire && (dat_i.poison || err_q)) begin
            state_d = dat_i.last ? S_STS : S_DRAIN;
          end else if (dat_fire && pre_end) begin
            state_d = S_PRE_CMD;
          end else if (dat_fire && (dat_i.last || tmpl_end)) begin
            state_d = S_FIN;
          end
        end
        S_PRE_CMD: begin
          if (cmd_fire) begin
            state_d = S_PRE_BLK;
          end
        end
        S_PRE_BLK: begin
          if (blk_fire) begin
            state_d = S_PRE_CAP;
          end
        end
        S_PRE_CAP: begin
          if (cap_fire) begin
            state_d = sqz_err_i ? S_DRAIN : S_IN;
          end
        end
        S_FIN: state_d = job_q.tree ? S_NEXT : S_PATCH;
        S_NEXT: begin
          if (leaves_a && (peer_stop_i || err_q)) begin
            state_d = S_IDLE;
          end else if (safe_stop) begin
            state_d = S_DRAIN;
          end else if (leaf_ready && (!leaves_a || fifo_room_i)) begin
            state_d = leaf_pair ? S_PATCH : S_DEC;
          end
        end
        S_PATCH: begin
          if (job_q.tree) begin
            state_d = S_PATCH2;
          end else begin
            state_d = (nxt_cmd_q || cmd_fire) ? S_LOAD : S_CMD;
          end
        end
        S_PATCH2: state_d = (nxt_cmd_q || cmd_fire) ? S_LOAD : S_CMD;
        S_KM: state_d = cmd_fire ? S_LOAD : S_CMD;
        S_CMD: begin
          if (cmd_fire) begin
            state_d = S_LOAD;
          end
        end
        S_LOAD: begin
          if ((bk_done_q || (blk_fire && blk_last)) && (md_done_q || mid_fire)) begin
            state_d = S_CAP;
          end
        end
        // A chain step with a step after it is patched in its capture cycle from the core's state;
        // a command offered or taken early is held, fed and captured, even after a failure.
        S_CAP: begin
          if (cap_fire) begin
            if (!job_q.tree && (nxt_cmd_q || (early_cmd && cmd_fire))) begin
              state_d = S_LOAD;
            end else if (!job_q.tree && early_cmd) begin
              state_d = S_CMD;
            end else if (leaves_a && (sqz_err_i || err_q)) begin
              state_d = S_IDLE;
            end else if (sqz_err_i || err_q) begin
              state_d = job_q.tree ? S_DRAIN : S_STS;
            end else if (job_q.xmss && !xfh) begin
              state_d = xprf_last ? S_CMD : S_KM;
            end else if (job_q.tree) begin
              state_d = S_DEC;
            end else if (step_q + 8'd1 == job_q.step_count) begin
              state_d = S_OUT;
            end else begin
              state_d = S_PATCH;
            end
          end
        end
        // The root needs every leaf, so the stream has ended when it is reached.
        S_DEC: begin
          if (leaves_a) begin
            state_d = (peer_stop_i || a_done) ? S_IDLE : S_NEXT;
          end else if (safe_stop) begin
            state_d = S_DRAIN;
          end else if (z_q == job_q.top) begin
            state_d = S_OUT;
          end else if (p_q[0]) begin
            state_d = S_POP;
          end else if ((p_q + 1'b1) < level_count) begin
            state_d = S_PUSH;
          end
        end
        S_POP: begin
          if (!stk_busy_i) begin
            state_d = (stk_ecc_err_i || stk_xfer_err_i) ? S_DRAIN : S_PATCH;
          end
        end
        S_PUSH: begin
          if (!stk_busy_i) begin
            state_d = S_NEXT;
          end
        end
        S_OUT: begin
          if (out_fire && out_last) begin
            state_d = S_STS;
          end
        end
        S_DRAIN: begin
          if (in_last_q || (dat_fire && dat_i.last)) begin
            state_d = S_STS;
          end
        end
        S_STS: begin
          if (sts_fire) begin
            state_d = S_IDLE;
          end
        end
        default: state_d = S_IDLE;
      endcase
      // A tree pass whose command was offered or taken early is fed and captured before an
      // error ends the job (the core holds it).
      if (job_q.tree && pend_pass && ((state_d == S_DRAIN) || (state_d == S_STS) ||
                                      (state_d == S_IDLE))) begin
        state_d = (nxt_cmd_q || cmd_fire) ? S_LOAD : S_CMD;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job record (datapath: loaded at the header)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : job_reg
    if (job_fire) begin
      job_q <= job_dec;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status: the first failure is kept. A poisoned beat's status is replaced by the read error
  // in the dispatcher's retire path.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : status_reg
    if (!rst_ni) begin
      sts_q <= ST_OK;
      err_q <= 1'b0;
    end else if (job_fire) begin
      sts_q <= ST_OK;
      err_q <= 1'b0;
    end else if (!err_q) begin
      if (abort_now) begin
        sts_q <= ST_ABORTED;
        err_q <= 1'b1;
      end else if (dat_fire && dat_i.poison && (state_q != S_DRAIN)) begin
        sts_q <= ST_RD_SLVERR;
        err_q <= 1'b1;
      end else if (ctx_rsp_fire && (ctx_rsp_i.status != ST_OK)) begin
        sts_q <= ctx_rsp_i.status;
        err_q <= 1'b1;
      end else if (ctx_ecc_i && (state_q == S_CTX_MID)) begin
        sts_q <= ST_ECC_CTX;
        err_q <= 1'b1;
      end else if (cap_fire && sqz_err_i) begin
        sts_q <= ST_STATE_PARITY;
        err_q <= 1'b1;
      end else if (stk_ecc_err_i) begin
        sts_q <= ST_ECC_STACK;
        err_q <= 1'b1;
      end else if (stk_xfer_err_i) begin
        sts_q <= stk_xfer_sts_i;
        err_q <= 1'b1;
      end else if (nodes_b && part_err_i) begin
        sts_q <= ST_STATE_PARITY;
        err_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stream progress
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : stream_reg
    if (!rst_ni) begin
      bc_q       <= '0;
      in_last_q  <= 1'b0;
      pre_done_q <= 1'b0;
    end else if (job_fire) begin
      bc_q       <= '0;
      in_last_q  <= 1'b0;
      pre_done_q <= 1'b0;
    end else if (dat_fire) begin
      in_last_q <= dat_i.last;
      if (state_q == S_IN) begin
        bc_q <= bc_q + BYTE_CNT_W'(dat_i.keep);
      end
      if (pre_end) begin
        pre_done_q <= 1'b1;
      end
    end
  end

  // Image word of a stream beat: prefix words from 0, then template words from 0 again.
  logic [BYTE_CNT_W-1:0] img_pos;
  logic [BYTE_CNT_W-1:0] leaf_skip;

  assign img_pos = pre_done_q ? (bc_q - BYTE_CNT_W'(job_q.pre_bytes)) : bc_q;
  assign img_wr_o = dat_fire && (state_q == S_IN) && (img_pos < BYTE_CNT_W'(IMG_BYTES));
  assign img_wr_word_o = img_pos[3+:IMG_WORD_W];
  assign val_shift_o = dat_fire && (state_q == S_IN) && !job_q.tree;

  // Tree: leaf bytes of the template's last beat (after its template bytes) and of every later
  // beat go to the leaf buffer.
  assign leaf_skip = head_bytes - bc_q;
  assign leaf_push_o = dat_fire && job_q.tree && !dat_i.poison &&
                       (((state_q == S_IN) && tmpl_end &&
                         (leaf_skip < BYTE_CNT_W'(dat_i.keep))) || tree_in);
  assign leaf_skip_o = (state_q == S_IN) ? 4'(leaf_skip) : 4'd0;
  assign leaf_clear_o = job_fire;

  // ---------------------------------------------------------------------------------------------
  // Pass progress: block and midstate loads. The second block of a two-block pass is taken
  // when the core's block buffer empties at the first block's start.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : pass_reg
    if (!rst_ni) begin
      bk_q      <= '0;
      bk_done_q <= 1'b0;
      md_done_q <= 1'b0;
    end else if (job_fire) begin
      bk_q      <= '0;
      bk_done_q <= 1'b1;
      md_done_q <= 1'b1;
    end else if (cmd_fire) begin
      bk_q      <= '0;
      bk_done_q <= 1'b0;
      md_done_q <= !job_q.mid || (state_q == S_PRE_CMD) || xfh;
    end else begin
      if (blk_fire) begin
        bk_q <= bk_q + 1'b1;
        if (blk_last) begin
          bk_done_q <= 1'b1;
        end
      end
      if (mid_fire) begin
        md_done_q <= 1'b1;
      end
    end
  end

  // Split tree, lane 1: a parity error in a leaf pair's pass ends the job in lane 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin : part_err_reg
    if (!rst_ni) begin
      part_err_q <= 1'b0;
    end else if (job_fire) begin
      part_err_q <= 1'b0;
    end else if (leaves_a && cap_fire && sqz_err_i) begin
      part_err_q <= 1'b1;
    end
  end

  // Early command of the next pass: taken in the capture state (a tree's possibly later), used
  // by the pass's loads.
  always_ff @(posedge clk_i or negedge rst_ni) begin : early_reg
    if (!rst_ni) begin
      nxt_cmd_q <= 1'b0;
    end else if (job_fire || abort_now) begin
      nxt_cmd_q <= 1'b0;
    end else if ((state_d == S_LOAD) && (state_q != S_LOAD)) begin
      nxt_cmd_q <= 1'b0;  // its pass's loads follow
    end else if ((early_cmd || nxt_off_q) && cmd_fire) begin
      nxt_cmd_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : early_off_reg
    if (!rst_ni) begin
      nxt_off_q <= 1'b0;
    end else if (job_fire || abort_now || cmd_fire) begin
      nxt_off_q <= 1'b0;
    end else if (early_cmd && job_q.tree) begin
      nxt_off_q <= 1'b1;
    end
  end

  // Chain steps and the counter value.
  always_ff @(posedge clk_i or negedge rst_ni) begin : step_reg
    if (!rst_ni) begin
      step_q  <= '0;
      ctr_q   <= '0;
      first_q <= 1'b0;
    end else if (job_fire) begin
      step_q  <= '0;
      ctr_q   <= CtrW'(job_dec.start_ctr);
      first_q <= 1'b1;
    end else begin
      if (state_q == S_PATCH) begin
        first_q <= 1'b0;
      end
      if (cap_fire && (state_q == S_CAP) && (!job_q.xmss || xfh)) begin
        step_q <= step_q + 8'd1;
        ctr_q  <= ctr_q + 1'b1;
      end
    end
  end

  // Tree position: a leaf pair is node (1, q), a carried leaf value (1, q); a pop makes the
  // parent (z + 1, p / 2) the node being hashed; a carry moves the value up unchanged.
  always_ff @(posedge clk_i or negedge rst_ni) begin : tree_reg
    if (!rst_ni) begin
      z_q    <= '0;
      p_q    <= '0;
      q_q    <= '0;
      pair_q <= 1'b0;
    end else if (job_fire) begin
      z_q    <= '0;
      p_q    <= '0;
      q_q    <= '0;
      pair_q <= 1'b0;
    end else begin
      if ((state_q == S_NEXT) && !safe_stop && leaf_ready && (!leaves_a || fifo_room_i) &&
          !(leaves_a && peer_stop_i)) begin
        z_q    <= nodes_b ? LEVEL_W'(2'd2) : LEVEL_W'(2'd1);
        p_q    <= q_q;
        q_q    <= q_q + 1'b1;
        pair_q <= leaf_pair;
      end
      if ((state_q == S_POP) && !stk_busy_i) begin
        z_q    <= z_q + 1'b1;
        p_q    <= p_q >> 1;
        pair_q <= 1'b0;
      end
      if ((state_q == S_DEC) && !leaves_a && !safe_stop && (z_q != job_q.top) && !p_q[0] &&
          ((p_q + 1'b1) >= level_count)) begin
        z_q <= z_q + 1'b1;
        p_q <= p_q >> 1;
      end
    end
  end

  // Output beats.
  always_ff @(posedge clk_i or negedge rst_ni) begin : out_reg
    if (!rst_ni) begin
      ob_q <= '0;
    end else if (job_fire) begin
      ob_q <= '0;
    end else if (out_fire) begin
      ob_q <= ob_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // XMSS form (sequencer document, "XMSS form"): per step two PRF calls and F, per node three
  // PRF calls and H, one pass after another in lane 0. The PRF calls hash the patched image
  // from the midstate (SHA-2) or the all-zero state (SHAKE256), the key-and-mask word written
  // by S_KM (the first call's word 0 by the step's or node's own patch); F and H start from
  // the IV with the blocks of hce_seq_xmsg. The step and node counters advance with the F or
  // H capture.
  // ---------------------------------------------------------------------------------------------
  assign xfh       = job_q.xmss && (xk_q == XP_HASH);
  assign xprf_last = xk_q == (job_q.tree ? XP_MASK1 : XP_MASK0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : xpass_reg
    if (!rst_ni) begin
      xk_q <= XP_KEY;
    end else if (job_fire) begin
      xk_q <= XP_KEY;
    end else if (xcap) begin
      xk_q <= xfh ? XP_KEY : xprf_last ? XP_HASH : xpass_e'(xk_q + 1'b1);
    end
  end

  // The first chain value ends right-aligned in the value register (the stream's last bytes);
  // the XMSS form XORs BM into it in place, so it is moved down to byte 0 by up to 8 bytes a
  // cycle from the finalize on: at most 6 cycles for n of 16 or more, during the step's first
  // PRF pass, long before the second PRF's capture; no other operation of the value register
  // runs meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin : align_reg
    if (!rst_ni) begin
      align_q <= '0;
    end else if (job_fire) begin
      align_q <= '0;
    end else if (img_fin_o && job_q.xmss && !job_q.tree) begin
      align_q <= AlignW'(ValBytes) - AlignW'(job_q.n_bytes);
    end else if (val_align_o) begin
      align_q <= align_q - AlignW'(val_align_keep_o);
    end
  end

  assign val_align_o = align_q != '0;
  assign val_align_keep_o = (align_q > AlignW'(EBEAT_BYTES)) ? EKEEP_CNT_W'(EBEAT_BYTES) :
                            EKEEP_CNT_W'(align_q);

  // ---------------------------------------------------------------------------------------------
  // Prefix read of a SEQ_PRE_CTX job (context store microarchitecture, "Prefix read"). The
  // request is offered from the cycle after the header and held until taken, also after an
  // abort: the context store applies an abort to a request it has not taken (or takes in the
  // abort cycle) and then sends no response or word for it, and drops the response and words
  // of a transfer it is running. No handshake is taken in an abort cycle. The status waits for
  // the request to be taken, so that no response of this job reaches the next.
  // ---------------------------------------------------------------------------------------------
  assign ctx_req_valid_o = ctx_req_q;
  assign ctx_req_fire = ctx_req_q && ctx_req_ready_i;
  assign ctx_rsp_ready_o = (state_q == S_CTX_RSP) && !abort_i;
  assign ctx_rsp_fire = ctx_rsp_valid_i && ctx_rsp_ready_o;
  assign ctx_word_ready_o = (state_q == S_CTX_MID) && !abort_i;
  assign ctx_word_fire = ctx_word_valid_i && ctx_word_ready_o;
  assign ctx_mid_end = ctx_words_q || (ctx_word_fire && ctx_word_i.last);
  assign val_mid_wr_o = ctx_word_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctx_req_reg
    if (!rst_ni) begin
      ctx_req_q <= 1'b0;
    end else if (job_fire) begin
      ctx_req_q <= job_dec.pre_ctx;
    end else if (ctx_req_fire) begin
      ctx_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctx_words_reg
    if (!rst_ni) begin
      ctx_words_q <= 1'b0;
    end else if (job_fire) begin
      ctx_words_q <= 1'b0;
    end else if (ctx_word_fire && ctx_word_i.last) begin
      ctx_words_q <= 1'b1;
    end
  end

  always_comb begin : ctx_request
    ctx_req_o            = '0;
    ctx_req_o.op         = CTX_OP_PREFIX;
    ctx_req_o.slot       = job_q.ctx_slot;
    ctx_req_o.opcode     = job_q.tree ? OP_TREE : OP_CHAIN;
    ctx_req_o.mode       = (job_q.fn == SFN_SHA512) ? MODE_SHA512 : MODE_SHA256;
    // The job's passes overwrite the core's state: the engine's resident slot is cleared.
    ctx_req_o.state_kept = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Message length of the padding, in bits: prefix and template bytes, times 8. For SEQ_PRE_CTX
  // the prefix is the slot's byte count (128 bits, a multiple of the block size): it is loaded
  // with the response and the template's bits added one 32-bit chunk a cycle, the register
  // rotating by a chunk each time (four cycles, while the chaining words arrive), so that no
  // carry runs wider than a chunk in a cycle.
  // ---------------------------------------------------------------------------------------------
  assign len_stream = {BYTE_CNT_W'(job_dec.pre_bytes) + BYTE_CNT_W'(job_dec.tmpl_len), 3'b000};
  assign len_addend = (len_left_q == LenLeftW'(LEN_CHUNKS)) ?
                      LEN_CHUNK_W'({job_q.tmpl_len, 3'b000}) : '0;
  assign len_sum    = {1'b0, len_q[LEN_CHUNK_W-1:0]} + {1'b0, len_addend} +
                      (LEN_CHUNK_W + 1)'(len_c_q);
  assign len_step = len_left_q != '0;

  always_ff @(posedge clk_i) begin : len_reg
    if (job_fire) begin
      len_q <= LEN_FIELD_W'(len_stream);
    end else if (ctx_rsp_fire) begin
      len_q <= {ctx_rsp_i.byte_cnt[LEN_FIELD_W-4:0], 3'b000};
    end else if (len_step) begin
      len_q <= {len_sum[LEN_CHUNK_W-1:0], len_q[LEN_FIELD_W-1:LEN_CHUNK_W]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : len_ctl_reg
    if (!rst_ni) begin
      len_left_q <= '0;
      len_c_q    <= 1'b0;
    end else if (job_fire) begin
      len_left_q <= '0;
      len_c_q    <= 1'b0;
    end else if (ctx_rsp_fire) begin
      len_left_q <= LenLeftW'(LEN_CHUNKS);
      len_c_q    <= 1'b0;
    end else if (len_step) begin
      len_left_q <= len_left_q - 1'b1;
      len_c_q    <= len_sum[LEN_CHUNK_W];
    end
  end

  assign img_len_o = len_q;

  // ---------------------------------------------------------------------------------------------
  // Outputs to the core
  // ---------------------------------------------------------------------------------------------
  always_comb begin : core_cmd
    cmd_o = '0;
    cmd_o.alg        = (job_q.fn == SFN_SHA512) ? CALG_SHA512 :
                       (job_q.fn == SFN_SHAKE256) ? CALG_KECCAK : CALG_SHA256;
    cmd_o.alg_hi = cmd_o.alg;
    cmd_o.lanes = 2'b01;
    cmd_o.rate_lanes = (job_q.fn == SFN_SHAKE256) ? LANE_IDX_W'(KECCAK_RATE_SHAKE256) : '0;
    cmd_o.init = (job_q.mid && (state_q != S_PRE_CMD) && !xfh) ? CINIT_MIDSTATE : CINIT_IV;
  end

  // The block load names lane 0 alone; msg_last marks the pass's last block.
  always_comb begin : core_blk
    blk_o          = '0;
    blk_o.data     = xfh ? xm_blk_i : img_blk_i;
    blk_o.lanes    = 2'b01;
    blk_o.msg_last = {1'b0, blk_last};
  end

  // The midstate's lanes repeat the pass command's (lane 0 alone, 2'b01).
  always_comb begin : core_mid
    mid_o       = '0;
    mid_o.h     = val_mid_i;
    mid_o.lanes = 2'b01;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs to the image, the value registers, the leaf buffer and the stack
  // ---------------------------------------------------------------------------------------------
  assign img_blk_idx_o = (bk_q != 2'd0) && (state_q == S_LOAD);
  assign xm_blk_idx_o = bk_q;
  assign img_fin_o = state_q == S_FIN;
  assign cap_patch = cap_fire && (state_q == S_CAP) && !job_q.tree && (nxt_cmd_q || early_cmd);
  assign img_patch_o   = (state_q == S_PATCH) || (state_q == S_PATCH2) || (state_q == S_KM) ||
                         cap_patch;
  assign img_km_o = xk_q;

  always_comb begin : patch_fields
    img_ctr_o     = 32'(ctr_q);
    img_idx_o     = job_q.cidx_val;
    img_val_off_o = job_q.cv_off;
    img_src_o     = SRC_VAL;
    // The first chain value is right-aligned in the value register (the stream's last bytes).
    img_rot_o     = first_q ? (job_q.cv_off + job_q.n_bytes - 8'(ValBytes)) : job_q.cv_off;
    // The capture patch takes the value as the core offers it and the next counter value.
    if (cap_patch) begin
      img_ctr_o = 32'(ctr_q) + 32'd1;
      img_src_o = SRC_CAP;
      img_rot_o = job_q.cv_off;
    end
    if (job_q.tree) begin
      img_ctr_o = 32'(job_q.hgt_child ? LEVEL_W'(z_q - 1'b1) : z_q);
      img_idx_o = (job_q.cidx_val >> z_q) + 32'(p_q);
      // The left child: a leaf pair's first leaf in the first patch cycle, a popped node word
      // by word as the stack reads it (S_POP); the right child in the other patch cycles (a
      // parent node's in both).
      if ((state_q == S_PATCH) && pair_q) begin
        img_src_o = SRC_LEAF;
        img_rot_o = job_q.cv_off;
      end else if (state_q == S_POP) begin
        img_src_o = SRC_LEFT;
        img_rot_o = job_q.cv_off;
      end else begin
        img_val_off_o = job_q.right_off;
        img_src_o = pair_q ? SRC_LEAF : SRC_VAL;
        img_rot_o     = !pair_q ? job_q.right_off :
                        nodes_b ? (job_q.right_off - 8'(NODE_BYTES)) :
                        (job_q.right_off - job_q.n_bytes);
      end
    end
  end

  // XMSS form: KEY into the key register, BM0 into the left child, BM or BM1 into the value
  // register, F or H's result into the value register as a plain pass's.
  assign xcap = cap_fire && (state_q == S_CAP) && !sqz_err_i && job_q.xmss;
  assign val_cap_o = cap_fire && (state_q == S_CAP) && !sqz_err_i && (!job_q.xmss || xfh);
  assign xm_key_cap_o = xcap && (xk_q == XP_KEY);
  assign xm_lft_xor_o = xcap && job_q.tree && (xk_q == XP_MASK0);
  assign val_xor_o = xcap && (xk_q == (job_q.tree ? XP_MASK1 : XP_MASK0));
  assign xm_lft_load_o = (state_q == S_PATCH) && pair_q && job_q.xmss;
  assign val_mid_cap_o = cap_fire && (state_q == S_PRE_CAP) && !sqz_err_i;
  // An XMSS-form leaf pair: the left leaf into the left-child register in the first patch
  // cycle, popped alone; the right leaf, then first in the buffer, into the value register.
  assign val_load_o = ((state_q == S_NEXT) && !safe_stop && leaf_ready && !leaf_pair &&
                       (!leaves_a || (fifo_room_i && !peer_stop_i))) ||
                      ((state_q == S_PATCH2) && pair_q && job_q.xmss);
  assign val_beat_o = ob_q;
  assign leaf_pop_o = val_load_o || ((state_q == S_PATCH2) && pair_q) || xm_lft_load_o;
  assign leaf_pop_two_o = (state_q == S_PATCH2) && !job_q.xmss;
  assign stk_clear_o = job_fire;
  assign stk_push_o = (state_q == S_DEC) && !leaves_a && !safe_stop && (z_q != job_q.top) &&
                      !p_q[0] &&
                      ((p_q + 1'b1) < level_count);
  assign stk_pop_o = (state_q == S_DEC) && !leaves_a && !safe_stop && (z_q != job_q.top) && p_q[0];

  assign out_left = job_q.n_bytes - {2'b00, ob_q, 3'b000};
  assign out_last = out_left <= 8'(EBEAT_BYTES);

  always_comb begin : out_beat
    out_o      = '0;
    out_o.data = val_beat_data_i;
    out_o.keep = out_last ? EKEEP_CNT_W'(out_left) : EKEEP_CNT_W'(EBEAT_BYTES);
    out_o.last = out_last;
    out_o.lane = job_q.lane;
  end

  always_comb begin : status_out
    sts_o           = '0;
    sts_o.core      = job_q.core;
    sts_o.id        = job_q.id;
    sts_o.lane      = job_q.lane;
    sts_o.status    = sts_q;
    sts_o.out_bytes = (sts_q == ST_OK) ? LEN_W'(job_q.n_bytes) : '0;
  end

  // Header fields the sequencer does not use (checked in the dispatcher), beat routing, and
  // the response and word fields that go to the midstate register directly or are not read.
  logic unused_hdr;

  assign unused_hdr = ^{job_i.keep_ctx, job_i.key_slot, job_i.msg_len, job_i.out_len,
                        job_i.n_len, job_i.s_len,
                        chn.tmpl_addr, chn.rsvd40, chn.rsvd54, chn.ctl.rsvd,
                        chn.widths.rsvd3, chn.widths.rsvd7, dat_i.lane, dat_i.data, ctx_rsp_i.hdr,
                        ctx_rsp_i.state_skip, ctx_rsp_i.byte_cnt[CTX_CNT_W-1:LEN_FIELD_W-3],
                        ctx_word_i.idx, ctx_word_i.data};

endmodule

`default_nettype wire
