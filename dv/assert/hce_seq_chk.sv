// Protocol checker of the chain sequencer's step control (hce_seq_ctl), bound to every
// instance.
//
// Function: valid/ready rules (hce_hs_chk) on the header, core command, one-cycle block,
// midstate, output and status ports (the command, block and midstate ports exempt in an abort
// cycle, which withdraws them). At most one image operation (stream write, finalize, patch) and
// at most one value register operation (shift, capture) per cycle. Per job: one status after
// one header, no second header before it (a split tree's lane 1 part ends idle, without a
// status); a midstate only in a pass started from the
// midstate; output beats of 1 to 8 bytes, the last one marked, and a successful status's
// out_bytes equal to the bytes sent since the header; no output at all before a failing status;
// job lane 1's jobs SHA-256 only.
// Written from the port comments of hce_seq_ctl and the programming model. Input-only; bound by
// dv/assert/hce_seq_bind.sv. Latency and handshakes: none.

`default_nettype none

module hce_seq_chk (
    input wire logic               clk_i,        // eclk
    input wire logic               rst_ni,       // eclk reset, active low
    input wire logic               job_valid_i,  // header valid
    input wire logic               job_ready_o,  // header ready
    input wire hce_pkg::eng_job_t  job_i,        // header
    input wire logic               cmd_valid_o,  // pass command valid
    input wire logic               cmd_ready_i,  // pass command ready
    input wire hce_pkg::core_cmd_t cmd_o,        // pass command
    input wire logic               blk_valid_o,  // block load valid
    input wire logic               blk_ready_i,  // block load ready
    input wire hce_pkg::core_blk_t blk_o,        // block load
    input wire logic               mid_valid_o,  // midstate word valid
    input wire logic               mid_ready_i,  // midstate word ready
    input wire hce_pkg::core_mid_t mid_o,        // midstate, whole
    input wire logic               out_valid_o,  // output beat valid
    input wire logic               out_ready_i,  // output beat ready
    input wire hce_pkg::ebeat_t    out_o,        // output beat
    input wire logic               sts_valid_o,  // status valid
    input wire logic               sts_ready_i,  // status ready
    input wire hce_pkg::eng_sts_t  sts_o,        // status
    input wire logic               img_wr_o,     // image stream write
    input wire logic               img_fin_o,    // image finalize
    input wire logic               img_patch_o,  // image patch
    input wire logic               val_shift_o,  // value register shift
    input wire logic               val_cap_o,    // value register capture
    input wire logic               abort_i,      // abort pulse
    input wire logic               part_i,       // a split tree's lane 1: ends idle, no status
    input wire logic               lane1_i       // the step control of job lane 1
);

  import hce_pkg::*;

  // No property is checked until rst_ni has been low once (random initial state). This flag is
  // testbench state, the only one here with an initial value.
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_rst_n;
  logic hs_rst_n;  // the ports an abort may withdraw

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign chk_rst_n = rst_ni && reset_seen;
  assign hs_rst_n  = chk_rst_n && !abort_i;

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width($bits(eng_job_t))
  ) u_job_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(job_valid_i),
      .ready_i(job_ready_o),
      .data_i (job_i)
  );

  hce_hs_chk #(
      .Width($bits(core_cmd_t))
  ) u_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(cmd_valid_o),
      .ready_i(cmd_ready_i),
      .data_i (cmd_o)
  );

  hce_hs_chk #(
      .Width($bits(core_blk_t))
  ) u_blk_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(blk_valid_o),
      .ready_i(blk_ready_i),
      .data_i (blk_o)
  );

  hce_hs_chk #(
      .Width($bits(hce_pkg::core_mid_t))
  ) u_mid_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(mid_valid_o),
      .ready_i(mid_ready_i),
      .data_i (mid_o)
  );

  hce_hs_chk #(
      .Width($bits(ebeat_t))
  ) u_out_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(out_valid_o),
      .ready_i(out_ready_i),
      .data_i (out_o)
  );

  hce_hs_chk #(
      .Width($bits(eng_sts_t))
  ) u_sts_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(sts_valid_o),
      .ready_i(sts_ready_i),
      .data_i (sts_o)
  );

  hce_onehot_chk #(
      .N(3)
  ) u_img_op_chk (
      .clk_i (clk_i),
      .rst_ni(chk_rst_n),
      .sel_i ({img_wr_o, img_fin_o, img_patch_o})
  );

  hce_onehot_chk #(
      .N(2)
  ) u_val_op_chk (
      .clk_i (clk_i),
      .rst_ni(chk_rst_n),
      .sel_i ({val_shift_o, val_cap_o})
  );

  // -----------------------------------------------------------------------------------------
  // Bookkeeping: a job is open from its header to its status; output bytes sent in it; the
  // start of the running pass.
  // -----------------------------------------------------------------------------------------
  logic                   open_q;
  logic       [LEN_W-1:0] sent_q;
  core_init_e             init_q;
  logic                   job_fire;
  logic                   sts_fire;
  logic                   out_fire;

  assign job_fire = job_valid_i && job_ready_o;
  assign sts_fire = sts_valid_o && sts_ready_i;
  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge chk_rst_n) begin
    if (!chk_rst_n) begin
      open_q <= 1'b0;
      sent_q <= '0;
      init_q <= CINIT_IV;
    end else begin
      if (job_fire) begin
        open_q <= 1'b1;
        sent_q <= '0;
      end else if (sts_fire || (part_i && job_ready_o)) begin
        open_q <= 1'b0;
      end
      if (out_fire) begin
        sent_q <= sent_q + LEN_W'(out_o.keep);
      end
      if (cmd_valid_o && cmd_ready_i) begin
        init_q <= cmd_o.init;
      end
    end
  end

  property p_one_job;
    @(posedge clk_i) disable iff (!chk_rst_n) open_q |-> !job_fire;
  endproperty

  property p_sts_in_job;
    @(posedge clk_i) disable iff (!chk_rst_n) sts_valid_o |-> open_q;
  endproperty

  property p_out_in_job;
    @(posedge clk_i) disable iff (!chk_rst_n) out_valid_o |-> open_q;
  endproperty

  property p_out_keep;
    @(posedge clk_i) disable iff (!chk_rst_n)
        out_valid_o |-> (out_o.keep >= EKEEP_CNT_W'(1)) && (out_o.keep <= EKEEP_CNT_W'(EBEAT_BYTES))
        && (out_o.last || (out_o.keep == EKEEP_CNT_W'(EBEAT_BYTES)));
  endproperty

  property p_ok_bytes;
    @(posedge clk_i) disable iff (!chk_rst_n)
        sts_valid_o && (sts_o.status == ST_OK) |-> (sts_o.out_bytes == sent_q);
  endproperty

  property p_fail_silent;
    @(posedge clk_i) disable iff (!chk_rst_n)
        sts_valid_o && (sts_o.status != ST_OK) |-> (sent_q == '0) && (sts_o.out_bytes == '0);
  endproperty

  property p_mid_in_mid_pass;
    @(posedge clk_i) disable iff (!chk_rst_n) mid_valid_o |-> (init_q == CINIT_MIDSTATE);
  endproperty

  // Job lane 1's image share, value register and pairing hold SHA-256 words only.
  property p_lane1_sha256;
    @(posedge clk_i) disable iff (!chk_rst_n) job_fire && lane1_i |-> (job_i.mode == MODE_SHA256);
  endproperty

  a_lane1_sha256 :
  assert property (p_lane1_sha256)
  else $error("hce_seq_chk: a job of mode %0h in job lane 1 (SHA-256 only)", job_i.mode);
  a_one_job :
  assert property (p_one_job)
  else $error("hce_seq_chk: a second chain job header before the first job's status");
  a_sts_in_job :
  assert property (p_sts_in_job)
  else $error("hce_seq_chk: a status without an open job");
  a_out_in_job :
  assert property (p_out_in_job)
  else $error("hce_seq_chk: an output beat without an open job");
  a_out_keep :
  assert property (p_out_keep)
  else $error("hce_seq_chk: output beat keep %0d last %0b", out_o.keep, out_o.last);
  a_ok_bytes :
  assert property (p_ok_bytes)
  else $error("hce_seq_chk: out_bytes %0d, %0d bytes sent", sts_o.out_bytes, sent_q);
  a_fail_silent :
  assert property (p_fail_silent)
  else $error("hce_seq_chk: failing status %0h after %0d output bytes", sts_o.status, sent_q);
  a_mid_in_mid_pass :
  assert property (p_mid_in_mid_pass)
  else $error("hce_seq_chk: a midstate word in a pass not started from the midstate");

  c_abort_in_job :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n) open_q && abort_i);
  c_fail_status :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n) sts_valid_o && (sts_o.status != ST_OK));

endmodule

`default_nettype wire
