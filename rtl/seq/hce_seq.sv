// Chain and tree sequencer of one core (eclk): runs OP_CHAIN and OP_TREE jobs on the core,
// and lets every other job pass by to the framing and squeeze units.
// Function: sits between the engine bridge and the core. Job headers go in order either to a
// step control (hce_seq_ctl; lane 1's takes the second SHA-256 chain job of a pair, lane 0's
// every other chain or tree job) or to the framing unit; the lane streams, the core's ports,
// the context store's port (lane 0's prefix reads) and the engine's output and status streams
// follow the unit that owns the core. Ownership changes only when the framing unit, the core,
// the squeeze unit and both step controls are idle and no framed job's stream is open, so a
// chain job never shares the core with a framed job. The pass pairing (hce_seq_pair) joins the
// two lanes' passes into dual-lane passes. One template image per core (hce_seq_img: a share
// per SHA-256 lane, or all of it for a SHA-512 or SHAKE256 job), value registers per lane
// (hce_seq_val; lane 1's sized for SHA-256); the leaf buffer (hce_seq_leaf) and the node stack
// (hce_seq_stack, its popped words patched straight into the image) serve the tree jobs, the
// key and left-child registers and the F and H blocks (hce_seq_xmsg) the XMSS form. Output and
// status go one job at a time, from its first beat to its status.
// Latency: no added cycle on the framed path (multiplexers only); an ownership change takes
// one cycle after the engine is idle. Chain step latency: see hce_seq_ctl.
// Handshakes: valid/ready on every stream; abort_i per lane, a pulse, to both owners.

`default_nettype none

module hce_seq (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // From the engine bridge: job headers and the two lane streams
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::eng_job_t job_i,
    input wire logic [1:0] dat_valid_i,
    output logic [1:0] dat_ready_o,
    // To the framing unit (headers of every other opcode; streams while it owns the core)
    output logic pad_job_valid_o,
    input wire logic pad_job_ready_i,
    output logic [1:0] pad_dat_valid_o,
    input wire logic [1:0] pad_dat_ready_i,
    input wire hce_pkg::ebeat_t [1:0] dat_i,  // the lane streams (lane 1: a pair's second job)
    input wire logic [1:0] dat_last_i,  // each lane's beat is its stream's last
    // Framing unit's core ports
    input wire logic pad_core_cmd_valid_i,
    output logic pad_core_cmd_ready_o,
    input wire hce_pkg::core_cmd_t pad_core_cmd_i,
    input wire logic pad_core_word_valid_i,
    output logic pad_core_word_ready_o,
    input wire hce_pkg::blk_word_t pad_core_word_i,
    // Core's command, block and midstate ports
    output logic core_cmd_valid_o,
    input wire logic core_cmd_ready_i,
    output hce_pkg::core_cmd_t core_cmd_o,
    output logic core_word_valid_o,
    input wire logic core_word_ready_i,
    output hce_pkg::blk_word_t core_word_o,
    output logic core_blk_valid_o,  // whole block in one cycle (the step control's only)
    input wire logic core_blk_ready_i,
    output hce_pkg::core_blk_t core_blk_o,
    output logic core_mid_valid_o,  // midstate in one cycle
    input wire logic core_mid_ready_i,
    output hce_pkg::core_mid_t core_mid_o,
    // Core's final state, to the squeeze unit or the step control
    input wire logic core_sqz_valid_i,
    output logic core_sqz_ready_o,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_err_i,  // parity error, per lane
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_lanes_i,  // halves offered
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_taken_o,  // with ready: halves taken
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] core_sqz_state_i,
    output logic sqz_core_valid_o,  // the core's valid, to the squeeze unit
    input wire logic sqz_core_ready_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] sqz_core_taken_i,
    // Squeeze unit's output and status streams
    input wire logic sqz_out_valid_i,
    output logic sqz_out_ready_o,
    input wire hce_pkg::ebeat_t sqz_out_i,
    input wire logic sqz_sts_valid_i,
    output logic sqz_sts_ready_o,
    input wire hce_pkg::eng_sts_t sqz_sts_i,
    // Engine output and status streams
    output logic out_valid_o,
    input wire logic out_ready_i,
    output hce_pkg::ebeat_t out_o,
    output logic sts_valid_o,
    input wire logic sts_ready_i,
    output hce_pkg::eng_sts_t sts_o,
    // Control
    input wire logic [1:0] abort_i,  // pulse per lane (a chain job is lane 0's)
    input wire logic pad_idle_i,
    input wire logic core_idle_i,
    input wire logic sqz_idle_i,
    output logic idle_o,  // no chain job
    output logic split_o,  // lane 1 runs a part of lane 0's tree job (lane 0's abort ends it)
    output logic split_job_o,  // lane 0 runs a split tree job: every lane 1 pass is its
    // RAS unit: node stack injection, scrubbing and error reports
    input wire logic ras_stk_inj_wr_i,  // XOR ras_stk_inj_wmask_i into written codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_wmask_i,
    input wire logic ras_stk_inj_rd_i,  // XOR ras_stk_inj_rmask_i into read codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_rmask_i,
    output logic stk_ras_inj_done_o,  // pulse: a masked write or read
    output logic stk_ras_inj_wr_acc_o,  // a node write in this cycle (it takes the write mask)
    output logic stk_ras_inj_rd_acc_o,  // a pop read in this cycle (it takes the read mask)
    input wire logic ras_stk_scrub_valid_i,  // scrub one word (read, correct, write back)
    output logic ras_stk_scrub_ready_o,
    input wire logic [hce_pkg::STK_ADDR_W-1:0] ras_stk_scrub_addr_i,
    output logic stk_ras_err_valid_o,  // pulse per corrected or uncorrectable read
    output hce_pkg::stk_err_t stk_ras_err_o,
    // Node stack spill and refill, to and from the job's spill area
    output logic spill_valid_o,
    input wire logic spill_ready_i,
    output hce_pkg::spill_beat_t spill_o,
    input wire logic spill_done_valid_i,  // pulse: a spill write's response, in issue order
    input wire hce_pkg::status_e spill_done_sts_i,
    output logic rf_req_valid_o,
    input wire logic rf_req_ready_i,
    output hce_pkg::rf_req_t rf_req_o,
    input wire logic rf_dat_valid_i,
    output logic rf_dat_ready_o,
    input wire hce_pkg::rf_beat_t rf_dat_i,
    // Context store: the prefix read of a SEQ_PRE_CTX job (lane 0), its response, the slot's
    // chaining words and their uncorrectable-word pulse; the engine steers the store's ports
    // here while own_o is high
    output logic own_o,  // the step controls own the core and the context store's ports
    output logic ctx_req_valid_o,
    input wire logic ctx_req_ready_i,
    output hce_pkg::ctx_req_t ctx_req_o,
    input wire logic ctx_rsp_valid_i,
    output logic ctx_rsp_ready_o,
    input wire hce_pkg::ctx_rsp_t ctx_rsp_i,
    input wire logic ctx_word_valid_i,
    output logic ctx_word_ready_o,
    input wire hce_core_pkg::core_state_word_t ctx_word_i,
    input wire logic ctx_ecc_i
);

  import hce_pkg::*;
  import hce_core_pkg::*;
  import hce_seq_pkg::*;

  if (MID_WORDS != CORE_CHAIN_WORDS) begin : gen_mid_check
    $error("hce_seq: MID_WORDS must equal hce_pkg::CORE_CHAIN_WORDS (one-cycle midstate)");
  end

  // ---------------------------------------------------------------------------------------------
  // Ownership of the core: the head header's kind decides; the change waits for idle units.
  // ---------------------------------------------------------------------------------------------
  logic own_seq_q;  // the step control owns the core and the engine's streams
  logic own_seq_d;
  logic hdr_seq;  // the head header is a chain or tree job
  logic all_idle;
  logic ctl_job_ready_any;
  logic [1:0] ctl_idle;  // per job lane: no chain or tree job

  // Streams of framed jobs still open: headers handed to the framing side against last beats it
  // took, per lane (a lone lane-1 header of a pair has its stream on lane 1). The bridge's beats
  // follow the headers in order, so a beat on a lane with no open framed stream belongs to a
  // later header: it is not shown to the framing side (a chain or tree job's first beat would
  // be offered and then withdrawn at the ownership change), and the core passes to the step
  // control only when no framed stream is open (the framing unit can be idle before it has
  // taken the rest of a failed job's stream).
  localparam int unsigned OpenW = 3;  // headers the framing side holds ahead of their streams

  logic [1:0][OpenW-1:0] open_q;
  logic [1:0][OpenW-1:0] open_d;
  logic [1:0]            open_any;
  logic [1:0]            hdr_lane;  // the handed header's stream lane, one-hot
  logic [1:0]            pad_last;  // a framed stream's last beat is taken, per lane

  assign hdr_seq  = (job_i.opcode == OP_CHAIN) || (job_i.opcode == OP_TREE);
  assign hdr_lane = (job_i.paired && job_i.lane) ? 2'b10 : 2'b01;

  for (genvar l = 0; l < 2; l++) begin : gen_open
    assign open_any[l] = open_q[l] != '0;
    assign pad_last[l] = pad_dat_valid_o[l] && pad_dat_ready_i[l] && dat_last_i[l];

    always_comb begin : open_next
      open_d[l] = open_q[l];
      if (pad_job_valid_o && pad_job_ready_i && hdr_lane[l] && !pad_last[l]) begin
        open_d[l] = open_q[l] + 1'b1;
      end else if (pad_last[l] && !(pad_job_valid_o && pad_job_ready_i && hdr_lane[l])) begin
        open_d[l] = open_q[l] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : open_reg
      if (!rst_ni) begin
        open_q[l] <= '0;
      end else begin
        open_q[l] <= open_d[l];
      end
    end
  end

  assign all_idle = pad_idle_i && core_idle_i && sqz_idle_i && (ctl_idle == 2'b11) &&
                    (open_any == '0);

  always_comb begin : owner_next
    own_seq_d = own_seq_q;
    if (job_valid_i && (hdr_seq != own_seq_q) && all_idle) begin
      own_seq_d = hdr_seq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : owner_reg
    if (!rst_ni) begin
      own_seq_q <= 1'b0;
    end else begin
      own_seq_q <= own_seq_d;
    end
  end

  assign pad_job_valid_o = job_valid_i && !hdr_seq && !own_seq_q;

  // ---------------------------------------------------------------------------------------------
  // Header routing: lane 1 takes the second job of a pair (a SHA-256 chain job), lane 0 every
  // other chain or tree job. A whole-core job (a tree, or a SHA-512 or SHAKE256 chain) starts
  // only with lane 1 idle, and lane 1 starts no job beside one.
  // ---------------------------------------------------------------------------------------------
  logic        [1:0] ctl_job_valid;
  logic        [1:0] ctl_job_ready;
  logic        [1:0] ctl_whole;
  logic        [1:0] ctl_soon;
  logic        [1:0] ctl_stop;
  logic        [1:0] ctl_copy;
  logic        [1:0] ctl_fifo_push;
  logic        [1:0] ctl_part_err;
  logic        [1:0] hdr_route;  // the header's lane, one-hot
  logic        [1:0] hdr_ok;  // its lane may take it
  logic              hdr_whole;
  logic              hdr_split;
  /* verilator lint_off UNUSEDSIGNAL */  // the form bit alone is read here
  desc_chain_t       hdr_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              hdr_take;  // every lane the header goes to takes it
  logic              whole_run;  // lane 0 runs a whole-core job
  logic              split_run;  // lane 0 runs a split tree job

  // A split tree's header goes to both lanes at once.
  assign hdr_split = tree_splits(job_i);
  assign hdr_route = hdr_split ? 2'b11 : ((job_i.paired && job_i.lane) ? 2'b10 : 2'b01);
  assign hdr_view = desc_chain_t'(job_i.view);
  assign hdr_whole = (job_i.opcode == OP_TREE) || (job_i.mode != MODE_SHA256) || hdr_view.ctl.xmss;
  assign whole_run = !ctl_idle[0] && ctl_whole[0];
  assign hdr_ok[0] = !hdr_whole || ctl_idle[1];
  assign hdr_ok[1] = !whole_run && !split_run;
  assign hdr_take = (hdr_route & hdr_ok & ctl_job_ready) == hdr_route;
  assign ctl_job_valid = (job_valid_i && hdr_seq && own_seq_q && hdr_take) ? hdr_route : 2'b00;
  assign ctl_job_ready_any = hdr_take;
  assign job_ready_o = own_seq_q ? (hdr_seq && ctl_job_ready_any) : (!hdr_seq && pad_job_ready_i);

  // ---------------------------------------------------------------------------------------------
  // Step controls and value registers, one per job lane, and the image's share of each; the
  // leaf buffer and the node stack serve the tree jobs.
  // ---------------------------------------------------------------------------------------------
  logic      [               1:0]                                    ctl_dat_ready;
  logic      [               1:0]                                    ctl_cmd_valid;
  logic      [               1:0]                                    ctl_cmd_ready;
  core_cmd_t [               1:0]                                    ctl_cmd;
  logic      [               1:0]                                    ctl_blk_valid;
  logic      [               1:0]                                    ctl_blk_ready;
  core_blk_t [               1:0]                                    ctl_blk;
  logic      [               1:0]                                    ctl_mid_valid;
  logic      [               1:0]                                    ctl_mid_ready;
  core_mid_t [               1:0]                                    ctl_mid;
  logic      [               1:0]                                    ctl_sqz_valid;
  logic      [               1:0]                                    ctl_sqz_ready;
  logic      [               1:0]                                    ctl_sqz_err;
  logic      [               1:0]                                    ctl_out_valid;
  logic      [               1:0]                                    ctl_out_ready;
  ebeat_t    [               1:0]                                    ctl_out;
  logic      [               1:0]                                    ctl_sts_valid;
  logic      [               1:0]                                    ctl_sts_ready;
  eng_sts_t  [               1:0]                                    ctl_sts;
  seq_job_t  [               1:0]                                    seq_job;
  logic      [               1:0]                                    img_wr;
  logic      [               1:0][       IMG_WORD_W-1:0]             img_wr_word;
  logic      [               1:0]                                    img_fin;
  logic      [               1:0]                                    img_patch;
  logic      [               1:0][                 31:0]             img_ctr;
  logic      [               1:0][                  7:0]             img_rot;
  logic      [               1:0]                                    img_blk_idx;
  logic      [               1:0][   MAX_RATE_LANES-1:0][LANE_W-1:0] img_blk;
  logic      [               1:0]                                    val_shift;
  logic      [               1:0]                                    val_cap;
  logic      [               1:0]                                    val_mid_cap;
  logic      [               1:0]                                    val_mid_wr;
  logic      [               1:0]                                    val_xor;
  logic      [               1:0]                                    val_align;
  logic      [               1:0][      EKEEP_CNT_W-1:0]             val_align_keep;
  logic      [               1:0][                  1:0]             img_km;
  logic      [               1:0][   MAX_RATE_LANES-1:0][LANE_W-1:0] xm_blk;
  logic      [               1:0][                  1:0]             xm_blk_idx;
  logic      [               1:0]                                    xm_key_cap;
  logic      [               1:0]                                    xm_lft_load;
  logic      [               1:0]                                    xm_lft_xor;
  logic      [               1:0][      LEN_FIELD_W-1:0]             img_len;
  logic      [               1:0]                                    ctl_ctx_req_valid;
  ctx_req_t  [               1:0]                                    ctl_ctx_req;
  logic      [               1:0]                                    ctl_ctx_rsp_ready;
  logic      [               1:0]                                    ctl_ctx_word_ready;
  logic      [               1:0][$clog2(VAL_BEATS)-1:0]             val_beat;
  logic      [               1:0][          EBEAT_W-1:0]             val_beat_data;
  logic      [               1:0][        MID_WORDS-1:0][LANE_W-1:0] val_mid;
  logic      [               1:0][        VAL_BYTES-1:0][       7:0] val_bytes;
  logic      [               1:0][        VAL_BYTES-1:0][       7:0] val_cap_bytes;
  logic      [               1:0][                 31:0]             img_idx;
  logic      [               1:0][                  7:0]             img_val_off;
  seq_src_e  [               1:0]                                    img_src;
  logic      [               1:0][        IMG_BYTES-1:0][       7:0] img_src_bytes;
  logic      [               1:0]                                    val_load;
  logic      [               1:0]                                    leaf_clear;
  logic      [               1:0]                                    leaf_push;
  logic      [               1:0][                  3:0]             leaf_skip;
  logic      [               1:0]                                    leaf_pop;
  logic      [               1:0]                                    leaf_pop_two;
  logic      [               1:0]                                    stk_clear;
  logic      [               1:0]                                    stk_push;
  logic      [               1:0]                                    stk_pop;
  logic                                                              leaf_room;
  logic      [LEAF_BUF_BYTES-1:0][                  7:0]             leaf_bytes;
  logic      [               7:0]                                    leaf_fill;
  logic                                                              stk_busy;
  logic                                                              stk_ecc_err;
  logic                                                              stk_xfer_err;
  status_e                                                           stk_xfer_sts;
  logic                                                              stk_quiet;
  logic      [    STK_ADDR_W-1:0]                                    stk_err_addr;
  logic                                                              stk_left_valid;
  logic      [               2:0]                                    stk_left_idx;
  logic      [        LANE_W-1:0]                                    stk_left_word;
  logic      [MAX_RATE_LANES-1:0][           LANE_W-1:0]             sqz_state1;
  logic      [               1:0][   MAX_RATE_LANES-1:0][LANE_W-1:0] lane_state;

  assign lane_state[0] = core_sqz_state_i;
  assign lane_state[1] = sqz_state1;

  // Split tree signals between the lanes; the node FIFO.
  logic lane1_split;
  logic fin0_q;  // lane 0's image was finalized
  logic fifo_push1;
  logic [$clog2(NODE_FIFO_WORDS+1)-1:0] fifo_count;
  logic fifo_room;
  logic [2*NODE_BYTES-1:0][7:0] fifo_pair;
  logic [1:0] ctl_abort;
  logic [1:0][VAL_BYTES-1:0][7:0] load_bytes;
  logic [1:0][LEAF_BUF_BYTES-1:0][7:0] pair_bytes;
  logic split0;  // lane 0's job is a split tree

  assign split0      = seq_job[0].split;
  assign split_run   = !ctl_idle[0] && split0;
  assign lane1_split = !ctl_idle[1] && seq_job[1].split;
  assign split_o     = lane1_split;
  // From lane 0's header to its status: lane 1 takes no job of its own in that time
  // (hdr_ok), so every lane 1 pass, including one that ends in the cycle lane 1 goes idle,
  // belongs to the split tree.
  assign split_job_o = split_run;
  assign ctl_abort   = {abort_i[1] || (abort_i[0] && lane1_split), abort_i[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin : fin_reg
    if (!rst_ni) begin
      fin0_q <= 1'b0;
    end else begin
      fin0_q <= img_fin[0];
    end
  end

  // A split tree's lane 0 takes its inputs from the node FIFO, lane 1 from the leaf buffer.
  always_comb begin : input_bytes
    pair_bytes[1] = leaf_bytes;
    pair_bytes[0] = leaf_bytes;
    if (split0) begin
      pair_bytes[0] = '0;
      pair_bytes[0][2*NODE_BYTES-1:0] = fifo_pair;
    end
    load_bytes[0] = pair_bytes[0][VAL_BYTES-1:0];
    load_bytes[1] = leaf_bytes[VAL_BYTES-1:0];
  end

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    localparam bit Lane0 = l == 0;

    hce_seq_ctl #(
        .Lane1(!Lane0)
    ) u_ctl (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .job_valid_i     (ctl_job_valid[l]),
        .job_ready_o     (ctl_job_ready[l]),
        .job_i           (job_i),
        .dat_valid_i     (dat_valid_i[l] && own_seq_q),
        .dat_ready_o     (ctl_dat_ready[l]),
        .dat_i           (dat_i[l]),
        .cmd_valid_o     (ctl_cmd_valid[l]),
        .cmd_ready_i     (ctl_cmd_ready[l]),
        .cmd_o           (ctl_cmd[l]),
        .blk_valid_o     (ctl_blk_valid[l]),
        .blk_ready_i     (ctl_blk_ready[l]),
        .blk_o           (ctl_blk[l]),
        .mid_valid_o     (ctl_mid_valid[l]),
        .mid_ready_i     (ctl_mid_ready[l]),
        .mid_o           (ctl_mid[l]),
        .sqz_valid_i     (ctl_sqz_valid[l]),
        .sqz_ready_o     (ctl_sqz_ready[l]),
        .sqz_err_i       (ctl_sqz_err[l]),
        .out_valid_o     (ctl_out_valid[l]),
        .out_ready_i     (ctl_out_ready[l]),
        .out_o           (ctl_out[l]),
        .sts_valid_o     (ctl_sts_valid[l]),
        .sts_ready_i     (ctl_sts_ready[l]),
        .sts_o           (ctl_sts[l]),
        .job_o           (seq_job[l]),
        .img_wr_o        (img_wr[l]),
        .img_wr_word_o   (img_wr_word[l]),
        .img_fin_o       (img_fin[l]),
        .img_patch_o     (img_patch[l]),
        .img_ctr_o       (img_ctr[l]),
        .img_idx_o       (img_idx[l]),
        .img_val_off_o   (img_val_off[l]),
        .img_rot_o       (img_rot[l]),
        .img_src_o       (img_src[l]),
        .img_blk_idx_o   (img_blk_idx[l]),
        .img_blk_i       (img_blk[l]),
        .img_len_o       (img_len[l]),
        .img_km_o        (img_km[l]),
        .xm_blk_i        (xm_blk[l]),
        .xm_blk_idx_o    (xm_blk_idx[l]),
        .xm_key_cap_o    (xm_key_cap[l]),
        .xm_lft_load_o   (xm_lft_load[l]),
        .xm_lft_xor_o    (xm_lft_xor[l]),
        .val_xor_o       (val_xor[l]),
        .val_align_o     (val_align[l]),
        .val_align_keep_o(val_align_keep[l]),
        .val_shift_o     (val_shift[l]),
        .val_cap_o       (val_cap[l]),
        .val_mid_cap_o   (val_mid_cap[l]),
        .val_mid_wr_o    (val_mid_wr[l]),
        .val_load_o      (val_load[l]),
        .val_beat_o      (val_beat[l]),
        .val_beat_data_i (val_beat_data[l]),
        .val_mid_i       (val_mid[l]),
        .leaf_clear_o    (leaf_clear[l]),
        .leaf_push_o     (leaf_push[l]),
        .leaf_skip_o     (leaf_skip[l]),
        .leaf_room_i     (Lane0 ? leaf_room : 1'b0),
        .leaf_pop_o      (leaf_pop[l]),
        .leaf_pop_two_o  (leaf_pop_two[l]),
        .leaf_fill_i     (leaf_fill),
        .stk_clear_o     (stk_clear[l]),
        .stk_push_o      (stk_push[l]),
        .stk_pop_o       (stk_pop[l]),
        .stk_busy_i      (Lane0 ? stk_busy : 1'b0),
        .stk_ecc_err_i   (Lane0 ? stk_ecc_err : 1'b0),
        .stk_xfer_err_i  (Lane0 ? stk_xfer_err : 1'b0),
        .stk_xfer_sts_i  (stk_xfer_sts),
        .stk_quiet_i     (Lane0 ? stk_quiet : 1'b1),
        .abort_i         (ctl_abort[l]),
        .idle_o          (ctl_idle[l]),
        .cmd_soon_o      (ctl_soon[l]),
        .whole_o         (ctl_whole[l]),
        .stop_o          (ctl_stop[l]),
        .peer_stop_i     (ctl_stop[0]),
        .peer_fin_i      (fin0_q),
        .copy_o          (ctl_copy[l]),
        .fifo_count_i    (fifo_count),
        .fifo_room_i     (fifo_room),
        .fifo_push_o     (ctl_fifo_push[l]),
        .part_err_o      (ctl_part_err[l]),
        .part_err_i      (ctl_part_err[1]),
        .peer_idle_i     (ctl_idle[1]),
        .ctx_req_valid_o (ctl_ctx_req_valid[l]),
        .ctx_req_ready_i (Lane0 && ctx_req_ready_i),
        .ctx_req_o       (ctl_ctx_req[l]),
        .ctx_rsp_valid_i (Lane0 && ctx_rsp_valid_i),
        .ctx_rsp_ready_o (ctl_ctx_rsp_ready[l]),
        .ctx_rsp_i       (ctx_rsp_i),
        .ctx_word_valid_i(Lane0 && ctx_word_valid_i),
        .ctx_word_ready_o(ctl_ctx_word_ready[l]),
        .ctx_word_i      (ctx_word_i),
        .ctx_ecc_i       (Lane0 && ctx_ecc_i)
    );

    hce_seq_val #(
        .Sha256Only(!Lane0)
    ) u_val (
        .clk_i         (clk_i),
        .fn_i          (seq_job[l].fn),
        .shift_i       (val_shift[l] || val_align[l]),
        .shift_data_i  (val_align[l] ? '0 : dat_i[l].data),
        .shift_keep_i  (val_align[l] ? val_align_keep[l] : dat_i[l].keep),
        .cap_i         (val_cap[l]),
        .xor_i         (val_xor[l]),
        .mid_cap_i     (val_mid_cap[l]),
        .mid_load_i    (ctl_copy[l]),
        .mid_load_val_i(val_mid[0]),
        .mid_wr_i      (val_mid_wr[l]),
        .mid_wr_word_i (ctx_word_i),
        .load_i        (val_load[l]),
        .load_val_i    (load_bytes[l]),
        .state_i       (lane_state[l]),
        .val_o         (val_bytes[l]),
        .beat_idx_i    (val_beat[l]),
        .beat_data_o   (val_beat_data[l]),
        .mid_o         (val_mid[l]),
        .cap_o         (val_cap_bytes[l])
    );
  end

  // One template image per core: lane 0's share, lane 1's share, or all of it for lane 0's
  // SHA-512 or SHAKE256 job.
  logic img_whole;

  assign img_whole = !ctl_idle[0] && (seq_job[0].fn != SFN_SHA256);

  hce_seq_img u_img (
      .clk_i       (clk_i),
      .whole_i     (img_whole),
      .job_i       (seq_job),
      .wr_i        (img_wr),
      .wr_word_i   (img_wr_word),
      .wr_data_i   ({dat_i[1].data, dat_i[0].data}),
      .fin_i       (img_fin),
      .len_i       (img_len),
      .patch_i     (img_patch),
      .ctr_i       (img_ctr),
      .idx_i       (img_idx),
      .km_i        (img_km),
      .val_off_i   (img_val_off),
      .rot_i       (img_rot),
      .val_i       (img_src_bytes),
      .wpatch_i    (stk_left_valid && !seq_job[0].xmss),
      .wpatch_idx_i(stk_left_idx),
      .copy_i      (ctl_copy[1]),
      .blk_idx_i   (img_blk_idx),
      .blk_o       (img_blk)
  );

  // XMSS form, lane 0: the key and left-child registers and the F and H blocks. A node popped
  // from the stack goes word by word into the left-child register instead of the image.
  hce_seq_xmsg u_xmsg (
      .clk_i        (clk_i),
      .job_i        (seq_job[0]),
      .key_cap_i    (xm_key_cap[0]),
      .lft_load_i   (xm_lft_load[0]),
      .lft_wr_i     (stk_left_valid && seq_job[0].xmss),
      .lft_wr_idx_i (stk_left_idx),
      .lft_wr_word_i(stk_left_word),
      .lft_xor_i    (xm_lft_xor[0]),
      .cap_i        (val_cap_bytes[0]),
      .load_i       (load_bytes[0]),
      .val_i        (val_bytes[0]),
      .blk_idx_i    (xm_blk_idx[0]),
      .blk_o        (xm_blk[0])
  );

  // Job lane 1 runs no XMSS-form job.
  assign xm_blk[1]  = '0;

  assign fifo_push1 = ctl_fifo_push[1];

  hce_seq_nfifo #(
      .Words(NODE_FIFO_WORDS)
  ) u_nfifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (leaf_clear[0]),
      .words_i   (seq_job[0].words),
      .push_i    (fifo_push1),
      .push_val_i(val_bytes[1][NODE_BYTES-1:0]),
      .pop_i     (split0 && leaf_pop[0]),
      .pop_two_i (leaf_pop_two[0]),
      .pair_o    (fifo_pair),
      .count_o   (fifo_count),
      .room_o    (fifo_room)
  );

  hce_seq_leaf u_leaf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (leaf_clear[0]),
      .n_i        (seq_job[0].n_bytes),
      .push_i     (leaf_push[0]),
      .push_data_i(dat_i[0].data),
      .push_keep_i(dat_i[0].keep),
      .push_skip_i(leaf_skip[0]),
      .room_o     (leaf_room),
      .pop_i      ((leaf_pop[0] && !split0) || leaf_pop[1]),
      .pop_two_i  (leaf_pop[1] ? leaf_pop_two[1] : leaf_pop_two[0]),
      .bytes_o    (leaf_bytes),
      .fill_o     (leaf_fill)
  );

  hce_seq_stack u_stack (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (stk_clear[0]),
      .words_i              (seq_job[0].words),
      .push_i               (stk_push[0]),
      .push_val_i           (val_bytes[0]),
      .pop_i                (stk_pop[0]),
      .busy_o               (stk_busy),
      .left_valid_o         (stk_left_valid),
      .left_idx_o           (stk_left_idx),
      .left_word_o          (stk_left_word),
      .ecc_err_o            (stk_ecc_err),
      .err_addr_o           (stk_err_addr),
      .stop_i               (ctl_stop[0]),
      .spill_valid_o        (spill_valid_o),
      .spill_ready_i        (spill_ready_i),
      .spill_o              (spill_o),
      .spill_done_valid_i   (spill_done_valid_i),
      .spill_done_sts_i     (spill_done_sts_i),
      .rf_req_valid_o       (rf_req_valid_o),
      .rf_req_ready_i       (rf_req_ready_i),
      .rf_req_o             (rf_req_o),
      .rf_dat_valid_i       (rf_dat_valid_i),
      .rf_dat_ready_o       (rf_dat_ready_o),
      .rf_dat_i             (rf_dat_i),
      .xfer_err_o           (stk_xfer_err),
      .xfer_sts_o           (stk_xfer_sts),
      .quiet_o              (stk_quiet),
      .ras_stk_inj_wr_i     (ras_stk_inj_wr_i),
      .ras_stk_inj_wmask_i  (ras_stk_inj_wmask_i),
      .ras_stk_inj_rd_i     (ras_stk_inj_rd_i),
      .ras_stk_inj_rmask_i  (ras_stk_inj_rmask_i),
      .stk_ras_inj_done_o   (stk_ras_inj_done_o),
      .stk_ras_inj_wr_acc_o (stk_ras_inj_wr_acc_o),
      .stk_ras_inj_rd_acc_o (stk_ras_inj_rd_acc_o),
      .ras_stk_scrub_valid_i(ras_stk_scrub_valid_i),
      .ras_stk_scrub_ready_o(ras_stk_scrub_ready_o),
      .ras_stk_scrub_addr_i (ras_stk_scrub_addr_i),
      .stk_ras_err_valid_o  (stk_ras_err_valid_o),
      .stk_ras_err_o        (stk_ras_err_o)
  );

  typedef logic [EBEAT_BYTES-1:0][7:0] beat_bytes_t;  // a stack word as bytes

  // Source of a lane's patch value: the value register, the core's state in its capture cycle,
  // the popped left child's word (lane 0, for the word patch) or the pair inputs (leaf buffer or
  // node FIFO).
  always_comb begin : patch_source
    img_src_bytes = '0;
    unique case (img_src[0])
      SRC_LEFT: img_src_bytes[0][EBEAT_BYTES-1:0] = beat_bytes_t'(stk_left_word);
      SRC_LEAF: img_src_bytes[0][LEAF_BUF_BYTES-1:0] = pair_bytes[0];
      SRC_CAP:  img_src_bytes[0][VAL_BYTES-1:0] = val_cap_bytes[0];
      default:  img_src_bytes[0][VAL_BYTES-1:0] = val_bytes[0];
    endcase
    unique case (img_src[1])
      SRC_LEAF: img_src_bytes[1][LEAF_BUF_BYTES-1:0] = pair_bytes[1];
      SRC_CAP:  img_src_bytes[1][VAL_BYTES-1:0] = val_cap_bytes[1];
      default:  img_src_bytes[1][VAL_BYTES-1:0] = val_bytes[1];
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Pass pairing onto the core's ports
  // ---------------------------------------------------------------------------------------------
  logic                      pair_cmd_valid;
  core_cmd_t                 pair_cmd;
  logic                      pair_blk_valid;
  logic                      pair_mid_valid;
  logic                      pair_sqz_ready;
  logic      [JOB_LANES-1:0] pair_sqz_taken;

  hce_seq_pair u_pair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .whole_i         (whole_run),
      .cmd_soon_i      (ctl_soon & ~ctl_idle),
      .cmd_valid_i     (ctl_cmd_valid),
      .cmd_ready_o     (ctl_cmd_ready),
      .cmd_i           (ctl_cmd),
      .blk_valid_i     (ctl_blk_valid),
      .blk_ready_o     (ctl_blk_ready),
      .blk_i           (ctl_blk),
      .blk_second_i    (img_blk_idx),
      .mid_valid_i     (ctl_mid_valid),
      .mid_ready_o     (ctl_mid_ready),
      .mid_i           (ctl_mid),
      .sqz_valid_o     (ctl_sqz_valid),
      .sqz_ready_i     (ctl_sqz_ready),
      .sqz_err_o       (ctl_sqz_err),
      .sqz_state1_o    (sqz_state1),
      .core_cmd_valid_o(pair_cmd_valid),
      .core_cmd_ready_i(core_cmd_ready_i && own_seq_q),
      .core_cmd_o      (pair_cmd),
      .core_blk_valid_o(pair_blk_valid),
      .core_blk_ready_i(core_blk_ready_i && own_seq_q),
      .core_blk_o      (core_blk_o),
      .core_mid_valid_o(pair_mid_valid),
      .core_mid_ready_i(core_mid_ready_i),
      .core_mid_o      (core_mid_o),
      .core_sqz_valid_i(core_sqz_valid_i && own_seq_q),
      .core_sqz_ready_o(pair_sqz_ready),
      .core_sqz_err_i  (core_sqz_err_i),
      .core_sqz_lanes_i(core_sqz_lanes_i),
      .core_sqz_taken_o(pair_sqz_taken),
      .core_sqz_state_i(core_sqz_state_i)
  );

  assign core_mid_valid_o = pair_mid_valid;

  // ---------------------------------------------------------------------------------------------
  // Output and status: one lane's job at a time, from its first output beat to its status.
  // ---------------------------------------------------------------------------------------------
  logic     out_lock_q;  // a lane's output has begun
  logic     out_lane_q;  // ... that lane
  logic     out_lane;  // lane whose output and status go now
  logic     out_lane_fire;
  logic     sts_lane_fire;
  eng_sts_t out_sts;

  assign out_lane = out_lock_q ? out_lane_q :
                    !(ctl_out_valid[0] || ctl_sts_valid[0]) &&
                    (ctl_out_valid[1] || ctl_sts_valid[1]);
  assign out_lane_fire = ctl_out_valid[out_lane] && out_ready_i && own_seq_q;
  assign sts_lane_fire = ctl_sts_valid[out_lane] && sts_ready_i && own_seq_q;
  assign ctl_out_ready = (out_ready_i && own_seq_q) ? (out_lane ? 2'b10 : 2'b01) : 2'b00;
  assign ctl_sts_ready = (sts_ready_i && own_seq_q) ? (out_lane ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_lock_reg
    if (!rst_ni) begin
      out_lock_q <= 1'b0;
      out_lane_q <= 1'b0;
    end else if (sts_lane_fire) begin
      out_lock_q <= 1'b0;
    end else if (out_lane_fire) begin
      out_lock_q <= 1'b1;
      out_lane_q <= out_lane;
    end
  end

  // The failing stack word goes with ST_ECC_STACK into the completion record's detail.
  always_comb begin : status_addr
    out_sts = ctl_sts[out_lane];
    out_sts.err_addr = (!out_lane && (ctl_sts[0].status == ST_ECC_STACK)) ?
                       ENG_ERR_ADDR_W'(stk_err_addr) : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Stream, core and output multiplexers by owner.
  // ---------------------------------------------------------------------------------------------
  assign pad_dat_valid_o       = own_seq_q ? 2'b00 : (dat_valid_i & open_any);
  assign dat_ready_o           = own_seq_q ? ctl_dat_ready : (pad_dat_ready_i & open_any);

  assign core_cmd_valid_o      = own_seq_q ? pair_cmd_valid : pad_core_cmd_valid_i;
  assign core_cmd_o            = own_seq_q ? pair_cmd : pad_core_cmd_i;
  assign pad_core_cmd_ready_o  = core_cmd_ready_i && !own_seq_q;
  // Block words come from the framing unit alone, one-cycle block loads from the step controls.
  assign core_word_valid_o     = pad_core_word_valid_i && !own_seq_q;
  assign core_word_o           = pad_core_word_i;
  assign pad_core_word_ready_o = core_word_ready_i && !own_seq_q;
  assign core_blk_valid_o      = pair_blk_valid && own_seq_q;

  assign sqz_core_valid_o      = core_sqz_valid_i && !own_seq_q;
  assign core_sqz_ready_o      = own_seq_q ? pair_sqz_ready : sqz_core_ready_i;
  assign core_sqz_taken_o      = own_seq_q ? pair_sqz_taken : sqz_core_taken_i;

  assign out_valid_o           = own_seq_q ? ctl_out_valid[out_lane] : sqz_out_valid_i;
  assign out_o                 = own_seq_q ? ctl_out[out_lane] : sqz_out_i;
  assign sqz_out_ready_o       = out_ready_i && !own_seq_q;
  assign sts_valid_o           = own_seq_q ? ctl_sts_valid[out_lane] : sqz_sts_valid_i;
  assign sts_o                 = own_seq_q ? out_sts : sqz_sts_i;
  assign sqz_sts_ready_o       = sts_ready_i && !own_seq_q;

  assign idle_o                = ctl_idle == 2'b11;

  // Prefix reads are lane 0's: lane 1 runs no SEQ_PRE_CTX job (the dispatcher pairs none).
  assign own_o                 = own_seq_q;
  assign ctx_req_valid_o       = ctl_ctx_req_valid[0];
  assign ctx_req_o             = ctl_ctx_req[0];
  assign ctx_rsp_ready_o       = ctl_ctx_rsp_ready[0];
  assign ctx_word_ready_o      = ctl_ctx_word_ready[0];

  // Lane 1 runs chain jobs only: its tree strobes and the leaf source of its image stay unused.
  logic unused_lane1;

  assign unused_lane1 = ^{leaf_clear[1], leaf_push[1], leaf_skip[1], stk_clear[1], stk_push[1],
                          stk_pop[1], ctl_whole[1], dat_i[1].lane, ctl_stop[1], ctl_copy[0],
                          ctl_fifo_push[0], ctl_part_err[0], ctl_ctx_req_valid[1], ctl_ctx_req[1],
                          ctl_ctx_rsp_ready[1], ctl_ctx_word_ready[1],
                          xm_blk_idx[1], xm_key_cap[1], xm_lft_load[1], xm_lft_xor[1]};

endmodule

`default_nettype wire
