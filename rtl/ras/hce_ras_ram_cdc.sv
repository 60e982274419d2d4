// RAS unit: the eclk side of one SECDED RAM's injection and error reports (key store, context
// store, or the node stacks of every core).
// Function: the INJ_* command (ras_inj_t, an aclk level, fields stable while ARM is 1) crosses
// through hce_ras_cmd_cdc (a word at each change of ARM and after each eclk-side reset); an
// armed word decodes the codeword mask (BIT0, BIT1, DOUBLE; a position at or above CodeW flips
// nothing) and holds the write or read enable (ON_READ) until one of the NumPorts RAMs reports
// a masked access or a disarm word arrives; of several ports accessing in one cycle
// (e_inj_*_acc_i) only the lowest-numbered is enabled, so one access is injected; an eclk-side
// reset clears it. The done pulse returns through hce_pulse_sync. Each port's error report
// (corrected or uncorrectable, scrub, address, the reading job's queue and index) waits in a
// one-entry register of its port; one report per cycle, in round-robin order, enters an
// asynchronous FIFO of depth 4 and becomes, in aclk, one event of source Src, class CORR or
// UNCORR, the port in the core field (NumPorts > 1), job_valid for a job's read. A report that
// finds its port register full is dropped, and counted (hce_ras_drop_cdc, a_drops_o) if its
// event would be logged: UNCORR always, CORR while RAS_CTRL.LOG_CORR (a_log_corr_i, crossed
// through hce_sync_2ff) is 1.
// Latency: ARM to the enable 4 to 5 eclk cycles; done to aclk 2 to 3 aclk cycles; a report to
// its event 6 to 7 aclk cycles with no other port waiting; a drop to a_drops_o 4 to 5 aclk
// cycles; LOG_CORR to the drop strobes 2 to 3 eclk cycles.
// Handshakes: none; levels and single-cycle strobes.

`default_nettype none

module hce_ras_ram_cdc #(
    parameter int unsigned       CodeW    = 72,                   // RAM codeword bits
    parameter int unsigned       AddrW    = 8,                    // RAM word address bits
    parameter int unsigned       NumPorts = 1,                    // RAMs behind the command
    parameter hce_pkg::ras_src_e Src      = hce_pkg::RAS_SRC_KEY  // event source
) (
    // Bus domain
    input  wire logic                                                      aclk_i,
    input  wire logic                                                      arst_ni,
    input  wire hce_pkg::ras_inj_t                                         a_inj_i,
    output logic                                                           a_inj_done_o,
    output logic                                                           a_ev_valid_o,
    output hce_pkg::ras_event_t                                            a_ev_o,
    output hce_pkg::ras_drops_t                                            a_drops_o,
    input  wire logic                                                      a_log_corr_i,
    // Engine domain: injection enables per port, masks (the same to every port)
    input  wire logic                                                      eclk_i,
    input  wire logic                                                      erst_ni,
    input  wire logic              [NumPorts-1:0]                          e_inj_wr_acc_i,
    input  wire logic              [NumPorts-1:0]                          e_inj_rd_acc_i,
    output logic                   [NumPorts-1:0]                          e_inj_wr_o,
    output logic                   [   CodeW-1:0]                          e_inj_wmask_o,
    output logic                   [NumPorts-1:0]                          e_inj_rd_o,
    output logic                   [   CodeW-1:0]                          e_inj_rmask_o,
    input  wire logic              [NumPorts-1:0]                          e_inj_done_i,
    // Engine domain: one error report per port (pulse with its fields)
    input  wire logic              [NumPorts-1:0]                          e_err_valid_i,
    input  wire logic              [NumPorts-1:0]                          e_err_uncorr_i,
    input  wire logic              [NumPorts-1:0]                          e_err_scrub_i,
    input  wire logic              [NumPorts-1:0][              AddrW-1:0] e_err_addr_i,
    input  wire logic              [NumPorts-1:0]                          e_err_job_i,
    input  wire logic              [NumPorts-1:0][   hce_pkg::QUEUE_W-1:0] e_err_queue_i,
    input  wire logic              [NumPorts-1:0][hce_pkg::RING_IDX_W-1:0] e_err_index_i
);

  import hce_pkg::*;

  // One report: uncorrectable, scrub, job named, queue, index, address.
  typedef struct packed {
    logic                  uncorr;
    logic                  scrub;
    logic                  job;
    logic [QUEUE_W-1:0]    job_queue;
    logic [RING_IDX_W-1:0] index;
    logic [AddrW-1:0]      addr;
  } rep_t;

  localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned RepW = $bits(rep_t) + PortW;
  localparam int unsigned EvDepth = 4;  // reports in the crossing FIFO

  if (CodeW < 1 || CodeW > (1 << RAS_BITPOS_W)) begin : gen_code_w_check
    $error("hce_ras_ram_cdc: CodeW must be 1 to %0d, got %0d", 1 << RAS_BITPOS_W, CodeW);
  end
  if (AddrW < 1 || AddrW > RAS_ADDR_W) begin : gen_addr_w_check
    $error("hce_ras_ram_cdc: AddrW must be 1 to %0d, got %0d", RAS_ADDR_W, AddrW);
  end
  if (NumPorts < 1 || NumPorts > MAX_CORES) begin : gen_ports_check
    $error("hce_ras_ram_cdc: NumPorts must be 1 to %0d, got %0d", MAX_CORES, NumPorts);
  end

  // ---------------------------------------------------------------------------------------------
  // Injection: the register's level crosses as words; an armed word decodes its mask, and one
  // access is masked
  // ---------------------------------------------------------------------------------------------
  logic                 e_cmd_valid;  // pulse: a command word arrived
  ras_inj_t             e_cmd;  // the last command word
  logic                 e_arm;
  logic                 e_disarm;
  logic                 e_pend_q;  // armed and the masked access not yet taken
  logic                 e_on_read_q;
  logic     [CodeW-1:0] e_mask_q;
  logic     [CodeW-1:0] e_mask_d;
  logic                 e_inj_taken;
  logic                 a_e_up;  // the eclk side seen up after its reset

  hce_ras_cmd_cdc #(
      .Width($bits(ras_inj_t))
  ) u_cmd (
      .aclk_i       (aclk_i),
      .arst_ni      (arst_ni),
      .a_cmd_i      (a_inj_i),
      .a_armed_i    (a_inj_i.armed),
      .a_e_up_o     (a_e_up),
      .eclk_i       (eclk_i),
      .erst_ni      (erst_ni),
      .e_cmd_valid_o(e_cmd_valid),
      .e_cmd_o      (e_cmd)
  );

  assign e_arm       = e_cmd_valid && e_cmd.armed;
  assign e_disarm    = e_cmd_valid && !e_cmd.armed;
  assign e_inj_taken = e_pend_q && (e_inj_done_i != '0);

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_ctrl_regs
    if (!erst_ni) begin
      e_pend_q <= 1'b0;
    end else begin
      if (e_arm) begin
        e_pend_q <= 1'b1;
      end else if (e_disarm || e_inj_taken) begin
        e_pend_q <= 1'b0;
      end
    end
  end

  // One-hot decode of each position from the eclk copy of the command; DOUBLE with BIT1 = BIT0
  // flips one bit.
  always_comb begin : e_mask_decode
    for (int unsigned i = 0; i < CodeW; i++) begin
      e_mask_d[i] = (32'(e_cmd.bit0) == i) || (e_cmd.double && (32'(e_cmd.bit1) == i));
    end
  end

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_mask_regs
    if (!erst_ni) begin
      e_mask_q    <= '0;
      e_on_read_q <= 1'b0;
    end else if (e_arm) begin
      e_mask_q    <= e_mask_d;
      e_on_read_q <= e_cmd.on_read;
    end
  end

  // Port selection: e_inj_*_acc_i[p] says that port p makes, in this cycle, an access of the
  // kind that takes a mask. The enable goes to every port that makes none and to the
  // lowest-numbered one that makes one, so two ports never take one command in one cycle. The
  // access strobes come from the ports' registered state, so the path is a prefix OR.
  logic [NumPorts:0] e_wr_acc_below;  // a lower-numbered port writes in this cycle
  logic [NumPorts:0] e_rd_acc_below;  // a lower-numbered port reads in this cycle

  assign e_wr_acc_below[0] = 1'b0;
  assign e_rd_acc_below[0] = 1'b0;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_inj_port
    assign e_wr_acc_below[p+1] = e_wr_acc_below[p] || e_inj_wr_acc_i[p];
    assign e_rd_acc_below[p+1] = e_rd_acc_below[p] || e_inj_rd_acc_i[p];
    assign e_inj_wr_o[p]       = e_pend_q && !e_on_read_q && !e_wr_acc_below[p];
    assign e_inj_rd_o[p]       = e_pend_q && e_on_read_q && !e_rd_acc_below[p];
  end

  assign e_inj_wmask_o = e_mask_q;
  assign e_inj_rmask_o = e_mask_q;

  hce_pulse_sync u_done_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_pulse_i(e_inj_taken),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_pulse_o(a_inj_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Error reports: a one-entry register per port, one port per cycle into the FIFO
  // ---------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] e_hold_valid_q;
  rep_t [NumPorts-1:0] e_hold_q;
  logic [NumPorts-1:0] e_pick;
  logic [   PortW-1:0] e_pick_idx;
  logic                e_pick_valid;
  logic                e_fifo_room;
  logic                e_push;
  logic [NumPorts-1:0] e_pop;
  logic [NumPorts-1:0] e_load;
  logic [NumPorts-1:0] e_lost;  // a report that found its port register full
  logic [NumPorts-1:0] e_drop;  // such a report of a logged class: counted
  logic                e_log_corr;  // RAS_CTRL.LOG_CORR in eclk
  rep_t                e_push_rep;

  assign e_push = e_pick_valid && e_fifo_room;
  assign e_pop  = e_push ? e_pick : '0;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign e_load[p] = e_err_valid_i[p] && (!e_hold_valid_q[p] || e_pop[p]);
    assign e_lost[p] = e_err_valid_i[p] && !e_load[p];
    assign e_drop[p] = e_lost[p] && (e_err_uncorr_i[p] || e_log_corr);

    always_ff @(posedge eclk_i or negedge erst_ni) begin : e_hold_valid_reg
      if (!erst_ni) begin
        e_hold_valid_q[p] <= 1'b0;
      end else if (e_load[p] || e_pop[p]) begin
        e_hold_valid_q[p] <= e_load[p];
      end
    end

    always_ff @(posedge eclk_i or negedge erst_ni) begin : e_hold_reg
      if (!erst_ni) begin
        e_hold_q[p] <= '0;
      end else if (e_load[p]) begin
        e_hold_q[p].uncorr <= e_err_uncorr_i[p];
        e_hold_q[p].scrub  <= e_err_scrub_i[p];
        e_hold_q[p].job    <= e_err_job_i[p] && !e_err_scrub_i[p];
        e_hold_q[p].job_queue <= e_err_queue_i[p];
        e_hold_q[p].index  <= e_err_index_i[p];
        e_hold_q[p].addr   <= e_err_addr_i[p];
      end
    end
  end

  // LOG_CORR is a quasi-static register bit, crossed as a level: a report dropped within 2 to 3
  // eclk cycles of a change is classed by the old value, and for 2 eclk cycles after a reset of
  // the eclk side a CORR drop is not counted (the register's reset value).
  hce_sync_2ff #(
      .Width(1)
  ) u_log_corr_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_log_corr_i),
      .q_o   (e_log_corr)
  );

  // Each port's counted drops in its own counter: a port drops at most one report per cycle.
  hce_ras_drop_cdc #(
      .NumIn(NumPorts)
  ) u_drop (
      .aclk_i   (aclk_i),
      .arst_ni  (arst_ni),
      .a_e_up_i (a_e_up),
      .a_drops_o(a_drops_o),
      .eclk_i   (eclk_i),
      .erst_ni  (erst_ni),
      .e_drop_i (e_drop)
  );

  hce_arb_rr #(
      .N(NumPorts)
  ) u_arb (
      .clk_i      (eclk_i),
      .rst_ni     (erst_ni),
      .req_i      (e_hold_valid_q),
      .ack_i      (e_push),
      .gnt_o      (e_pick),
      .gnt_idx_o  (e_pick_idx),
      .gnt_valid_o(e_pick_valid)
  );

  always_comb begin : e_push_select
    e_push_rep = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (e_pick[p]) begin
        e_push_rep = e_push_rep | e_hold_q[p];
      end
    end
  end

  logic             a_rep_valid;
  logic [ RepW-1:0] a_rep_data;
  rep_t             a_rep;
  logic [PortW-1:0] a_rep_port;
  logic             e_fifo_drop;

  hce_ras_cdc_ev #(
      .Width(RepW),
      .Depth(EvDepth)
  ) u_ev (
      .aclk_i   (aclk_i),
      .arst_ni  (arst_ni),
      .a_valid_o(a_rep_valid),
      .a_data_o (a_rep_data),
      .eclk_i   (eclk_i),
      .erst_ni  (erst_ni),
      .e_valid_i(e_push),
      .e_data_i ({PortW'(e_pick_idx), e_push_rep}),
      .e_ready_o(e_fifo_room),
      .e_drop_o (e_fifo_drop)
  );

  assign {a_rep_port, a_rep} = a_rep_data;

  // The event word is decoded from the registered report.
  always_comb begin : a_event_word
    a_ev_o               = '0;
    a_ev_o.err.src       = Src;
    a_ev_o.err.cls       = a_rep.uncorr ? RAS_CLASS_UNCORR : RAS_CLASS_CORR;
    a_ev_o.err.core      = (NumPorts > 1) ? CORE_W'(a_rep_port) : '0;
    a_ev_o.err.queue     = a_rep.job ? a_rep.job_queue : '0;
    a_ev_o.err.job_valid = a_rep.job;
    a_ev_o.sq_index      = a_rep.job ? a_rep.index : '0;
    a_ev_o.err.addr      = RAS_ADDR_W'(a_rep.addr);
    a_ev_o.scrub         = a_rep.scrub;
  end

  assign a_ev_valid_o = a_rep_valid;

  // The held reports wait for room (e_push needs it), so the FIFO's own drop never fires; the
  // last prefix OR bits select no port.
  logic unused_ev;

  assign unused_ev = ^{e_fifo_drop, e_wr_acc_below[NumPorts], e_rd_acc_below[NumPorts]};

endmodule

`default_nettype wire
