// Formal wrapper of hce_fifo_async: each side's occupancy rules on its own clock.
//
// Function: drives the FIFO from two free clocks (any ratio and phase), free resets of either
// side (both low until the first write clock edge, then at any time), free write valid and
// data and read ready, and proves the rules of the bound checkers hce_fifo_chk, connected as
// the bind connects them: on the write side, outside its clear sequence, no push while the
// write side's view of the level is Depth and that level never above Depth; on the read side,
// outside its clear sequence, no pop while its view of the level is zero and that level never
// above Depth.
// Formal proofs only (dv/formal/fifo_async.sby, multiclock).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_fifo_async_formal #(
    parameter int unsigned Width = 1,  // bits per word
    parameter int unsigned Depth = 4,  // words, a power of two >= 4
    parameter bit OutReg = 1'b0,  // 1: registered read data and valid
    // Derived: pointer width.
    localparam int unsigned PtrW = unsigned'($clog2(Depth)) + 1
) (
    input wire logic             wr_clk_i,    // write clock (free)
    input wire logic             wr_rst_ni,   // write reset, active low
    input wire logic             wr_valid_i,  // word offered
    input wire logic [Width-1:0] wr_data_i,   // word written
    input wire logic             rd_clk_i,    // read clock (free)
    input wire logic             rd_rst_ni,   // read reset, active low
    input wire logic             rd_ready_i   // word taken
);

  logic             wr_ready;
  logic             rd_valid;
  logic [Width-1:0] rd_data;

  hce_fifo_async #(
      .Width (Width),
      .Depth (Depth),
      .OutReg(OutReg)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  // Run states of the two clear sequences (hce_fifo_async's W_RUN and R_RUN encodings; the
  // frontend does not take an enum value through a hierarchical reference).
  localparam logic [1:0] WrRun = 2'd3;
  localparam logic [1:0] RdRun = 2'd2;

  // Both resets low until the first write clock edge.
  logic f_init_q = 1'b1;

  always_ff @(posedge wr_clk_i) begin : init_reg
    f_init_q <= 1'b0;
  end

  always_comb begin : reset_first
    if (f_init_q) begin
      assume (!wr_rst_ni && !rd_rst_ni);
    end
  end

  hce_fifo_chk #(
      .Depth     (Depth),
      .LevelW    (PtrW),
      .ExactLevel(1'b0)
  ) u_wr_fifo_chk (
      .clk_i     (wr_clk_i),
      .rst_ni    (wr_rst_ni),
      .en_i      ((u_dut.wr_state_q == WrRun) && !u_dut.wr_rd_req_sync),
      .clr_i     (1'b0),
      .push_i    (u_dut.wr_push),
      .pop_i     (1'b0),
      .level_i   (u_dut.wr_level),
      .wr_ready_i(wr_ready),
      .rd_valid_i(1'b0)
  );

  hce_fifo_chk #(
      .Depth     (Depth),
      .LevelW    (PtrW),
      .ExactLevel(1'b0)
  ) u_rd_fifo_chk (
      .clk_i     (rd_clk_i),
      .rst_ni    (rd_rst_ni),
      .en_i      ((u_dut.rd_state_q == RdRun) && !u_dut.rd_wr_req_sync),
      .clr_i     (1'b0),
      .push_i    (1'b0),
      .pop_i     (u_dut.rd_pop),
      .level_i   (u_dut.rd_level),
      .wr_ready_i(1'b0),
      .rd_valid_i(rd_valid)
  );

endmodule

`default_nettype wire
