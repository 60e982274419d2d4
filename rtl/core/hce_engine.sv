// Hash engine of one core: framing unit, unified hash core and squeeze unit.
//
// Function: takes job headers and message streams (one per dual-lane job lane), frames and pads
// them in hce_pad (which also requests keys and splits MACs into passes), hashes the padded blocks
// in hce_core and sends digests, tags and XOF bytes from hce_squeeze, followed by one completion
// status per job lane. Chain and tree jobs run in the chain and tree sequencer (hce_seq) between
// the bridge and the core, which lets every other job pass by and drives the core's one-cycle
// midstate and block loads. hce_pad_sess, behind it, runs the parts of multi-part sessions with the
// context store outside the engine (its ports below), which the sequencer uses instead while it
// owns the core (prefix reads of SEQ_PRE_CTX). abort_i[l] ends job lane l (a whole-core job is lane
// 0's) in every unit and zeroizes that lane's state in the core and the squeeze unit; the other
// lane goes on. qabort_i[q] ends only queue q's jobs still in the framing unit (their passes cut
// short).
// Latency: first message beat to last output beat of a 64-byte job, measured without stalls:
// SHA-256 149 cycles (two blocks of 65), SHA-512 112 (one block of 81), SHA3-256 51.
// Handshakes: valid/ready on every stream (see the port comments); abort_i is a pulse.

`default_nettype none

module hce_engine #(
    parameter int unsigned CoreIndex = 0,    // reported in eng_sts_t.core
    parameter bit          LaneJobs  = 1'b1  // a lane's job starts beside the other lane's
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Job headers: one eng_job_t per job lane (lane 0 first for a pair; a paired header
    // without its partner runs alone in its lane)
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::eng_job_t job_i,
    // Message stream of lane 0 and of lane 1 (lane 1 used only by dual-lane pairs)
    input wire logic [1:0] dat_valid_i,
    output logic [1:0] dat_ready_o,
    input wire hce_pkg::ebeat_t [1:0] dat_i,
    // Key store: one request per MAC job lane, one response per request, in order
    output logic key_req_valid_o,
    input wire logic key_req_ready_i,
    output hce_pkg::key_req_t key_req_o,
    input wire logic key_rsp_valid_i,
    input wire hce_pkg::key_rsp_t key_rsp_i,
    input wire logic key_zeroize_i,  // a slot held by a running job was
                                     // zeroized: end it, ST_KEY_ZEROIZED
    // Key store: the framing unit's release of a job, the take of its final squeeze command,
    // and the job's release point, its first output beat (pulses with the job); the zeroize
    // notice of the squeeze unit names its job
    output logic key_release_o,
    output hce_pkg::job_id_t key_release_id_o,
    output logic key_out_o,
    output hce_pkg::job_id_t key_out_id_o,
    input wire logic key_zero_sqz_i,
    input wire hce_pkg::job_id_t key_zero_id_i,
    // Output stream: digest, tag or XOF bytes of one job lane after another, never interleaved;
    // out_o.lane names the lane, out_o.last ends that lane's output
    output logic out_valid_o,
    input wire logic out_ready_i,
    output hce_pkg::ebeat_t out_o,
    // Completion status, one per job lane, after that lane's last output beat
    output logic sts_valid_o,
    input wire logic sts_ready_i,
    output hce_pkg::eng_sts_t sts_o,
    // Control
    input wire logic [1:0] abort_i,  // pulse per lane: end lane l's job
                                     // with ST_ABORTED, drop its input
    input wire logic [hce_pkg::MAX_QUEUES-1:0] qabort_i,  // pulse per queue: end its jobs
                                                          // in the framing unit
    output logic idle_o,  // no job, no buffered byte
    // Context store: restore words, save reads while the core is idle, zeroization
    input wire logic ctx_core_valid_i,
    output logic ctx_core_ready_o,
    input wire hce_core_pkg::core_state_word_t ctx_core_word_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] ctx_rd_idx_i,
    output logic [hce_pkg::LANE_W-1:0] ctx_rd_data_o,
    output logic ctx_rd_ok_o,  // core idle, its state stable
    input wire logic ctx_zeroize_i,  // zeroize the core's state (ends any pass)
    // RAS: state bank lane parity
    input wire logic ras_inj_valid_i,  // pulse: flip the parity of one lane
    input wire logic [hce_pkg::LANE_IDX_W-1:0] ras_inj_lane_i,
    output logic ras_parity_err_o,  // pulse: a parity check failed
    // RAS: register parity injection, and the first failing word of each job lane with the
    // job, sent as the job lane's status leaves
    input wire hce_pkg::par_inj_t par_inj_i,  // a level while armed
    output logic par_done_o,  // pulse: applied
    output logic par_err_valid_o,  // pulse
    output hce_pkg::lane_par_err_t par_err_o,
    output logic par_err_lost_o,  // pulse: a parity status leaves with no report
    // Context store: session control requests and responses, partial-block words in and tail
    // words out (the restore words and the state read are the ports above)
    output logic ctx_req_valid_o,
    input wire logic ctx_req_ready_i,
    output hce_pkg::ctx_req_t ctx_req_o,
    input wire logic ctx_rsp_valid_i,
    output logic ctx_rsp_ready_o,
    input wire hce_pkg::ctx_rsp_t ctx_rsp_i,
    input wire logic ctx_ecc_i,  // pulse: uncorrectable restore word
    input wire logic ctx_part_valid_i,
    output logic ctx_part_ready_o,
    input wire hce_pkg::ebeat_t ctx_part_i,
    output logic ctx_tail_valid_o,  // always taken
    output hce_pkg::ebeat_t ctx_tail_o,
    output logic ctx_abort_o,  // lane 0 abort: end the open part
    // RAS unit: node stack injection, scrubbing and error reports (eclk)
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
    // Node stack spill and refill of a tree job (eclk; to and from the dispatcher's crossings)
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
    input wire hce_pkg::rf_beat_t rf_dat_i
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_engine: CoreIndex must be below hce_pkg::MAX_CORES");
  end

  // Framing unit -> core
  logic                                           pad_core_cmd_valid;
  logic                                           pad_core_cmd_ready;
  core_cmd_t                                      pad_core_cmd;
  logic                                           pad_core_word_valid;
  logic                                           pad_core_word_ready;
  blk_word_t                                      pad_core_word;
  logic          [     JOB_LANES-1:0]             core_pad_word_rdy;  // per-lane word ready
  // Framing unit -> squeeze unit, and the digest feedback
  logic                                           pad_sqz_cmd_valid;
  logic                                           pad_sqz_cmd_ready;
  sqz_cmd_t                                       pad_sqz_cmd;
  logic                                           sqz_pad_fb_valid;
  logic                                           sqz_pad_fb_ready;
  ebeat_t                                         sqz_pad_fb;
  // Core -> squeeze unit: one valid/ready per job lane
  logic          [     JOB_LANES-1:0]             core_sqz_valid;
  logic          [     JOB_LANES-1:0]             core_sqz_ready;
  logic          [     JOB_LANES-1:0]             sqz_core_valid;  // after the sequencer
  logic          [     JOB_LANES-1:0]             sqz_core_ready;
  logic                                           core_sqz_more;
  // Register parity: the capture group's injection and the two report sources
  par_arm_t                                       core_sqz_inj;
  logic          [               1:0]             sqz_core_inj_hit;
  logic                                           core_par_err_valid;
  logic                                           core_parity_err;
  core_par_err_t                                  core_par_err;
  logic                                           sqz_par_err_valid;
  core_par_err_t                                  sqz_par_err;
  logic          [     JOB_LANES-1:0]             core_sqz_taken;  // halves captured
  logic          [     JOB_LANES-1:0]             core_sqz_lanes;  // halves offered
  logic                                           core_sqz_fire;  // a capture by the squeeze unit
  logic                                           core_sqz_half;  // SHA-224/256 offers
  logic                                           core_sqz_any;  // a lane's state is offered
  logic                                           core_sqz_keccak;
  logic                                           core_sqz_w32;
  logic          [    LANE_IDX_W-1:0]             core_sqz_rate;
  logic          [     JOB_LANES-1:0]             core_sqz_err;
  logic          [MAX_RATE_LANES-1:0][LANE_W-1:0] core_sqz_state;
  // Chain and tree sequencer: framing unit side, core side, squeeze side
  logic                                           seq_pad_job_valid;
  logic                                           seq_pad_job_ready;
  logic          [               1:0]             seq_pad_dat_valid;
  logic          [               1:0]             seq_pad_dat_ready;
  logic                                           seq_core_cmd_valid;
  logic                                           seq_core_cmd_ready;
  core_cmd_t                                      seq_core_cmd;
  logic                                           seq_core_word_valid;
  logic                                           seq_core_word_ready;
  blk_word_t                                      seq_core_word;
  logic                                           seq_core_blk_valid;
  logic                                           seq_core_blk_ready;
  core_blk_t                                      seq_core_blk;
  logic                                           seq_core_mid_valid;
  logic                                           seq_core_mid_ready;
  core_mid_t                                      seq_core_mid;
  logic                                           seq_core_sqz_ready;
  logic          [     JOB_LANES-1:0]             seq_core_sqz_taken;
  logic                                           seq_sqz_valid;
  logic                                           sqz_out_valid;
  logic                                           sqz_out_ready;
  ebeat_t                                         sqz_out;
  logic                                           sqz_sts_valid;
  logic                                           sqz_sts_ready;
  eng_sts_t                                       sqz_sts;
  sqz_pos_t                                       sqz_sts_pos;  // end offset of an XOF part
  logic                                           seq_idle;
  eng_sts_t                                       seq_sts;  // status before the parity source
  logic                                           seq_split;
  logic                                           seq_split_job;  // lane 1's passes are lane 0's
  // Idle of each unit
  logic                                           pad_idle;
  logic                                           core_idle;
  logic                                           sqz_idle;

  // A part whose end is decided keeps it whatever an abort says (context store
  // microarchitecture, "Abort of a part"): an abort up to the decision cycle ends the part
  // ST_ABORTED in the session control and reaches every unit; from the next cycle until the
  // response of the part's commit, clear or release (commit_o) lane 0's abort reaches neither
  // the context store, whose save buffer it would zeroize, nor the core, whose state the commit
  // reads and which the abort would zeroize. Both get the same abort, so a restore word that the
  // store offers in an abort cycle is dropped by both ends (the core ends the restore's pass).
  // No other job is in the engine then: the session control takes no header until the part's
  // status has left.
  logic                                           sess_commit;
  logic          [               1:0]             core_abort;

  assign ctx_abort_o = abort_i[0] && !sess_commit;
  // Lane 1 of a split tree job runs a part of lane 0's job: lane 0's abort ends it too.
  assign core_abort  = {abort_i[1] || (abort_i[0] && seq_split), abort_i[0] && !sess_commit};

  // ---------------------------------------------------------------------------------------------
  // Zeroization of the core after a job cut short by a key zeroization, and after reset. The
  // framing unit offers such a job's squeeze command (ST_KEY_ZEROIZED) only after the cut pass's
  // command and words have left it, and starts no other pass before that command is taken. From
  // the next cycle the core takes no command or midstate until it is idle (the cut pass offered
  // and discarded by the squeeze unit); its zeroization then clears the bank, chaining,
  // precompute, set and buffer registers, so that none of the job's key-dependent state is left.
  // The reset leaves the request pending: the datapath registers, which have no reset, are
  // cleared in the first idle cycle after it.
  // ---------------------------------------------------------------------------------------------
  logic core_zero_pend_q;  // a core zeroization is owed: command and midstate ports held
  logic core_zero_pend_d;
  logic core_zero_cut;  // the squeeze command of a job cut by a key zeroization is taken
  logic core_zero;  // zeroize the core in this cycle
  logic core_cmd_valid;  // the sequencer's command and midstate into the core, held while owed
  logic core_cmd_ready;
  logic core_mid_valid;
  logic core_mid_ready;

  assign core_zero_cut = pad_sqz_cmd_valid && pad_sqz_cmd_ready &&
                         (pad_sqz_cmd.status == ST_KEY_ZEROIZED);
  assign core_zero = core_zero_pend_q && core_idle;

  always_comb begin
    core_zero_pend_d = core_zero_pend_q;
    if (core_zero_cut) begin
      core_zero_pend_d = 1'b1;
    end else if (core_zero) begin
      core_zero_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_zero_pend_q <= 1'b1;
    end else begin
      core_zero_pend_q <= core_zero_pend_d;
    end
  end

  assign core_cmd_valid     = seq_core_cmd_valid && !core_zero_pend_q;
  assign seq_core_cmd_ready = core_cmd_ready && !core_zero_pend_q;
  assign core_mid_valid     = seq_core_mid_valid && !core_zero_pend_q;
  assign seq_core_mid_ready = core_mid_ready && !core_zero_pend_q;

  // ---------------------------------------------------------------------------------------------
  // Session control: parts of multi-part sessions, lane 0's partial-block replay, the status
  // held until the slot is written
  // ---------------------------------------------------------------------------------------------
  logic                         sess_job_valid;
  logic                         sess_job_ready;
  eng_job_t                     sess_job;
  hce_pad_pkg::sess_cfg_t       sess_cfg;
  logic                         sess_ecc;
  status_e                      sess_pad_status;
  logic                   [1:0] sess_dat_valid;
  logic                   [1:0] sess_dat_ready;
  ebeat_t                 [1:0] sess_dat;
  logic                         sess_idle;
  logic                         sess_sts_valid;  // statuses after the session control
  logic                         sess_ctx_req_valid;
  ctx_req_t                     sess_ctx_req;
  logic                         sess_ctx_rsp_ready;
  logic                         seq_own;  // the sequencer owns the core and the store's ports
  logic                         seq_ctx_req_valid;
  ctx_req_t                     seq_ctx_req;
  logic                         seq_ctx_rsp_ready;
  logic                         seq_ctx_word_ready;
  logic                         core_ctx_valid;  // restore words into the core
  logic                         core_ctx_ready;
  logic                         sess_sts_ready;
  eng_sts_t                     sess_sts;

  hce_pad_sess u_sess (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (seq_pad_job_valid),
      .job_ready_o     (seq_pad_job_ready),
      .job_i           (job_i),
      .pad_job_valid_o (sess_job_valid),
      .pad_job_ready_i (sess_job_ready),
      .pad_job_o       (sess_job),
      .sess_o          (sess_cfg),
      .sess_ecc_o      (sess_ecc),
      .pad_status_i    (sess_pad_status),
      .pad_tail_valid_i(ctx_tail_valid_o),
      .pad_tail_i      (ctx_tail_o),
      .dat_valid_i     (seq_pad_dat_valid[0]),
      .dat_ready_o     (seq_pad_dat_ready[0]),
      .dat_i           (dat_i[0]),
      .part_valid_i    (ctx_part_valid_i),
      .part_ready_o    (ctx_part_ready_o),
      .part_i          (ctx_part_i),
      .pad_dat_valid_o (sess_dat_valid[0]),
      .pad_dat_ready_i (sess_dat_ready[0]),
      .pad_dat_o       (sess_dat[0]),
      .sqz_sts_valid_i (sqz_sts_valid),
      .sqz_sts_ready_o (sqz_sts_ready),
      .sqz_sts_i       (sqz_sts),
      .sqz_pos_i       (sqz_sts_pos),
      .sts_valid_o     (sess_sts_valid),
      .sts_ready_i     (sess_sts_ready),
      .sts_o           (sess_sts),
      .eng_idle_i      (pad_idle && core_idle && sqz_idle),
      .abort_i         (abort_i[0]),
      .core_cmd_fire_i (core_cmd_valid && core_cmd_ready),
      .ctx_req_valid_o (sess_ctx_req_valid),
      .ctx_req_ready_i (ctx_req_ready_i && !seq_own),
      .ctx_req_o       (sess_ctx_req),
      .ctx_rsp_valid_i (ctx_rsp_valid_i && !seq_own),
      .ctx_rsp_ready_o (sess_ctx_rsp_ready),
      .ctx_rsp_i       (ctx_rsp_i),
      .ctx_ecc_i       (ctx_ecc_i && !seq_own),
      .commit_o        (sess_commit),
      .idle_o          (sess_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Context store ports: the session control's while the framing unit owns the core, the
  // sequencer's (the prefix read of a SEQ_PRE_CTX job) while the sequencer owns it, restore
  // words then steered to the sequencer's midstate register instead of the core. The ownership
  // changes only with the session control idle (no request, response or restore word of a
  // part outstanding) and the step controls idle, whose prefix reads have ended by then.
  // ---------------------------------------------------------------------------------------------
  assign ctx_req_valid_o      = seq_own ? seq_ctx_req_valid : sess_ctx_req_valid;
  assign ctx_req_o            = seq_own ? seq_ctx_req : sess_ctx_req;
  assign ctx_rsp_ready_o      = seq_own ? seq_ctx_rsp_ready : sess_ctx_rsp_ready;
  assign core_ctx_valid       = ctx_core_valid_i && !seq_own;
  assign ctx_core_ready_o     = seq_own ? seq_ctx_word_ready : core_ctx_ready;

  // Lane 1 never carries a part: its stream goes straight to the framing unit.
  assign sess_dat_valid[1]    = seq_pad_dat_valid[1];
  assign sess_dat[1]          = dat_i[1];
  assign seq_pad_dat_ready[1] = sess_dat_ready[1];


  hce_seq u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_valid_i          (job_valid_i),
      .job_ready_o          (job_ready_o),
      .job_i                (job_i),
      .dat_valid_i          (dat_valid_i),
      .dat_ready_o          (dat_ready_o),
      .pad_job_valid_o      (seq_pad_job_valid),
      .pad_job_ready_i      (seq_pad_job_ready),
      .pad_dat_valid_o      (seq_pad_dat_valid),
      .pad_dat_ready_i      (seq_pad_dat_ready),
      .dat_i                (dat_i),
      .dat_last_i           ({dat_i[1].last, dat_i[0].last}),
      .pad_core_cmd_valid_i (pad_core_cmd_valid),
      .pad_core_cmd_ready_o (pad_core_cmd_ready),
      .pad_core_cmd_i       (pad_core_cmd),
      .pad_core_word_valid_i(pad_core_word_valid),
      .pad_core_word_ready_o(pad_core_word_ready),
      .pad_core_word_i      (pad_core_word),
      .core_cmd_valid_o     (seq_core_cmd_valid),
      .core_cmd_ready_i     (seq_core_cmd_ready),
      .core_cmd_o           (seq_core_cmd),
      .core_word_valid_o    (seq_core_word_valid),
      .core_word_ready_i    (seq_core_word_ready),
      .core_word_o          (seq_core_word),
      .core_blk_valid_o     (seq_core_blk_valid),
      .core_blk_ready_i     (seq_core_blk_ready),
      .core_blk_o           (seq_core_blk),
      .core_mid_valid_o     (seq_core_mid_valid),
      .core_mid_ready_i     (seq_core_mid_ready),
      .core_mid_o           (seq_core_mid),
      .core_sqz_valid_i     (core_sqz_any),
      .core_sqz_ready_o     (seq_core_sqz_ready),
      .core_sqz_err_i       (core_sqz_err),
      .core_sqz_lanes_i     (core_sqz_lanes),
      .core_sqz_taken_o     (seq_core_sqz_taken),
      .core_sqz_state_i     (core_sqz_state),
      .sqz_core_valid_o     (seq_sqz_valid),
      .sqz_core_ready_i     (core_sqz_fire),
      .sqz_core_taken_i     (core_sqz_taken),
      .sqz_out_valid_i      (sqz_out_valid),
      .sqz_out_ready_o      (sqz_out_ready),
      .sqz_out_i            (sqz_out),
      .sqz_sts_valid_i      (sess_sts_valid),
      .sqz_sts_ready_o      (sess_sts_ready),
      .sqz_sts_i            (sess_sts),
      .out_valid_o          (out_valid_o),
      .out_ready_i          (out_ready_i),
      .out_o                (out_o),
      .sts_valid_o          (sts_valid_o),
      .sts_ready_i          (sts_ready_i),
      .sts_o                (seq_sts),
      .abort_i              (abort_i),
      .pad_idle_i           (pad_idle && sess_idle),
      .core_idle_i          (core_idle),
      .sqz_idle_i           (sqz_idle),
      .idle_o               (seq_idle),
      .split_o              (seq_split),
      .split_job_o          (seq_split_job),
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
      .stk_ras_err_o        (stk_ras_err_o),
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
      .own_o                (seq_own),
      .ctx_req_valid_o      (seq_ctx_req_valid),
      .ctx_req_ready_i      (ctx_req_ready_i && seq_own),
      .ctx_req_o            (seq_ctx_req),
      .ctx_rsp_valid_i      (ctx_rsp_valid_i && seq_own),
      .ctx_rsp_ready_o      (seq_ctx_rsp_ready),
      .ctx_rsp_i            (ctx_rsp_i),
      .ctx_word_valid_i     (ctx_core_valid_i && seq_own),
      .ctx_word_ready_o     (seq_ctx_word_ready),
      .ctx_word_i           (ctx_core_word_i),
      .ctx_ecc_i            (ctx_ecc_i && seq_own)
  );

  // ---------------------------------------------------------------------------------------------
  // Final-state offers. The core and the squeeze unit offer and capture each job lane's state
  // with its own valid/ready (a SHA-224/256 half per lane; any other state is lane 0's). The
  // sequencer, which owns the core for chain and tree jobs, sees the offer as one valid with
  // the offered halves and answers with one ready and the halves taken: half l is offered
  // while lane l's valid is high (both halves for lane 0's whole state), and lane l's ready is
  // its half taken.
  // ---------------------------------------------------------------------------------------------
  assign core_sqz_half = core_sqz_w32 && !core_sqz_keccak;
  assign core_sqz_any = core_sqz_valid != '0;
  assign core_sqz_lanes = core_sqz_half ? core_sqz_valid : {JOB_LANES{core_sqz_valid[0]}};
  assign core_sqz_ready = core_sqz_lanes & seq_core_sqz_taken & {JOB_LANES{seq_core_sqz_ready}};
  assign sqz_core_valid = core_sqz_valid & {JOB_LANES{seq_sqz_valid}};
  assign core_sqz_taken = core_sqz_half ? (sqz_core_valid & sqz_core_ready) :
                          {JOB_LANES{sqz_core_valid[0] && sqz_core_ready[0]}};
  assign core_sqz_fire = core_sqz_taken != '0;

  hce_pad #(
      .LaneJobs(LaneJobs)
  ) u_pad (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_valid_i          (sess_job_valid),
      .job_ready_o          (sess_job_ready),
      .job_i                (sess_job),
      .dat_valid_i          (sess_dat_valid),
      .dat_ready_o          (sess_dat_ready),
      .dat_i                (sess_dat),
      .key_req_valid_o      (key_req_valid_o),
      .key_req_ready_i      (key_req_ready_i),
      .key_req_o            (key_req_o),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp_i),
      .key_zeroize_i        (key_zeroize_i),
      .pad_core_cmd_valid_o (pad_core_cmd_valid),
      .pad_core_cmd_ready_i (pad_core_cmd_ready),
      .pad_core_cmd_o       (pad_core_cmd),
      .pad_core_word_valid_o(pad_core_word_valid),
      .pad_core_word_ready_i(pad_core_word_ready),
      .pad_core_word_o      (pad_core_word),
      .core_pad_word_rdy_i  (core_pad_word_rdy),
      .pad_sqz_cmd_valid_o  (pad_sqz_cmd_valid),
      .pad_sqz_cmd_ready_i  (pad_sqz_cmd_ready),
      .pad_sqz_cmd_o        (pad_sqz_cmd),
      .sqz_pad_fb_valid_i   (sqz_pad_fb_valid),
      .sqz_pad_fb_ready_o   (sqz_pad_fb_ready),
      .sqz_pad_fb_i         (sqz_pad_fb),
      .abort_i              (abort_i),
      .qabort_i             (qabort_i),
      .idle_o               (pad_idle),
      .sess_i               (sess_cfg),
      .sess_ecc_i           (sess_ecc),
      .sess_status_o        (sess_pad_status),
      .pad_ctx_tail_valid_o (ctx_tail_valid_o),
      .pad_ctx_tail_o       (ctx_tail_o)
  );

  hce_core u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .pad_core_cmd_valid_i    (core_cmd_valid),
      .pad_core_cmd_ready_o    (core_cmd_ready),
      .pad_core_cmd_i          (seq_core_cmd),
      .pad_core_word_valid_i   (seq_core_word_valid),
      .pad_core_word_ready_o   (seq_core_word_ready),
      .pad_core_word_i         (seq_core_word),
      .core_pad_word_rdy_o     (core_pad_word_rdy),
      .core_sqz_valid_o        (core_sqz_valid),
      .core_sqz_ready_i        (core_sqz_ready),
      .core_sqz_more_i         (core_sqz_more),
      .core_sqz_keccak_o       (core_sqz_keccak),
      .core_sqz_w32_o          (core_sqz_w32),
      .core_sqz_rate_o         (core_sqz_rate),
      .core_sqz_err_o          (core_sqz_err),
      .core_sqz_state_o        (core_sqz_state),
      .mid_core_valid_i        (core_mid_valid),
      .mid_core_ready_o        (core_mid_ready),
      .mid_core_i              (seq_core_mid),
      .blk_core_valid_i        (seq_core_blk_valid),
      .blk_core_ready_o        (seq_core_blk_ready),
      .blk_core_i              (seq_core_blk),
      .ctx_core_valid_i        (core_ctx_valid),
      .ctx_core_ready_o        (core_ctx_ready),
      .ctx_core_word_i         (ctx_core_word_i),
      .ctx_core_rd_idx_i       (ctx_rd_idx_i),
      .core_ctx_rd_data_o      (ctx_rd_data_o),
      .core_ctx_rd_ok_o        (ctx_rd_ok_o),
      .abort_i                 (core_abort),
      .zeroize_i               (ctx_zeroize_i || core_zero),
      .idle_o                  (core_idle),
      .ras_inj_valid_i         (ras_inj_valid_i),
      .ras_inj_lane_i          (ras_inj_lane_i),
      .ras_parity_err_o        (core_parity_err),
      .ras_core_par_inj_i      (par_inj_i),
      .core_ras_par_done_o     (par_done_o),
      .core_sqz_inj_o          (core_sqz_inj),
      .sqz_core_inj_hit_i      (sqz_core_inj_hit),
      .core_ras_par_err_valid_o(core_par_err_valid),
      .core_ras_par_err_o      (core_par_err)
  );

  hce_squeeze #(
      .CoreIndex(CoreIndex)
  ) u_squeeze (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pad_sqz_cmd_valid_i(pad_sqz_cmd_valid),
      .pad_sqz_cmd_ready_o(pad_sqz_cmd_ready),
      .pad_sqz_cmd_i      (pad_sqz_cmd),
      .core_sqz_valid_i   (sqz_core_valid),
      .core_sqz_ready_o   (sqz_core_ready),
      .core_sqz_more_o    (core_sqz_more),
      .core_sqz_keccak_i  (core_sqz_keccak),
      .core_sqz_w32_i     (core_sqz_w32),
      .core_sqz_rate_i    (core_sqz_rate),
      .core_sqz_err_i     (core_sqz_err),
      .core_sqz_state_i   (core_sqz_state),
      .core_sqz_inj_i     (core_sqz_inj),
      .sqz_core_inj_hit_o (sqz_core_inj_hit),
      .sqz_par_err_valid_o(sqz_par_err_valid),
      .sqz_par_err_o      (sqz_par_err),
      .out_valid_o        (sqz_out_valid),
      .out_ready_i        (sqz_out_ready),
      .out_o              (sqz_out),
      .sqz_pad_fb_valid_o (sqz_pad_fb_valid),
      .sqz_pad_fb_ready_i (sqz_pad_fb_ready),
      .sqz_pad_fb_o       (sqz_pad_fb),
      .sts_valid_o        (sqz_sts_valid),
      .sts_ready_i        (sqz_sts_ready),
      .sts_o              (sqz_sts),
      .sts_pos_o          (sqz_sts_pos),
      .abort_i            (abort_i),
      .idle_o             (sqz_idle),
      .key_zero_i         (key_zero_sqz_i),
      .key_zero_id_i      (key_zero_id_i),
      .key_release_o      (key_out_o),
      .key_release_id_o   (key_out_id_o)
  );

  // The framing unit's release of a job for the key store: its final squeeze command (not the
  // HMAC inner pass's feedback command) is taken; from here the framing unit no longer honours
  // key_zeroize_i for it, and the squeeze unit's notice takes over until the first output beat.
  // The key store matches both pulses to its user by the job identity.
  assign key_release_o    = pad_sqz_cmd_valid && pad_sqz_cmd_ready && !pad_sqz_cmd.feedback;
  assign key_release_id_o = pad_sqz_cmd.id;
  // Parity reports of the core and of the capture register, one per cycle, the core's first
  // (they coincide only when a core group and the capture register of another request fail
  // in the same cycle; the capture report is then not taken).
  assign ras_parity_err_o = core_parity_err || sqz_par_err_valid;

  // Combinational: the engine bridge registers it in eclk before its synchronizer.
  assign idle_o           = pad_idle && core_idle && sqz_idle && sess_idle && seq_idle;

  // ---------------------------------------------------------------------------------------------
  // Parity reports by job lane: the first report of each job lane goes with that lane's status,
  // as the source and word of an ST_STATE_PARITY status (the completion record's detail) and
  // as the report to the RAS unit with the job's identity, so that the error log record and the
  // detail carry one error word (RAS unit microarchitecture, "Error word and record"). A core
  // report waits in the lane's pending register until the lane's state is taken from the core
  // (the lane's next pass may run before the previous job's status leaves), then moves to the
  // held register, which the lane's next status takes; a report in the cycle after the take
  // (the offered state's own check) moves with it. A capture report names the squeeze unit's
  // present request, whose status is the lane's next one: it goes to the held register. An
  // ST_STATE_PARITY status with no held report takes the pending one (a pass whose state was
  // not taken). A take of a whole-core state drops lane 1's pending report (a bank report of
  // such a pass names both lanes); an abort drops the lane's pending report. A split tree job
  // is lane 0's and ends with lane 0's status, also where lane 1's part fails: from its header
  // to its status every report that names lane 1 is lane 0's (into lane 0's registers, by the
  // rules above), so that the tree's status carries the first report of either lane; lane 1
  // has no job of its own then, so its registers are emptied (a bank report of a lone lane 0
  // pass names lane 1 too and would wait there for a later lane 1 job's status).
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic          valid;
    core_par_err_t rep;
  } par_hold_t;

  par_hold_t [JOB_LANES-1:0] par_pend_q;  // report of the lane's pass, state not taken yet
  par_hold_t [JOB_LANES-1:0] par_held_q;  // report of the lane's next status
  logic      [JOB_LANES-1:0] par_take_q;  // the lane's state was taken in the last cycle
  logic                      par_take_w32_q;  // ... as SHA-224/256 halves
  logic      [JOB_LANES-1:0] par_take;
  logic      [JOB_LANES-1:0] par_core_rep;  // this cycle's core report names the lane
  logic      [JOB_LANES-1:0] par_sqz_rep;  // this cycle's capture report names the lane
  logic      [JOB_LANES-1:0] par_sts_fire;  // the lane's status leaves
  logic                      par_sts_parity;  // the leaving status is ST_STATE_PARITY
  par_hold_t                 par_sts_rep;  // the report that goes with it

  // The lanes whose state the core handed over this cycle; a whole-core state is lane 0's.
  assign par_take = core_sqz_half ? (core_sqz_valid & core_sqz_ready) :
                    {1'b0, (core_sqz_valid & core_sqz_ready) != '0};
  assign par_sts_parity = seq_sts.status == ST_STATE_PARITY;

  for (genvar l = 0; l < JOB_LANES; l++) begin : gen_par_lane
    par_hold_t par_pend_d;
    par_hold_t par_held_d;
    logic      par_drop;  // the pending report's state was taken, or the lane aborted
    logic      par_pend_sent;  // the pending report goes with a parity status
    logic      par_no_job;  // the lane has no job of its own: its registers are emptied

    // Lanes of this cycle's core report, lane 1's given to lane 0 during a split tree job.
    if (l == 0) begin : gen_rep_lane0
      assign par_core_rep[l] = core_par_err_valid &&
                               (core_par_err.lanes[0] || (seq_split_job && core_par_err.lanes[1]));
    end else begin : gen_rep_lane1
      assign par_core_rep[l] = core_par_err_valid && core_par_err.lanes[l] && !seq_split_job;
    end
    assign par_sqz_rep[l] = !core_par_err_valid && sqz_par_err_valid && sqz_par_err.lanes[l];
    assign par_sts_fire[l] = sts_valid_o && sts_ready_i && (seq_sts.lane == l[0]);
    assign par_no_job = (l == 1) && seq_split_job;
    assign par_drop = abort_i[l] || par_take_q[l] || par_no_job ||
                      ((l == 1) && par_take_q[0] && !par_take_w32_q);
    assign par_pend_sent = par_sts_fire[l] && par_sts_parity && !par_held_q[l].valid;

    always_comb begin : par_pend_next
      par_pend_d = par_pend_q[l];
      if (par_drop || par_pend_sent) begin
        par_pend_d = '0;
      end else if (par_core_rep[l] && !par_pend_q[l].valid) begin
        par_pend_d = '{valid: 1'b1, rep: core_par_err};
      end
    end

    // The status leaving in a move's cycle is the previous job's: the move is kept.
    always_comb begin : par_held_next
      par_held_d = (par_sts_fire[l] || par_no_job) ? '0 : par_held_q[l];
      if (!par_held_d.valid && !par_no_job) begin
        if (par_take_q[l] && par_pend_q[l].valid && !par_pend_sent) begin
          par_held_d = par_pend_q[l];
        end else if (par_take_q[l] && par_core_rep[l]) begin
          par_held_d = '{valid: 1'b1, rep: core_par_err};
        end else if (par_sqz_rep[l]) begin
          par_held_d = '{valid: 1'b1, rep: sqz_par_err};
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : par_lane_reg
      if (!rst_ni) begin
        par_pend_q[l] <= '0;
        par_held_q[l] <= '0;
      end else begin
        par_pend_q[l] <= par_pend_d;
        par_held_q[l] <= par_held_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : par_take_reg
    if (!rst_ni) begin
      par_take_q     <= '0;
      par_take_w32_q <= 1'b0;
    end else begin
      par_take_q     <= par_take;
      par_take_w32_q <= core_sqz_w32;
    end
  end

  always_comb begin : par_sts_report
    par_sts_rep = par_held_q[seq_sts.lane];
    if (!par_sts_rep.valid && par_sts_parity) begin
      par_sts_rep = par_pend_q[seq_sts.lane];
    end
  end

  always_comb begin : sts_par_src
    sts_o = seq_sts;
    if (par_sts_parity && par_sts_rep.valid) begin
      sts_o.err_src  = ENG_ERR_SRC_W'(par_group_src(par_grp_e'(par_sts_rep.rep.group)));
      sts_o.err_addr = ENG_ERR_ADDR_W'(par_sts_rep.rep.addr);
    end
  end

  // Only a parity status sends its report: an aborted job lane's report, and a later pass's
  // report held at an earlier job's status, are dropped unsent. A parity status that finds no
  // report (its report was such a later pass's report, was lost at the held register or lost
  // to a core report of the same cycle) is a lost event: the RAS crossing counts it in
  // OVF_COUNT.
  assign par_err_valid_o     = (par_sts_fire != '0) && par_sts_parity && par_sts_rep.valid;
  assign par_err_lost_o      = (par_sts_fire != '0) && par_sts_parity && !par_sts_rep.valid;
  assign par_err_o.id        = seq_sts.id;
  assign par_err_o.rep.group = par_sts_rep.rep.group;
  assign par_err_o.rep.lanes = {seq_sts.lane, !seq_sts.lane};  // the status's lane, one-hot
  assign par_err_o.rep.addr  = par_sts_rep.rep.addr;

endmodule

`default_nettype wire
