// RAS unit: the eclk side of one core's register parity injection and parity error reports.
//
// Function: the core's INJ_PAR command (an aclk level, fields stable while ARM is 1) crosses
// through hce_ras_cmd_cdc (a word at each change of ARM and after each reset of the eclk side)
// and is given to the engine as its par_inj_t level (every group and kind) from the eclk copy,
// until the disarm word arrives; the eclk copy is zero after a reset. The engine's done
// pulse returns through hce_pulse_sync. Each parity error report (lane_par_err_t, one per job
// lane, with its job) crosses through hce_ras_cdc_ev (an asynchronous FIFO of depth 4) and
// becomes, in aclk, one PARITY event of its group's source, core, address and job; close
// reports are never merged. A report that finds the FIFO full is dropped, and so is one that
// the engine lost (e_lost_i: a parity status with no report); both are counted, at most one per
// cycle, by hce_ras_drop_cdc, which gives aclk the drops (a_drops_o).
// Latency: ARM to the engine's command 4 to 5 eclk cycles; done to aclk 2 to 3 aclk cycles
// after the eclk pulse; a report to its event 5 to 6 aclk cycles; a drop to a_drops_o 4 to 5.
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
    output hce_pkg::ras_drops_t         a_drops_o,      // reports dropped, this cycle
    // Engine domain
    input  wire logic                   eclk_i,         // eclk
    input  wire logic                   erst_ni,        // eclk reset
    output hce_pkg::par_inj_t           e_inj_o,        // command level to the engine
    input  wire logic                   e_done_i,       // pulse: the command was applied
    input  wire logic                   e_err_valid_i,  // pulse: parity error report
    input  wire hce_pkg::lane_par_err_t e_err_i,        // the report
    input  wire logic                   e_lost_i        // pulse: the engine lost a report
);

  import hce_pkg::*;

  localparam int unsigned ErrW = $bits(lane_par_err_t);
  localparam int unsigned EvDepth = 4;  // reports in the crossing FIFO

  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_ras_cdc: CoreIndex must be below %0d, got %0d", MAX_CORES, CoreIndex);
  end

  // ---------------------------------------------------------------------------------------------
  // Injection command: the register's level, held in eclk as the last word that crossed
  // ---------------------------------------------------------------------------------------------
  logic     e_cmd_valid;
  par_inj_t e_cmd_q;  // the crossing's destination register: the last command word
  logic     a_e_up;  // the eclk side seen up after its reset

  hce_ras_cmd_cdc #(
      .Width($bits(par_inj_t))
  ) u_cmd (
      .aclk_i       (aclk_i),
      .arst_ni      (arst_ni),
      .a_cmd_i      (a_par_inj_i),
      .a_armed_i    (a_par_inj_i.armed),
      .a_e_up_o     (a_e_up),
      .eclk_i       (eclk_i),
      .erst_ni      (erst_ni),
      .e_cmd_valid_o(e_cmd_valid),
      .e_cmd_o      (e_cmd_q)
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

  // The engine sends no report in a cycle where it loses one, so the two drops never coincide.
  hce_ras_drop_cdc #(
      .NumIn(1)
  ) u_drop (
      .aclk_i   (aclk_i),
      .arst_ni  (arst_ni),
      .a_e_up_i (a_e_up),
      .a_drops_o(a_drops_o),
      .eclk_i   (eclk_i),
      .erst_ni  (erst_ni),
      .e_drop_i (e_drop || e_lost_i)
  );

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

  // The job lanes of a report are the engine's concern (it ends them); the command is held from
  // the registered ARM, not the synchronizer output.
  logic unused_rep;

  assign unused_rep = ^{a_rep.rep.lanes, e_cmd_valid};

endmodule

`default_nettype wire
