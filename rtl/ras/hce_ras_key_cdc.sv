// RAS unit: the eclk side of the key store's SECDED injection and error reports.
//
// Function: the INJ_KEY command (ras_inj_t, an aclk level, fields stable while ARM is 1)
// crosses through hce_ras_cdc_arm; on the synchronized ARM's rising edge the codeword mask is
// decoded from BIT0, BIT1 and DOUBLE into a register (a position at or above CodeW flips
// nothing) and the write or read enable (ON_READ) is held until the key store's RAM reports
// the masked access, so exactly one access is injected. That done pulse returns through
// hce_pulse_sync. Each error report (key_err_t, the fetch's queue and submission index)
// crosses through hce_ras_cdc_ev (an asynchronous FIFO of depth 4) and becomes, in aclk, one
// KEY event of class CORR or UNCORR with the RAM word address {slot, word}; a fetch's event
// names its job (job_valid), a scrub's none. A report that finds the FIFO full is dropped.
// Latency: ARM to the enable 3 to 4 eclk cycles; done to aclk 2 to 3 aclk cycles after the
// eclk pulse; a report to its event 5 to 6 aclk cycles.
// Handshakes: none; levels and single-cycle strobes.

`default_nettype none

module hce_ras_key_cdc #(
    parameter int unsigned CodeW = 72  // key RAM codeword bits
) (
    // Bus domain
    input  wire logic                                        aclk_i,         // aclk
    input  wire logic                                        arst_ni,        // aclk reset
    input  wire hce_pkg::ras_inj_t                           a_inj_i,        // INJ_KEY command
    output logic                                             a_inj_done_o,   // pulse: injected
    output logic                                             a_ev_valid_o,   // pulse: error event
    output hce_pkg::ras_event_t                              a_ev_o,         // its event
    // Engine domain
    input  wire logic                                        eclk_i,         // eclk
    input  wire logic                                        erst_ni,        // eclk reset
    output logic                                             e_inj_wr_o,     // mask the next write
    output logic                   [              CodeW-1:0] e_inj_wmask_o,  // its codeword bits
    output logic                                             e_inj_rd_o,     // mask the next read
    output logic                   [              CodeW-1:0] e_inj_rmask_o,  // its codeword bits
    input  wire logic                                        e_inj_done_i,   // pulse: masked access
    input  wire logic                                        e_err_valid_i,  // pulse: error report
    input  wire hce_pkg::key_err_t                           e_err_i,        // the report
    input  wire logic              [   hce_pkg::QUEUE_W-1:0] e_err_queue_i,  // fetch's queue
    input  wire logic              [hce_pkg::RING_IDX_W-1:0] e_err_index_i   // its submission index
);

  import hce_pkg::*;

  localparam int unsigned RepW = $bits(key_err_t) + QUEUE_W + RING_IDX_W;
  localparam int unsigned EvDepth = 4;  // reports in the crossing FIFO

  if (CodeW < 1 || CodeW > (1 << RAS_BITPOS_W)) begin : gen_code_w_check
    $error("hce_ras_key_cdc: CodeW must be 1 to %0d, got %0d", 1 << RAS_BITPOS_W, CodeW);
  end

  // ---------------------------------------------------------------------------------------------
  // Injection: ARM synchronized, mask decoded on its rising edge, one access masked
  // ---------------------------------------------------------------------------------------------
  logic             e_armed_sync;
  logic             e_armed_q;
  logic             e_arm_rise;
  logic             e_pend_q;  // armed and the masked access not yet taken
  logic             e_on_read_q;
  logic [CodeW-1:0] e_mask_q;
  logic [CodeW-1:0] e_mask_d;

  hce_ras_cdc_arm u_arm (
      .eclk_i   (eclk_i),
      .erst_ni  (erst_ni),
      .a_arm_i  (a_inj_i.armed),
      .e_sync_o (e_armed_sync),
      .e_rise_o (e_arm_rise),
      .e_armed_o(e_armed_q)
  );

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_ctrl_regs
    if (!erst_ni) begin
      e_pend_q <= 1'b0;
    end else begin
      if (e_arm_rise) begin
        e_pend_q <= 1'b1;
      end else if (!e_armed_sync || e_inj_done_i) begin
        e_pend_q <= 1'b0;
      end
    end
  end

  // One-hot decode of each position; DOUBLE with BIT1 = BIT0 flips one bit. The fields are
  // static while ARM is 1 and sampled two eclk cycles after it rose.
  always_comb begin : e_mask_decode
    for (int unsigned i = 0; i < CodeW; i++) begin
      e_mask_d[i] = (32'(a_inj_i.bit0) == i) || (a_inj_i.double && (32'(a_inj_i.bit1) == i));
    end
  end

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_mask_regs
    if (!erst_ni) begin
      e_mask_q    <= '0;
      e_on_read_q <= 1'b0;
    end else if (e_arm_rise) begin
      e_mask_q    <= e_mask_d;
      e_on_read_q <= a_inj_i.on_read;
    end
  end

  assign e_inj_wr_o    = e_pend_q && !e_on_read_q;
  assign e_inj_rd_o    = e_pend_q && e_on_read_q;
  assign e_inj_wmask_o = e_mask_q;
  assign e_inj_rmask_o = e_mask_q;

  hce_pulse_sync u_done_sync (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_pulse_i(e_pend_q && e_inj_done_i),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_pulse_o(a_inj_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Error reports: one event per report, through an asynchronous FIFO
  // ---------------------------------------------------------------------------------------------
  logic                      e_drop;
  logic                      a_rep_valid;
  logic     [      RepW-1:0] a_rep_data;
  key_err_t                  a_rep;
  logic     [   QUEUE_W-1:0] a_rep_queue;
  logic     [RING_IDX_W-1:0] a_rep_index;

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
      .e_valid_i(e_err_valid_i),
      .e_data_i ({e_err_index_i, e_err_queue_i, e_err_i}),
      .e_drop_o (e_drop)
  );

  assign {a_rep_index, a_rep_queue, a_rep} = a_rep_data;

  // The event word is decoded from the registered report.
  always_comb begin : a_event_word
    a_ev_o               = '0;
    a_ev_o.err.src       = RAS_SRC_KEY;
    a_ev_o.err.cls       = a_rep.uncorr ? RAS_CLASS_UNCORR : RAS_CLASS_CORR;
    a_ev_o.err.queue     = a_rep.scrub ? '0 : a_rep_queue;
    a_ev_o.err.job_valid = !a_rep.scrub;
    a_ev_o.sq_index      = a_rep.scrub ? '0 : a_rep_index;
    a_ev_o.err.addr      = RAS_ADDR_W'(a_rep.addr);
    a_ev_o.scrub         = a_rep.scrub;
  end

  assign a_ev_valid_o = a_rep_valid;

  // corr is implied by a report without uncorr; a dropped report is described in the header.
  logic unused_rep;

  assign unused_rep = ^{a_rep.corr, e_drop, e_armed_q};

endmodule

`default_nettype wire
