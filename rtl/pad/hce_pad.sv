// Framing unit of one engine: padding, SP 800-185 framing, HMAC key blocks and job sequencing.
//
// Function: hce_pad_seq takes the job headers, checks them, requests keys and runs each lane's
// jobs and passes; one hce_pad_lane per engine lane turns its message stream (and the key, the
// headers and the fed-back inner digest) into padded blocks; this module sends the passes'
// core commands, then their block words, and one sqz_cmd_t per lane and pass. Each lane's words
// wait in its own output buffer and go whenever the core's registered ready of that lane is high
// (core_pad_word_rdy_i), so neither lane's words wait behind the other's. abort_i[l] ends lane
// l's job with ST_ABORTED: when no other lane has a job or a word in its output buffer it
// flushes the lanes and the buffers in its cycle (the core and the squeeze unit flush in the
// same cycle); otherwise lane l and its buffer alone are cleared, as soon as its offered word
// is not held at a full buffer, the core dropping lane l's words until then. qabort_i[q] ends
// queue q's jobs here only (hce_pad_seq): their passes are cut short, core and squeeze unit go
// on. Latency: a message byte presented on dat_i reaches pad_core_word_o 2 cycles later (chunk
// and holding registers; the framer and the empty output buffer pass it through); one block
// word per cycle while the stream supplies 8 bytes per cycle, at any byte alignment.
// Handshakes: valid/ready on every port; a word of lane l is offered only while
// core_pad_word_rdy_i[l] (a core register; the word is then always taken), so the word valid and
// the lane choice depend on registers only; commands, job_ready_o and sqz_pad_fb_ready_o come
// from registers; dat_ready_o never depends on the core (output buffers' not-full flags).

`default_nettype none

module hce_pad
  import hce_pad_pkg::*;
  import hce_pkg::MAX_QUEUES;
#(
    parameter bit LaneJobs = 1'b1  // a lane starts its next job beside the other lane's job
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Job headers, one per job lane (lane 0 first for a pair)
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::eng_job_t job_i,
    // Message streams of lane 0 and lane 1
    input wire logic [1:0] dat_valid_i,
    output logic [1:0] dat_ready_o,
    input wire hce_pkg::ebeat_t [1:0] dat_i,
    // Key store: one request per OP_MAC job lane, one response per request
    output logic key_req_valid_o,
    input wire logic key_req_ready_i,
    output hce_pkg::key_req_t key_req_o,
    input wire logic key_rsp_valid_i,
    input wire hce_pkg::key_rsp_t key_rsp_i,
    input wire logic key_zeroize_i,  // end the running MAC job
    // Core: one command per pass, then the pass's block words
    output logic pad_core_cmd_valid_o,
    input wire logic pad_core_cmd_ready_i,
    output hce_pkg::core_cmd_t pad_core_cmd_o,
    output logic pad_core_word_valid_o,
    input wire logic pad_core_word_ready_i,
    output hce_pkg::blk_word_t pad_core_word_o,
    input wire logic [1:0] core_pad_word_rdy_i,  // a word of lane l is taken now (register)
    // Squeeze unit: one command per lane and pass, in pass order
    output logic pad_sqz_cmd_valid_o,
    input wire logic pad_sqz_cmd_ready_i,
    output hce_pkg::sqz_cmd_t pad_sqz_cmd_o,
    // Inner digest fed back by the squeeze unit (HMAC outer pass)
    input wire logic sqz_pad_fb_valid_i,
    output logic sqz_pad_fb_ready_o,
    input wire hce_pkg::ebeat_t sqz_pad_fb_i,
    // Control
    input wire logic [1:0] abort_i,  // end lane l's job
    input wire logic [MAX_QUEUES-1:0] qabort_i,  // end queue q's jobs
    output logic idle_o,  // no job, no byte held
    // Session control (hce_pad_sess): the part's pass control, lane 0's tail words and status
    input wire sess_cfg_t sess_i,  // with a session header
    input wire logic sess_ecc_i,  // end lane 0: ST_ECC_CTX
    output hce_pkg::status_e sess_status_o,  // lane 0 status
    output logic pad_ctx_tail_valid_o,  // tail word (always taken)
    output hce_pkg::ebeat_t pad_ctx_tail_o
);

  localparam int unsigned NLANES = 2;
  localparam int unsigned BEAT_W = $bits(hce_pkg::ebeat_t);
  localparam int unsigned BLKWORD_W = $bits(hce_pkg::blk_word_t);
  localparam int unsigned OUT_DEPTH = 2;  // output buffer words: one word per cycle
  // SHA-2 word count chunks of each lane's framer (29 bits each above 6 low bits). Lane 0 runs
  // sessions, whose length base makes the whole 122-bit count (FIPS 180-4 section 5.1.2).
  // Lane 1 runs only one-shot SHA-224/256 jobs of a dual pair, no session and no HMAC key
  // block: its passes have fewer than 2^LEN_W bytes, under 2^(LEN_W-3) + 1 words, which one
  // chunk holds (35 bits).
  localparam int unsigned LANE0_CNT_CHUNKS = 4;
  localparam int unsigned LANE1_CNT_CHUNKS = 1;

  // Input slices to the lanes
  logic [NLANES-1:0] in_ln_valid;
  logic [NLANES-1:0] in_ln_ready;
  hce_pkg::ebeat_t [NLANES-1:0] in_ln_beat;
  logic fb_ln_valid;
  logic fb_ln_ready;
  hce_pkg::ebeat_t fb_ln_beat;

  // Sequencer to lanes
  logic [NLANES-1:0] sq_job_start;
  logic [NLANES-1:0] sq_pass_start;
  logic [NLANES-1:0] sq_job_run;
  lane_cfg_t [NLANES-1:0] sq_cfg;
  logic [NLANES-1:0] sq_err_set;
  hce_pkg::status_e [NLANES-1:0] sq_err_code;
  logic [KEY_W-1:0] sq_key;
  logic [KEY_LEN_W-1:0] sq_key_len;
  logic [KHDR_W-1:0] sq_khdr;
  logic [CNT_W-1:0] sq_khdr_cnt;
  logic sq_fb_pending;
  logic [NLANES-1:0] sq_cmd_sent;  // the lane's pass command was taken: its words may leave
  logic [NLANES-1:0] sq_lanes;  // lanes running a job
  logic [NLANES-1:0] sq_aborted;  // lanes whose job is aborted
  logic sq_idle;
  logic [NLANES-1:0] ab_alive;  // lanes running a job not aborted before this cycle
  logic ab_full;  // this cycle's abort leaves no lane with work: flush everything
  logic [NLANES-1:0] ab_pend_q;  // lane abort waiting for its held word to be taken
  logic [NLANES-1:0] ab_pend_d;
  logic [NLANES-1:0] ln_kill;  // clear the lane now

  // Lanes to sequencer and multiplexer
  hce_pkg::status_e [NLANES-1:0] ln_status;
  logic [NLANES-1:0] ln_pass_done;
  logic [NLANES-1:0] ln_strm_last;
  logic [NLANES-1:0] ln_idle;
  logic [NLANES-1:0] ln_fb_last;
  logic [NLANES-1:0] ln_fb_ready;
  logic [NLANES-1:0] ln_out_valid;
  logic [NLANES-1:0] ln_out_ready;
  logic [NLANES-1:0] ln_out_hold;  // the lane's word waits at the full output buffer
  logic [NLANES-1:0][WORD_W-1:0] ln_out_data;
  logic [NLANES-1:0] ln_out_blk_last;
  logic [NLANES-1:0] ln_out_msg_last;

  // Per-lane output buffers and the lane choice
  logic [NLANES-1:0] ln_push_valid;  // the lane offers a word to its output buffer
  logic [NLANES-1:0] ob_wr_ready;  // the lane's output buffer has room
  logic [NLANES-1:0] ob_head_valid;  // the lane has a word for the core (buffer or bypass)
  hce_pkg::blk_word_t [NLANES-1:0] ob_in_word;  // the lane's word into its buffer
  hce_pkg::blk_word_t [NLANES-1:0] ob_head;  // the lane's oldest word
  logic [NLANES-1:0][$clog2(OUT_DEPTH+1)-1:0] ob_lane_level;  // words held per lane
  logic [NLANES-1:0] ob_can;  // the lane's oldest word is taken if offered
  logic [NLANES-1:0] ob_take;  // the lane's oldest word goes to the core in this cycle
  logic ob_last_q;  // lane whose word went last
  logic ob_sel;  // lane offered in this cycle

  // ---------------------------------------------------------------------------------------------
  // Message streams (no slice) and the inner digest's register slice
  // ---------------------------------------------------------------------------------------------
  // The lanes take the streams straight from the ports (the bridge's FIFO outputs are
  // registered): a beat is split into chunks in the cycle it is presented, and dat_ready_o
  // is the lane's pop.
  assign in_ln_valid = dat_valid_i;
  assign in_ln_beat  = dat_i;
  assign dat_ready_o = in_ln_ready;

  hce_reg_slice #(
      .Width(BEAT_W)
  ) u_fb_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sqz_pad_fb_valid_i),
      .in_ready_o (sqz_pad_fb_ready_o),
      .in_data_i  (sqz_pad_fb_i),
      .out_valid_o(fb_ln_valid),
      .out_ready_i(fb_ln_ready),
      .out_data_o (fb_ln_beat)
  );
  assign fb_ln_ready = ln_fb_ready[0];

  // ---------------------------------------------------------------------------------------------
  // Job sequencer
  // ---------------------------------------------------------------------------------------------
  hce_pad_seq #(
      .LaneJobs(LaneJobs)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .key_req_valid_o (key_req_valid_o),
      .key_req_ready_i (key_req_ready_i),
      .key_req_o       (key_req_o),
      .key_rsp_valid_i (key_rsp_valid_i),
      .key_rsp_i       (key_rsp_i),
      .key_zeroize_i   (key_zeroize_i),
      .abort_i         (abort_i),
      .qabort_i        (qabort_i),
      .core_cmd_valid_o(pad_core_cmd_valid_o),
      .core_cmd_ready_i(pad_core_cmd_ready_i),
      .core_cmd_o      (pad_core_cmd_o),
      .cmd_sent_o      (sq_cmd_sent),
      .lanes_o         (sq_lanes),
      .aborted_o       (sq_aborted),
      .sqz_valid_o     (pad_sqz_cmd_valid_o),
      .sqz_ready_i     (pad_sqz_cmd_ready_i),
      .sqz_o           (pad_sqz_cmd_o),
      .job_start_o     (sq_job_start),
      .pass_start_o    (sq_pass_start),
      .job_run_o       (sq_job_run),
      .cfg_o           (sq_cfg),
      .err_set_o       (sq_err_set),
      .err_code_o      (sq_err_code),
      .key_o           (sq_key),
      .key_len_o       (sq_key_len),
      .khdr_o          (sq_khdr),
      .khdr_cnt_o      (sq_khdr_cnt),
      .fb_pending_o    (sq_fb_pending),
      .fb_last_i       (ln_fb_last[0]),
      .status_i        (ln_status),
      .pass_done_i     (ln_pass_done),
      .strm_last_i     (ln_strm_last),
      .idle_o          (sq_idle),
      .sess_i          (sess_i),
      .sess_ecc_i      (sess_ecc_i),
      .sess_status_o   (sess_status_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Lanes. Lane 1 runs only dual-lane jobs; only lane 0 runs MAC jobs, so only lane 0 sees the
  // inner digest.
  // ---------------------------------------------------------------------------------------------
  // Lane aborts. An abort that leaves no lane alive and no word of another lane in the output
  // buffers flushes the whole unit at once. A lane abort that leaves the other lane's work clears
  // the lane and its output buffer in the first cycle its word is not held at a full output
  // buffer (clearing it then would withdraw a word from the buffer's write port); the core drops
  // the lane's words until then.
  assign ab_alive = sq_lanes & ~sq_aborted;

  always_comb begin
    ab_full = ((abort_i & ab_alive) != '0) && ((ab_alive & ~abort_i) == '0);
    for (int unsigned l = 0; l < NLANES; l++) begin
      if (!abort_i[l] && (ob_lane_level[l] != '0)) begin
        ab_full = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      ln_kill[l]   = sq_job_run[l] && (abort_i[l] || ab_pend_q[l]) && (ab_full || !ln_out_hold[l]);
      ab_pend_d[l] = sq_job_run[l] && (abort_i[l] || ab_pend_q[l]) && !ln_kill[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_pend_q <= '0;
    end else begin
      ab_pend_q <= ab_pend_d;
    end
  end

  // Tail words of a session pass (lane 0 only: sessions never pair).
  logic [NLANES-1:0]             ln_tail_valid;
  logic [NLANES-1:0][WORD_W-1:0] ln_tail_data;
  logic [NLANES-1:0][ CNT_W-1:0] ln_tail_cnt;

  for (genvar l = 0; l < NLANES; l++) begin : gen_lane
    hce_pad_lane #(
        .CountChunks((l == 0) ? LANE0_CNT_CHUNKS : LANE1_CNT_CHUNKS)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .job_start_i   (sq_job_start[l]),
        .pass_start_i  (sq_pass_start[l]),
        .kill_i        (ln_kill[l]),
        .cfg_i         (sq_cfg[l]),
        .err_set_i     (sq_err_set[l] && sq_lanes[l]),
        .err_code_i    (sq_err_code[l]),
        .key_i         (sq_key),
        .key_len_i     (sq_key_len),
        .khdr_i        (sq_khdr),
        .khdr_cnt_i    (sq_khdr_cnt),
        .fb_pending_i  ((l == 0) && sq_fb_pending),
        .fb_last_o     (ln_fb_last[l]),
        .status_o      (ln_status[l]),
        .pass_done_o   (ln_pass_done[l]),
        .strm_last_o   (ln_strm_last[l]),
        .idle_o        (ln_idle[l]),
        .dat_valid_i   (in_ln_valid[l]),
        .dat_ready_o   (in_ln_ready[l]),
        .dat_i         (in_ln_beat[l]),
        .fb_valid_i    ((l == 0) && fb_ln_valid),
        .fb_ready_o    (ln_fb_ready[l]),
        .fb_i          (fb_ln_beat),
        .out_valid_o   (ln_out_valid[l]),
        .out_ready_i   (ln_out_ready[l]),
        .out_hold_i    (ln_out_hold[l]),
        .out_data_o    (ln_out_data[l]),
        .out_blk_last_o(ln_out_blk_last[l]),
        .out_msg_last_o(ln_out_msg_last[l]),
        .tail_valid_o  (ln_tail_valid[l]),
        .tail_data_o   (ln_tail_data[l]),
        .tail_cnt_o    (ln_tail_cnt[l])
    );
  end : gen_lane

  // Sessions run in lane 0: its tail words go to the save buffer.
  always_comb begin : tail_out
    pad_ctx_tail_valid_o = ln_tail_valid[0];
    pad_ctx_tail_o       = '0;
    pad_ctx_tail_o.data  = ln_tail_data[0];
    pad_ctx_tail_o.keep  = ln_tail_cnt[0];
  end

  logic unused_tail;

  assign unused_tail = ^{ln_tail_valid[1], ln_tail_data[1], ln_tail_cnt[1]};

  // Lane 1 never sees the inner digest: its feedback outputs have no user.
  logic unused_ln1_fb;
  assign unused_ln1_fb = ^{ln_fb_last[1], ln_fb_ready[1]};

  // ---------------------------------------------------------------------------------------------
  // Word output: one two-word fall-through buffer per lane, and a lane choice by the core's word
  // ready of each lane. A lane's words leave only after its pass's core command was taken; the
  // core fills one half of its block buffer per lane, so each lane's words flow into its own
  // half whatever the other lane's half holds. A lane's word is offered to the core only in a
  // cycle where the core's ready of that lane (core_pad_word_rdy_i, a register decided by the
  // core a cycle ahead) is high, so an offered word is always taken and no path runs from the
  // core's word take back into this valid; when both lanes can go, the lane that did not go
  // last goes.
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      ln_push_valid[l]       = sq_cmd_sent[l] && ln_out_valid[l];
      ln_out_ready[l]        = sq_cmd_sent[l] && ob_wr_ready[l];
      // A word offered to a full buffer must stay until taken (the buffer's write port is
      // valid/ready): the lane holds off its error cut while this is high.
      ln_out_hold[l]         = ln_push_valid[l] && !ob_wr_ready[l];
      ob_in_word[l]          = '0;
      ob_in_word[l].data     = ln_out_data[l];
      ob_in_word[l].lane     = 1'(l);
      ob_in_word[l].blk_last = ln_out_blk_last[l];
      ob_in_word[l].msg_last = ln_out_msg_last[l];
    end
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_out_buf
    hce_fifo_sync #(
        .Width      (BLKWORD_W),
        .Depth      (OUT_DEPTH),
        .FallThrough(1'b1)
    ) u_out_buf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (ab_full || ln_kill[l]),
        .wr_valid_i(ln_push_valid[l]),
        .wr_ready_o(ob_wr_ready[l]),
        .wr_data_i (ob_in_word[l]),
        .rd_valid_o(ob_head_valid[l]),
        .rd_ready_i(ob_take[l]),
        .rd_data_o (ob_head[l]),
        .level_o   (ob_lane_level[l])
    );
  end : gen_out_buf

  // Lane choice: a lane whose word the core takes now; both: the one that did not go last. The
  // buffer pops on the port's own handshake, which equals the lane ready of the offered word
  // (hce_pad_chk asserts it), so a word is never lost even where the two would differ.
  assign ob_can = ob_head_valid & core_pad_word_rdy_i;
  assign ob_sel = (ob_can == 2'b11) ? !ob_last_q : ob_can[1];
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      ob_take[l] = ob_can[l] && (ob_sel == 1'(l)) && pad_core_word_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_last_q <= 1'b0;
    end else if (ob_can != '0) begin
      ob_last_q <= ob_sel;
    end
  end

  assign pad_core_word_valid_o = ob_can != '0;
  assign pad_core_word_o = ob_head[ob_sel];

  // Idle: no job, nothing held in a lane, the feedback slice or the output buffer.
  assign idle_o = sq_idle && (&ln_idle) && !fb_ln_valid && (ob_lane_level == '0) &&
                  (ab_pend_q == '0);

endmodule

`default_nettype wire
