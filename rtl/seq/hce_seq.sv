// Chain and tree sequencer of one core (eclk): runs OP_CHAIN jobs on the core, and lets every
// other job pass by to the framing and squeeze units.
//
// Function: sits between the engine bridge and the core. Job headers go in order either to the
// step control (hce_seq_ctl, OP_CHAIN and OP_TREE) or to the framing unit; the lane streams,
// the core's command, block and midstate ports, the core's final state and the engine's output
// and status streams follow the unit that owns the core. Ownership changes only when the
// framing unit, the core, the squeeze unit and the step control are all idle and no framed
// job's stream is open, so a chain job never shares the core with a framed job and their
// outputs never interleave. The template
// image (hce_seq_img), the value registers (hce_seq_val), the leaf buffer (hce_seq_leaf) and
// the node stack (hce_seq_stack) hold a job's blocks, values, leaves and waiting nodes.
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
    input wire hce_pkg::ebeat_t dat_i,  // lane 0's stream (the framing unit takes both)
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
    // RAS unit: node stack injection, scrubbing and error reports
    input wire logic ras_stk_inj_wr_i,  // XOR ras_stk_inj_wmask_i into written codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_wmask_i,
    input wire logic ras_stk_inj_rd_i,  // XOR ras_stk_inj_rmask_i into read codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_rmask_i,
    output logic stk_ras_inj_done_o,  // pulse: a masked write or read
    input wire logic ras_stk_scrub_valid_i,  // scrub one word (read, correct, write back)
    output logic ras_stk_scrub_ready_o,
    input wire logic [hce_pkg::STK_ADDR_W-1:0] ras_stk_scrub_addr_i,
    output logic stk_ras_err_valid_o,  // pulse per corrected or uncorrectable read
    output hce_pkg::stk_err_t stk_ras_err_o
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
  logic ctl_job_valid;
  logic ctl_job_ready;
  logic ctl_idle;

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

  assign all_idle = pad_idle_i && core_idle_i && sqz_idle_i && ctl_idle && (open_any == '0);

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
  assign ctl_job_valid   = job_valid_i && hdr_seq && own_seq_q;
  assign job_ready_o     = own_seq_q ? (hdr_seq && ctl_job_ready) : (!hdr_seq && pad_job_ready_i);

  // ---------------------------------------------------------------------------------------------
  // Step control, template image, value registers
  // ---------------------------------------------------------------------------------------------
  logic                                          ctl_dat_ready;
  logic                                          ctl_cmd_valid;
  core_cmd_t                                     ctl_cmd;
  logic                                          ctl_blk_valid;
  logic                                          ctl_sqz_ready;
  logic                                          ctl_out_valid;
  ebeat_t                                        ctl_out;
  logic                                          ctl_sts_valid;
  eng_sts_t                                      ctl_sts;
  seq_job_t                                      seq_job;
  logic                                          img_wr;
  logic      [       IMG_WORD_W-1:0]             img_wr_word;
  logic                                          img_fin;
  logic                                          img_patch;
  logic      [                 31:0]             img_ctr;
  logic      [                  7:0]             img_rot;
  logic                                          img_blk_idx;
  logic      [   MAX_RATE_LANES-1:0][LANE_W-1:0] img_blk;
  logic                                          val_shift;
  logic                                          val_cap;
  logic                                          val_mid_cap;
  logic      [$clog2(VAL_BEATS)-1:0]             val_beat;
  logic      [          EBEAT_W-1:0]             val_beat_data;
  logic      [        MID_WORDS-1:0][LANE_W-1:0] val_mid;
  logic      [        VAL_BYTES-1:0][       7:0] val_bytes;
  logic      [                 31:0]             img_idx;
  logic      [                  7:0]             img_val_off;
  seq_src_e                                      img_src;
  logic      [        IMG_BYTES-1:0][       7:0] img_src_bytes;
  logic                                          val_load;
  logic                                          leaf_clear;
  logic                                          leaf_push;
  logic      [                  3:0]             leaf_skip;
  logic                                          leaf_room;
  logic                                          leaf_pop;
  logic                                          leaf_pop_two;
  logic      [   LEAF_BUF_BYTES-1:0][       7:0] leaf_bytes;
  logic      [                  7:0]             leaf_fill;
  logic                                          stk_clear;
  logic                                          stk_push;
  logic                                          stk_pop;
  logic                                          stk_busy;
  logic                                          stk_ecc_err;
  logic      [       STK_ADDR_W-1:0]             stk_err_addr;
  logic      [        VAL_BYTES-1:0][       7:0] stk_left;

  hce_seq_ctl u_ctl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (ctl_job_valid),
      .job_ready_o    (ctl_job_ready),
      .job_i          (job_i),
      .dat_valid_i    (dat_valid_i[0] && own_seq_q),
      .dat_ready_o    (ctl_dat_ready),
      .dat_i          (dat_i),
      .cmd_valid_o    (ctl_cmd_valid),
      .cmd_ready_i    (core_cmd_ready_i && own_seq_q),
      .cmd_o          (ctl_cmd),
      .blk_valid_o    (ctl_blk_valid),
      .blk_ready_i    (core_blk_ready_i && own_seq_q),
      .blk_o          (core_blk_o),
      .mid_valid_o    (core_mid_valid_o),
      .mid_ready_i    (core_mid_ready_i),
      .mid_o          (core_mid_o),
      .sqz_valid_i    (core_sqz_valid_i && own_seq_q),
      .sqz_ready_o    (ctl_sqz_ready),
      .sqz_err_i      (core_sqz_err_i[0]),
      .out_valid_o    (ctl_out_valid),
      .out_ready_i    (out_ready_i && own_seq_q),
      .out_o          (ctl_out),
      .sts_valid_o    (ctl_sts_valid),
      .sts_ready_i    (sts_ready_i && own_seq_q),
      .sts_o          (ctl_sts),
      .job_o          (seq_job),
      .img_wr_o       (img_wr),
      .img_wr_word_o  (img_wr_word),
      .img_fin_o      (img_fin),
      .img_patch_o    (img_patch),
      .img_ctr_o      (img_ctr),
      .img_idx_o      (img_idx),
      .img_val_off_o  (img_val_off),
      .img_rot_o      (img_rot),
      .img_src_o      (img_src),
      .img_blk_idx_o  (img_blk_idx),
      .img_blk_i      (img_blk),
      .val_shift_o    (val_shift),
      .val_cap_o      (val_cap),
      .val_mid_cap_o  (val_mid_cap),
      .val_load_o     (val_load),
      .val_beat_o     (val_beat),
      .val_beat_data_i(val_beat_data),
      .val_mid_i      (val_mid),
      .leaf_clear_o   (leaf_clear),
      .leaf_push_o    (leaf_push),
      .leaf_skip_o    (leaf_skip),
      .leaf_room_i    (leaf_room),
      .leaf_pop_o     (leaf_pop),
      .leaf_pop_two_o (leaf_pop_two),
      .leaf_fill_i    (leaf_fill),
      .stk_clear_o    (stk_clear),
      .stk_push_o     (stk_push),
      .stk_pop_o      (stk_pop),
      .stk_busy_i     (stk_busy),
      .stk_ecc_err_i  (stk_ecc_err),
      .abort_i        (abort_i[0]),
      .idle_o         (ctl_idle)
  );

  hce_seq_img u_img (
      .clk_i    (clk_i),
      .job_i    (seq_job),
      .wr_i     (img_wr),
      .wr_word_i(img_wr_word),
      .wr_data_i(dat_i.data),
      .fin_i    (img_fin),
      .patch_i  (img_patch),
      .ctr_i    (img_ctr),
      .idx_i    (img_idx),
      .val_off_i(img_val_off),
      .rot_i    (img_rot),
      .val_i    (img_src_bytes),
      .blk_idx_i(img_blk_idx),
      .blk_o    (img_blk)
  );

  hce_seq_val u_val (
      .clk_i       (clk_i),
      .fn_i        (seq_job.fn),
      .shift_i     (val_shift),
      .shift_data_i(dat_i.data),
      .shift_keep_i(dat_i.keep),
      .cap_i       (val_cap),
      .mid_cap_i   (val_mid_cap),
      .load_i      (val_load),
      .load_val_i  (leaf_bytes[VAL_BYTES-1:0]),
      .state_i     (core_sqz_state_i),
      .val_o       (val_bytes),
      .beat_idx_i  (val_beat),
      .beat_data_o (val_beat_data),
      .mid_o       (val_mid)
  );

  hce_seq_leaf u_leaf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (leaf_clear),
      .n_i        (seq_job.n_bytes),
      .push_i     (leaf_push),
      .push_data_i(dat_i.data),
      .push_keep_i(dat_i.keep),
      .push_skip_i(leaf_skip),
      .room_o     (leaf_room),
      .pop_i      (leaf_pop),
      .pop_two_i  (leaf_pop_two),
      .bytes_o    (leaf_bytes),
      .fill_o     (leaf_fill)
  );

  hce_seq_stack u_stack (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (stk_clear),
      .words_i              (seq_job.words),
      .push_i               (stk_push),
      .push_val_i           (val_bytes),
      .pop_i                (stk_pop),
      .busy_o               (stk_busy),
      .left_o               (stk_left),
      .ecc_err_o            (stk_ecc_err),
      .err_addr_o           (stk_err_addr),
      .ras_stk_inj_wr_i     (ras_stk_inj_wr_i),
      .ras_stk_inj_wmask_i  (ras_stk_inj_wmask_i),
      .ras_stk_inj_rd_i     (ras_stk_inj_rd_i),
      .ras_stk_inj_rmask_i  (ras_stk_inj_rmask_i),
      .stk_ras_inj_done_o   (stk_ras_inj_done_o),
      .ras_stk_scrub_valid_i(ras_stk_scrub_valid_i),
      .ras_stk_scrub_ready_o(ras_stk_scrub_ready_o),
      .ras_stk_scrub_addr_i (ras_stk_scrub_addr_i),
      .stk_ras_err_valid_o  (stk_ras_err_valid_o),
      .stk_ras_err_o        (stk_ras_err_o)
  );

  // Source of a patch's value: the value register, the popped left child or the leaf buffer.
  always_comb begin : patch_source
    img_src_bytes = '0;
    unique case (img_src)
      SRC_LEFT: img_src_bytes[VAL_BYTES-1:0] = stk_left;
      SRC_LEAF: img_src_bytes[LEAF_BUF_BYTES-1:0] = leaf_bytes;
      default:  img_src_bytes[VAL_BYTES-1:0] = val_bytes;
    endcase
  end

  // The failing stack word goes with ST_ECC_STACK into the completion record's detail.
  eng_sts_t ctl_sts_addr;

  always_comb begin : status_addr
    ctl_sts_addr          = ctl_sts;
    ctl_sts_addr.err_addr = (ctl_sts.status == ST_ECC_STACK) ? ENG_ERR_ADDR_W'(stk_err_addr) : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Stream, core and output multiplexers by owner. A chain job uses lane 0's stream only.
  // ---------------------------------------------------------------------------------------------
  assign pad_dat_valid_o       = own_seq_q ? 2'b00 : (dat_valid_i & open_any);
  assign dat_ready_o           = own_seq_q ? {1'b0, ctl_dat_ready} : (pad_dat_ready_i & open_any);

  assign core_cmd_valid_o      = own_seq_q ? ctl_cmd_valid : pad_core_cmd_valid_i;
  assign core_cmd_o            = own_seq_q ? ctl_cmd : pad_core_cmd_i;
  assign pad_core_cmd_ready_o  = core_cmd_ready_i && !own_seq_q;
  // Block words come from the framing unit alone, one-cycle block loads from the step control.
  assign core_word_valid_o     = pad_core_word_valid_i && !own_seq_q;
  assign core_word_o           = pad_core_word_i;
  assign pad_core_word_ready_o = core_word_ready_i && !own_seq_q;
  assign core_blk_valid_o      = ctl_blk_valid && own_seq_q;

  assign sqz_core_valid_o      = core_sqz_valid_i && !own_seq_q;
  assign core_sqz_ready_o      = own_seq_q ? ctl_sqz_ready : sqz_core_ready_i;
  // The step control takes every half its pass offers (lane 0 alone).
  assign core_sqz_taken_o      = own_seq_q ? core_sqz_lanes_i : sqz_core_taken_i;

  assign out_valid_o           = own_seq_q ? ctl_out_valid : sqz_out_valid_i;
  assign out_o                 = own_seq_q ? ctl_out : sqz_out_i;
  assign sqz_out_ready_o       = out_ready_i && !own_seq_q;
  assign sts_valid_o           = own_seq_q ? ctl_sts_valid : sqz_sts_valid_i;
  assign sts_o                 = own_seq_q ? ctl_sts_addr : sqz_sts_i;
  assign sqz_sts_ready_o       = sts_ready_i && !own_seq_q;

  assign idle_o                = ctl_idle;

  // A chain or tree job runs in lane 0 alone: lane 1's abort names none of them.
  logic unused_abort;

  assign unused_abort = ^{abort_i[1], core_sqz_err_i[1]};

endmodule

`default_nettype wire
