// Checker of an engine bridge's ports on both clock sides.
//
// Function: valid/ready rules (hce_hs_chk) on the aclk side (job headers in, each lane's read
// error record out, engine output beats and statuses out) and on the eclk side (job headers
// and each lane's engine beats out, engine output beats and statuses in); every engine beat of
// lane l carries lane l; each lane's abort is a one-cycle pulse on the engine side.
// Written from the port comments of hce_eng_bridge and the architecture specification, "Engine
// job interface and dual-lane pairing". Input-only; bound by dv/assert/hce_disp_bind.sv.
// Latency, handshakes: none.

`default_nettype none

module hce_disp_bridge_chk (
    // aclk side
    input wire logic                                        aclk_i,
    input wire logic                                        arst_ni,
    input wire logic                                        a_job_valid_i,
    input wire logic                                        a_job_ready_i,
    input wire hce_pkg::eng_job_t                           a_job_i,
    input wire logic              [                    1:0] a_rderr_valid_i,
    input wire logic              [                    1:0] a_rderr_ready_i,
    input wire hce_pkg::status_e  [                    1:0] a_rderr_status_i,
    input wire logic                                        a_out_valid_i,
    input wire logic                                        a_out_ready_i,
    input wire hce_pkg::ebeat_t                             a_out_beat_i,
    input wire logic                                        a_sts_valid_i,
    input wire logic                                        a_sts_ready_i,
    input wire hce_pkg::eng_sts_t                           a_sts_i,
    input wire logic              [                    1:0] a_abort_i,
    input wire logic              [hce_pkg::MAX_QUEUES-1:0] a_qabort_i,
    // eclk side
    input wire logic                                        eclk_i,
    input wire logic                                        erst_ni,
    input wire logic                                        e_job_valid_i,
    input wire logic                                        e_job_ready_i,
    input wire hce_pkg::eng_job_t                           e_job_i,
    input wire logic              [                    1:0] e_dat_valid_i,
    input wire logic              [                    1:0] e_dat_ready_i,
    input wire hce_pkg::ebeat_t   [                    1:0] e_dat_i,
    input wire logic                                        e_out_valid_i,
    input wire logic                                        e_out_ready_i,
    input wire hce_pkg::ebeat_t                             e_out_i,
    input wire logic                                        e_sts_valid_i,
    input wire logic                                        e_sts_ready_i,
    input wire hce_pkg::eng_sts_t                           e_sts_i,
    input wire logic              [                    1:0] e_abort_i,
    input wire logic              [hce_pkg::MAX_QUEUES-1:0] e_qabort_i
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_a_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_a_off;

  always @(posedge aclk_i) begin
    chk_a_armed <= 1'b1;
  end

  assign chk_a_off = !arst_ni || !chk_a_armed;

  /* verilator lint_off PROCASSINIT */
  bit   chk_e_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_e_off;

  always @(posedge eclk_i) begin
    chk_e_armed <= 1'b1;
  end

  assign chk_e_off = !erst_ni || !chk_e_armed;

  import hce_pkg::*;

  hce_hs_chk #(
      .Width($bits(eng_job_t))
  ) u_a_job_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(a_job_valid_i),
      .ready_i(a_job_ready_i),
      .data_i (a_job_i)
  );

  hce_hs_chk #(
      .Width($bits(ebeat_t))
  ) u_a_out_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(a_out_valid_i),
      .ready_i(a_out_ready_i),
      .data_i (a_out_beat_i)
  );

  hce_hs_chk #(
      .Width($bits(eng_sts_t))
  ) u_a_sts_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(a_sts_valid_i),
      .ready_i(a_sts_ready_i),
      .data_i (a_sts_i)
  );

  hce_hs_chk #(
      .Width($bits(eng_job_t))
  ) u_e_job_hs_chk (
      .clk_i  (eclk_i),
      .rst_ni (erst_ni),
      .valid_i(e_job_valid_i),
      .ready_i(e_job_ready_i),
      .data_i (e_job_i)
  );

  hce_hs_chk #(
      .Width($bits(ebeat_t))
  ) u_e_out_hs_chk (
      .clk_i  (eclk_i),
      .rst_ni (erst_ni),
      .valid_i(e_out_valid_i),
      .ready_i(e_out_ready_i),
      .data_i (e_out_i)
  );

  hce_hs_chk #(
      .Width($bits(eng_sts_t))
  ) u_e_sts_hs_chk (
      .clk_i  (eclk_i),
      .rst_ni (erst_ni),
      .valid_i(e_sts_valid_i),
      .ready_i(e_sts_ready_i),
      .data_i (e_sts_i)
  );

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    hce_hs_chk #(
        .Width($bits(status_e))
    ) u_a_rderr_hs_chk (
        .clk_i  (aclk_i),
        .rst_ni (arst_ni),
        .valid_i(a_rderr_valid_i[l]),
        .ready_i(a_rderr_ready_i[l]),
        .data_i (a_rderr_status_i[l])
    );

    hce_hs_chk #(
        .Width($bits(ebeat_t))
    ) u_e_dat_hs_chk (
        .clk_i  (eclk_i),
        .rst_ni (erst_ni),
        .valid_i(e_dat_valid_i[l]),
        .ready_i(e_dat_ready_i[l]),
        .data_i (e_dat_i[l])
    );

    a_dat_lane :
    assert property (@(posedge eclk_i) disable iff (chk_e_off)
        e_dat_valid_i[l] |-> e_dat_i[l].lane == l[0])
    else $error("engine beat of lane %0d tagged lane %0d", l, e_dat_i[l].lane);

    a_abort_pulse_e :
    assert property (@(posedge eclk_i) disable iff (chk_e_off) e_abort_i[l] |=> !e_abort_i[l])
    else $error("lane %0d engine abort longer than one cycle", l);
  end

  // Queue aborts: one-cycle pulses on the engine side.

  for (genvar q = 0; q < hce_pkg::MAX_QUEUES; q++) begin : gen_qabort
    a_qabort_pulse_e :
    assert property (@(posedge eclk_i) disable iff (chk_e_off) e_qabort_i[q] |=> !e_qabort_i[q])
    else $error("queue %0d engine abort longer than one cycle", q);
  end

endmodule

`default_nettype wire
