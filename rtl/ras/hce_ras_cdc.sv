// RAS unit: the eclk side of one core's register parity injection and parity error reports.
//
// Function: the core's INJ_PAR command (an aclk level, fields stable while ARM is 1) is sent
// through hce_cdc_hold at each change of ARM and given to the engine as its par_inj_t level
// (every group and kind) from the eclk copy, until the disarm word arrives. The engine's done
// pulse returns through hce_pulse_sync. Each parity error report (lane_par_err_t, one per job
// lane, with its job) crosses through hce_ras_cdc_ev (an asynchronous FIFO of depth 4) and
// becomes, in aclk, one PARITY event of its group's source, core, address and job; close
// reports are never merged. A report that finds the FIFO full is dropped (the engine sends at
// most one per job lane's status).
// Latency: ARM to the engine's command 4 to 5 eclk cycles; done to aclk 2 to 3 aclk cycles
// after the eclk pulse; a report to its event 5 to 6 aclk cycles.
// Handshakes: none; levels and single-cycle strobes.

`default_nettype none

module hce_ras_cdc #(
    parameter int unsigned CoreIndex = 0  // core reported in the event's error word
) (
    // Bus domain
    input  wire logic                   aclk_i,         // aclk
    input  wire logic                   arst_ni,        // aclk reset
    input  wire hce_pkg::par_inj_t      a_par_inj_i,    // INJ_PAR command
    output logic                        a_par_done_o,   // pulse: applied
    output logic                        a_ev_valid_o,   // pulse: parity error event
    output hce_pkg::ras_event_t         a_ev_o,         // its event
    // Engine domain
    input  wire logic                   eclk_i,         // eclk
    input  wire logic                   erst_ni,        // eclk reset
    output hce_pkg::par_inj_t           e_inj_o,        // command level to the engine
    input  wire logic                   e_done_i,       // pulse: the command was applied
    input  wire logic                   e_err_valid_i,  // pulse: parity error report
    input  wire hce_pkg::lane_par_err_t e_err_i         // the report
);

  import hce_pkg::*;

  localparam int unsigned ErrW = $bits(lane_par_err_t);
  localparam int unsigned EvDepth = 4;  // reports in the crossing FIFO

  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_ras_cdc: CoreIndex must be below %0d, got %0d", MAX_CORES, CoreIndex);
  end

  // ---------------------------------------------------------------------------------------------
  // Injection command: each change of ARM sends the command word through hce_cdc_hold
  // ---------------------------------------------------------------------------------------------
  logic     a_armed_q;  // ARM of the previous aclk cycle
  logic     a_cmd_pend_q;  // a change of ARM not yet sent
  logic     a_cmd_ready;
  logic     a_cmd_take;
  logic     e_cmd_valid;
  par_inj_t e_cmd_q;  // the crossing's destination register: the last command word

  // The command fields are static while ARM is 1 (the injection register ignores writes then);
  // the word sent is the command as it is at the handshake, so a change that waits for the
  // crossing sends the latest command, and a disarm followed by a new ARM reaches the engine
  // as two words, each of which its injector sees.
  assign a_cmd_take = a_cmd_pend_q && a_cmd_ready;

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_cmd_regs
    if (!arst_ni) begin
      a_armed_q    <= 1'b0;
      a_cmd_pend_q <= 1'b0;
    end else begin
      a_armed_q <= a_par_inj_i.armed;
      if ((a_par_inj_i.armed != a_armed_q) || a_cmd_take) begin
        a_cmd_pend_q <= (a_par_inj_i.armed != a_armed_q);
      end
    end
  end

  hce_cdc_hold #(
      .Width     ($bits(par_inj_t)),
      .ClearOnAck(1'b0)
  ) u_cmd_hold (
      .src_clk_i  (aclk_i),
      .src_rst_ni (arst_ni),
      .src_valid_i(a_cmd_pend_q),
      .src_ready_o(a_cmd_ready),
      .src_data_i (a_par_inj_i),
      .src_ack_o  (),
      .dst_clk_i  (eclk_i),
      .dst_rst_ni (erst_ni),
      .dst_clr_i  (1'b0),
      .dst_valid_o(e_cmd_valid),
      .dst_data_o (e_cmd_q)
  );

  assign e_inj_o = e_cmd_q;

  hce_pulse_sync u_done_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_pulse_i(e_done_i),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_pulse_o(a_par_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Parity error reports: one event per report, through an asynchronous FIFO
  // ---------------------------------------------------------------------------------------------
  logic                     a_rep_valid;
  logic          [ErrW-1:0] a_rep_data;
  lane_par_err_t            a_rep;
  logic                     e_drop;

  hce_ras_cdc_ev #(
      .Width(ErrW),
      .Depth(EvDepth)
  ) u_ev (
      .aclk_i   (aclk_i),
      .arst_ni  (arst_ni),
      .a_valid_o(a_rep_valid),
      .a_data_o (a_rep_data),
      .eclk_i   (eclk_i),
      .erst_ni  (erst_ni),
      .e_valid_i(e_err_valid_i),
      .e_data_i (e_err_i),
      .e_ready_o(),
      .e_drop_o (e_drop)
  );

  assign a_rep = lane_par_err_t'(a_rep_data);

  // The event word is decoded from the registered report (a 3-bit group decode).
  always_comb begin : a_event_word
    a_ev_o               = '0;
    a_ev_o.err.src       = par_group_src(par_grp_e'(a_rep.rep.group));
    a_ev_o.err.cls       = RAS_CLASS_PARITY;
    a_ev_o.err.queue     = a_rep.id.queue;
    a_ev_o.err.job_valid = 1'b1;
    a_ev_o.err.core      = CORE_W'(CoreIndex);
    a_ev_o.err.addr      = RAS_ADDR_W'(a_rep.rep.addr);
    a_ev_o.sq_index      = a_rep.id.sq_index;
  end

  assign a_ev_valid_o = a_rep_valid;

  // The job lanes of a report are the engine's concern (it ends them); a dropped report is
  // described in the header; the command is held from the registered ARM, not the synchronizer
  // output.
  logic unused_rep;

  assign unused_rep = ^{a_rep.rep.lanes, e_drop, e_cmd_valid};

endmodule

`default_nettype wire
