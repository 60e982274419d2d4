// Framing unit of one engine: padding, SP 800-185 framing, HMAC key blocks and job sequencing.
//
// Function: hce_pad_seq takes the job headers, checks them, requests keys and runs the passes;
// one hce_pad_lane per engine lane turns its message stream (and the key, the headers and the
// fed-back inner digest) into padded blocks; this module sends one core_cmd_t per pass, then
// the pass's block words, and queues one sqz_cmd_t per lane and pass. In dual-lane mode the
// words go block by block, lane 0's block first, alternating while both lanes have blocks left;
// once a lane has sent its final block only the other lane's blocks follow.
// Latency: a message byte presented on dat_i reaches pad_core_word_o 4 cycles later (input
// slice, packer, framer, output slice); one block word per cycle while the stream supplies a
// full beat per cycle.
// Handshakes: every port is valid/ready; dat_ready_o, sqz_pad_fb_ready_o, job_ready_o and all
// valids and payloads come from registers (register slices, FIFO, state registers).

`default_nettype none

module hce_pad
  import hce_pad_pkg::*;
(
  input  wire logic                        clk_i,                   // eclk
  input  wire logic                        rst_ni,                  // eclk reset, active low
  // Job headers, one per job lane (lane 0 first for a pair)
  input  wire logic                        job_valid_i,
  output logic                             job_ready_o,
  input  wire hce_pkg::eng_job_t           job_i,
  // Message streams of lane 0 and lane 1
  input  wire logic [1:0]                  dat_valid_i,
  output logic [1:0]                       dat_ready_o,
  input  wire hce_pkg::ebeat_t [1:0]       dat_i,
  // Key store: one request per OP_MAC job lane, one response per request
  output logic                             key_req_valid_o,
  input  wire logic                        key_req_ready_i,
  output hce_pkg::key_req_t                key_req_o,
  input  wire logic                        key_rsp_valid_i,
  input  wire hce_pkg::key_rsp_t           key_rsp_i,
  input  wire logic                        key_zeroize_i,           // end the running MAC job
  // Core: one command per pass, then the pass's block words
  output logic                             pad_core_cmd_valid_o,
  input  wire logic                        pad_core_cmd_ready_i,
  output hce_pkg::core_cmd_t               pad_core_cmd_o,
  output logic                             pad_core_word_valid_o,
  input  wire logic                        pad_core_word_ready_i,
  output hce_pkg::blk_word_t               pad_core_word_o,
  // Squeeze unit: one command per lane and pass, in pass order
  output logic                             pad_sqz_cmd_valid_o,
  input  wire logic                        pad_sqz_cmd_ready_i,
  output hce_pkg::sqz_cmd_t                pad_sqz_cmd_o,
  // Inner digest fed back by the squeeze unit (HMAC outer pass)
  input  wire logic                        sqz_pad_fb_valid_i,
  output logic                             sqz_pad_fb_ready_o,
  input  wire hce_pkg::ebeat_t             sqz_pad_fb_i,
  // Control
  input  wire logic                        abort_i,                 // end the running jobs
  output logic                             idle_o                   // no job, no byte held
);

  localparam int unsigned NLANES   = 2;
  localparam int unsigned BEAT_W   = $bits(hce_pkg::ebeat_t);
  localparam int unsigned WORD_W   = $bits(hce_pkg::blk_word_t);
  localparam int unsigned SQZ_W    = $bits(hce_pkg::sqz_cmd_t);
  localparam int unsigned SQZ_DEPTH = 2;

  // Input slices to the lanes
  logic [NLANES-1:0]            in_ln_valid;
  logic [NLANES-1:0]            in_ln_ready;
  hce_pkg::ebeat_t [NLANES-1:0] in_ln_beat;
  logic                         fb_ln_valid;
  logic                         fb_ln_ready;
  hce_pkg::ebeat_t              fb_ln_beat;

  // Sequencer to lanes
  logic                         sq_job_start;
  logic                         sq_pass_start;
  lane_cfg_t [NLANES-1:0]       sq_cfg;
  logic [NLANES-1:0]            sq_err_set;
  hce_pkg::status_e [NLANES-1:0] sq_err_code;
  logic [hce_pkg::KEY_W-1:0]    sq_key;
  logic [hce_pkg::KEY_LEN_W-1:0] sq_key_len;
  logic [39:0]                  sq_khdr;
  logic [CNT_W-1:0]             sq_khdr_cnt;
  logic                         sq_fb_pending;
  logic                         sq_cmd_sent;
  logic                         sq_dual;
  logic                         sq_idle;
  logic                         sq_sqz_valid;
  logic                         sq_sqz_ready;
  hce_pkg::sqz_cmd_t            sq_sqz;

  // Lanes to sequencer and multiplexer
  hce_pkg::status_e [NLANES-1:0] ln_status;
  logic [NLANES-1:0]            ln_pass_done;
  logic [NLANES-1:0]            ln_strm_last;
  logic [NLANES-1:0]            ln_idle;
  logic [NLANES-1:0]            ln_fb_last;
  logic [NLANES-1:0]            ln_out_valid;
  logic [NLANES-1:0]            ln_out_ready;
  logic [NLANES-1:0][63:0]      ln_out_data;
  logic [NLANES-1:0]            ln_out_blk_last;
  logic [NLANES-1:0]            ln_out_msg_last;
  logic [NLANES-1:0]            ln_fb_ready;

  // Word multiplexer
  logic                         mx_lane_q;       // lane whose block is being sent
  logic                         mx_lane_d;
  logic [NLANES-1:0]            mx_fin_q;        // lane has sent its final block
  logic [NLANES-1:0]            mx_fin_d;
  logic                         mx_valid;
  logic                         mx_ready;
  logic                         mx_fire;
  hce_pkg::blk_word_t           mx_word;
  logic                         os_valid;        // output slice holds a word

  logic [$clog2(SQZ_DEPTH+1)-1:0] sqz_level;
  logic [NLANES-1:0]            in_slice_ready;

  // ---------------------------------------------------------------------------------------------
  // Input register slices: message streams and inner digest
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_in_slice
    hce_reg_slice #(
      .Width (BEAT_W)
    ) u_dat_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (dat_valid_i[l]),
      .in_ready_o  (in_slice_ready[l]),
      .in_data_i   (dat_i[l]),
      .out_valid_o (in_ln_valid[l]),
      .out_ready_i (in_ln_ready[l]),
      .out_data_o  (in_ln_beat[l])
    );
  end : gen_in_slice
  assign dat_ready_o = in_slice_ready;

  hce_reg_slice #(
    .Width (BEAT_W)
  ) u_fb_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (sqz_pad_fb_valid_i),
    .in_ready_o  (sqz_pad_fb_ready_o),
    .in_data_i   (sqz_pad_fb_i),
    .out_valid_o (fb_ln_valid),
    .out_ready_i (fb_ln_ready),
    .out_data_o  (fb_ln_beat)
  );
  assign fb_ln_ready = ln_fb_ready[0];

  // ---------------------------------------------------------------------------------------------
  // Job sequencer
  // ---------------------------------------------------------------------------------------------
  hce_pad_seq u_seq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job_i),
    .key_req_valid_o  (key_req_valid_o),
    .key_req_ready_i  (key_req_ready_i),
    .key_req_o        (key_req_o),
    .key_rsp_valid_i  (key_rsp_valid_i),
    .key_rsp_i        (key_rsp_i),
    .key_zeroize_i    (key_zeroize_i),
    .abort_i          (abort_i),
    .core_cmd_valid_o (pad_core_cmd_valid_o),
    .core_cmd_ready_i (pad_core_cmd_ready_i),
    .core_cmd_o       (pad_core_cmd_o),
    .cmd_sent_o       (sq_cmd_sent),
    .dual_o           (sq_dual),
    .sqz_valid_o      (sq_sqz_valid),
    .sqz_ready_i      (sq_sqz_ready),
    .sqz_o            (sq_sqz),
    .job_start_o      (sq_job_start),
    .pass_start_o     (sq_pass_start),
    .cfg_o            (sq_cfg),
    .err_set_o        (sq_err_set),
    .err_code_o       (sq_err_code),
    .key_o            (sq_key),
    .key_len_o        (sq_key_len),
    .khdr_o           (sq_khdr),
    .khdr_cnt_o       (sq_khdr_cnt),
    .fb_pending_o     (sq_fb_pending),
    .fb_last_i        (ln_fb_last[0]),
    .status_i         (ln_status),
    .pass_done_i      (ln_pass_done),
    .strm_last_i      (ln_strm_last),
    .idle_o           (sq_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Lanes. Only lane 0 runs MAC jobs, so only lane 0 sees the inner digest.
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_lane
    hce_pad_lane u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (sq_job_start && ((l == 0) || sq_dual)),
      .pass_start_i   (sq_pass_start && ((l == 0) || sq_dual)),
      .cfg_i          (sq_cfg[l]),
      .err_set_i      (sq_err_set[l] && ((l == 0) || sq_dual)),
      .err_code_i     (sq_err_code[l]),
      .key_i          (sq_key),
      .key_len_i      (sq_key_len),
      .khdr_i         (sq_khdr),
      .khdr_cnt_i     (sq_khdr_cnt),
      .fb_pending_i   ((l == 0) && sq_fb_pending),
      .fb_last_o      (ln_fb_last[l]),
      .status_o       (ln_status[l]),
      .pass_done_o    (ln_pass_done[l]),
      .strm_last_o    (ln_strm_last[l]),
      .idle_o         (ln_idle[l]),
      .dat_valid_i    (in_ln_valid[l]),
      .dat_ready_o    (in_ln_ready[l]),
      .dat_i          (in_ln_beat[l]),
      .fb_valid_i     ((l == 0) && fb_ln_valid),
      .fb_ready_o     (ln_fb_ready[l]),
      .fb_i           (fb_ln_beat),
      .out_valid_o    (ln_out_valid[l]),
      .out_ready_i    (ln_out_ready[l]),
      .out_data_o     (ln_out_data[l]),
      .out_blk_last_o (ln_out_blk_last[l]),
      .out_msg_last_o (ln_out_msg_last[l])
    );
  end : gen_lane

  // ---------------------------------------------------------------------------------------------
  // Word multiplexer: words leave only after the pass's core command; in dual-lane mode the
  // lanes alternate block by block while both have blocks left.
  // ---------------------------------------------------------------------------------------------
  assign mx_valid = sq_cmd_sent && ln_out_valid[mx_lane_q];
  assign mx_fire  = mx_valid && mx_ready;
  always_comb begin
    for (int l = 0; l < NLANES; l++) begin
      ln_out_ready[l] = sq_cmd_sent && mx_ready && (mx_lane_q == 1'(l));
    end
  end

  always_comb begin
    mx_word          = '0;
    mx_word.data     = ln_out_data[mx_lane_q];
    mx_word.lane     = mx_lane_q;
    mx_word.blk_last = ln_out_blk_last[mx_lane_q];
    mx_word.msg_last = ln_out_msg_last[mx_lane_q];
  end

  always_comb begin
    mx_lane_d = mx_lane_q;
    mx_fin_d  = mx_fin_q;
    if (sq_pass_start) begin
      mx_lane_d = 1'b0;
      mx_fin_d  = '0;
    end else if (mx_fire && mx_word.blk_last) begin
      if (mx_word.msg_last) begin
        mx_fin_d[mx_lane_q] = 1'b1;
      end
      if (sq_dual && !mx_fin_q[!mx_lane_q]) begin
        mx_lane_d = !mx_lane_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mx_lane_q <= 1'b0;
      mx_fin_q  <= '0;
    end else begin
      mx_lane_q <= mx_lane_d;
      mx_fin_q  <= mx_fin_d;
    end
  end

  hce_reg_slice #(
    .Width (WORD_W)
  ) u_word_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (mx_valid),
    .in_ready_o  (mx_ready),
    .in_data_i   (mx_word),
    .out_valid_o (os_valid),
    .out_ready_i (pad_core_word_ready_i),
    .out_data_o  (pad_core_word_o)
  );
  assign pad_core_word_valid_o = os_valid;

  // ---------------------------------------------------------------------------------------------
  // Squeeze commands
  // ---------------------------------------------------------------------------------------------
  hce_fifo_sync #(
    .Width (SQZ_W),
    .Depth (SQZ_DEPTH)
  ) u_sqz_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (1'b0),
    .wr_valid_i (sq_sqz_valid),
    .wr_ready_o (sq_sqz_ready),
    .wr_data_i  (sq_sqz),
    .rd_valid_o (pad_sqz_cmd_valid_o),
    .rd_ready_i (pad_sqz_cmd_ready_i),
    .rd_data_o  (pad_sqz_cmd_o),
    .level_o    (sqz_level)
  );

  // Idle: no job, nothing held in a lane, a slice or the command FIFO.
  assign idle_o = sq_idle && (&ln_idle) && !(|in_ln_valid) && !fb_ln_valid && !os_valid &&
                  (sqz_level == '0);

endmodule

`default_nettype wire
