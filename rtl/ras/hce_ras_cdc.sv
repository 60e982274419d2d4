// RAS unit: the eclk side of one core's parity injection and parity error report.
//
// Function: the core's INJ_PAR command (an aclk level, fields stable while ARM is 1) crosses
// through hce_sync_2ff; the fields are captured in eclk on the synchronized ARM's rising edge,
// and a BANK command of kind CHECK or DATA with WORD0 below 25 is sent to the engine as one
// lane-parity flip (the bank keeps one parity bit per lane, so either kind gives one detected
// lane). The done pulse returns through hce_pulse_sync. Other groups and kinds are not taken by
// this core (no done: software disarms). Each rising edge of the engine's parity error level
// (the first failing cycle of a pass) crosses through hce_pulse_sync and becomes one BANK
// PARITY event of this core; events closer than one crossing merge into one.
// Latency: ARM to the engine's injection pulse 3 to 4 eclk cycles; done to aclk and parity
// error to the event 2 to 3 aclk cycles after the eclk pulse.
// Handshakes: none; levels and single-cycle strobes.

`default_nettype none

module hce_ras_cdc #(
    parameter int unsigned CoreIndex = 0  // core reported in the event's error word
) (
    // Bus domain
    input  wire logic                                        aclk_i,         // aclk
    input  wire logic                                        arst_ni,        // aclk reset
    input  wire hce_pkg::par_inj_t                           a_par_inj_i,    // INJ_PAR command
    output logic                                             a_par_done_o,   // pulse: applied
    output logic                                             a_ev_valid_o,   // pulse: parity error
    output hce_pkg::ras_event_t                              a_ev_o,         // its event
    // Engine domain
    input  wire logic                                        eclk_i,         // eclk
    input  wire logic                                        erst_ni,        // eclk reset
    output logic                                             e_inj_valid_o,  // flip one lane parity
    output logic                   [hce_pkg::LANE_IDX_W-1:0] e_inj_lane_o,   // that lane
    input  wire logic                                        e_parity_err_i  // engine parity error
);

  import hce_pkg::*;

  localparam int unsigned BankLanes = 25;  // state bank lanes 0..24

  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_ras_cdc: CoreIndex must be below %0d, got %0d", MAX_CORES, CoreIndex);
  end

  // ---------------------------------------------------------------------------------------------
  // Injection command: ARM synchronized, fields captured on its rising edge
  // ---------------------------------------------------------------------------------------------
  logic     e_armed_sync;
  logic     e_armed_q;
  logic     e_arm_rise;
  logic     e_inj_q;
  logic     e_take;
  par_inj_t e_cmd;

  hce_sync_2ff #(
      .Width(1)
  ) u_arm_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_par_inj_i.armed),
      .q_o   (e_armed_sync)
  );

  assign e_arm_rise = e_armed_sync && !e_armed_q;

  // The command fields are static while ARM is 1 (writes are ignored then), and the rising
  // edge is seen two eclk cycles after ARM rose, so they are sampled settled here.
  assign e_cmd = a_par_inj_i;
  assign e_take = e_arm_rise && (e_cmd.group == PAR_GRP_BANK) &&
                  (e_cmd.kind == PAR_INJ_CHECK || e_cmd.kind == PAR_INJ_DATA) &&
                  (32'(e_cmd.word0) < BankLanes);

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_arm_regs
    if (!erst_ni) begin
      e_armed_q <= 1'b0;
      e_inj_q   <= 1'b0;
    end else begin
      e_armed_q <= e_armed_sync;
      e_inj_q   <= e_take;
    end
  end

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_lane_reg
    if (!erst_ni) begin
      e_inj_lane_o <= '0;
    end else if (e_take) begin
      e_inj_lane_o <= LANE_IDX_W'(e_cmd.word0);
    end
  end

  assign e_inj_valid_o = e_inj_q;

  hce_pulse_sync u_done_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_pulse_i(e_inj_q),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_pulse_o(a_par_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Parity error: one event per rising edge of the engine's error level
  // ---------------------------------------------------------------------------------------------
  logic e_err_q;
  logic e_err_rise;

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_err_reg
    if (!erst_ni) begin
      e_err_q <= 1'b0;
    end else begin
      e_err_q <= e_parity_err_i;
    end
  end

  assign e_err_rise = e_parity_err_i && !e_err_q;

  hce_pulse_sync u_err_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_pulse_i(e_err_rise),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_pulse_o(a_ev_valid_o)
  );

  always_comb begin : event_word
    a_ev_o          = '0;
    a_ev_o.err.src  = RAS_SRC_BANK;
    a_ev_o.err.cls  = RAS_CLASS_PARITY;
    a_ev_o.err.core = CORE_W'(CoreIndex);
  end

  // The bit and second word of a command are not used by the bank's lane-parity flip; ARM is
  // taken through its synchronizer, never directly.
  logic unused_cmd;

  assign unused_cmd = ^{e_cmd.bit_idx, e_cmd.word1, e_cmd.armed};

endmodule

`default_nettype wire
