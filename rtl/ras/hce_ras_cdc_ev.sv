// RAS unit: error reports from eclk to aclk, one word per report.
//
// Function: each eclk report (a pulse with its word) enters an hce_fifo_async of Depth words;
// in aclk the oldest word is taken every cycle it is there and given as a registered pulse and
// word, so close reports are never merged. A report that finds the FIFO full is dropped
// (e_drop_o pulses); a sender that waits for e_ready_o loses none.
// Latency: a report to a_valid_o 5 to 6 aclk cycles. Handshakes: none (pulses in and out).

`default_nettype none

module hce_ras_cdc_ev #(
    parameter int unsigned Width = 16,  // report word bits
    parameter int unsigned Depth = 4    // reports in the crossing FIFO, a power of two >= 4
) (
    input  wire logic             aclk_i,     // aclk
    input  wire logic             arst_ni,    // aclk reset
    output logic                  a_valid_o,  // pulse: a report
    output logic      [Width-1:0] a_data_o,   // its word (held until the next report)
    input  wire logic             eclk_i,     // eclk
    input  wire logic             erst_ni,    // eclk reset
    input  wire logic             e_valid_i,  // pulse: a report
    input  wire logic [Width-1:0] e_data_i,   // its word
    output logic                  e_ready_o,  // room for a report this cycle
    output logic                  e_drop_o    // pulse: the report found the FIFO full
);

  logic             e_ready;
  logic             a_rep_valid;
  logic [Width-1:0] a_rep_data;

  hce_fifo_async #(
      .Width (Width),
      .Depth (Depth),
      .OutReg(1'b0)
  ) u_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_valid_i),
      .wr_ready_o(e_ready),
      .wr_data_i (e_data_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_rep_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (a_rep_data)
  );

  assign e_ready_o = e_ready;
  assign e_drop_o  = e_valid_i && !e_ready;

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_valid_reg
    if (!arst_ni) begin
      a_valid_o <= 1'b0;
    end else begin
      a_valid_o <= a_rep_valid;
    end
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_data_reg
    if (!arst_ni) begin
      a_data_o <= '0;
    end else if (a_rep_valid) begin
      a_data_o <= a_rep_data;
    end
  end

endmodule

`default_nettype wire
