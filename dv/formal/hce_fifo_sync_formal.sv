// Formal wrapper of hce_fifo_sync: the cell's contract (doc/common.rst, "hce_fifo_sync").
//
// Function: drives the cell from free inputs (flush, write valid and data, read ready, the
// tracked word's pick, reset after the first cycle) and proves the rules of its bound checker
// hce_order_chk in every cycle out of reset, from the handshakes alone: no push while full, no
// pop while empty, level_o equal to pushes less pops since reset or the last flush, a tracked
// word read out in order and unchanged; full and empty exact: wr_ready_o is "not full",
// rd_valid_o is "not empty" (with FallThrough, also high for a word offered to an empty FIFO,
// whose data is then the offered word, and low while the offered word is flushed).
// Formal proofs only (dv/formal/fifo_sync.sby).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_fifo_sync_formal #(
    parameter int unsigned Width = 4,  // bits per word
    parameter int unsigned Depth = 4,  // words
    parameter bit FallThrough = 1'b0,  // 1: an empty FIFO passes the offered word through
    // Derived: level width.
    localparam int unsigned LevelW = unsigned'($clog2(Depth + 1))
) (
    input wire logic             clk_i,       // clock
    input wire logic             rst_ni,      // reset, active low (low in the first cycle)
    input wire logic             clr_i,       // flush
    input wire logic             wr_valid_i,  // word offered
    input wire logic [Width-1:0] wr_data_i,   // word written
    input wire logic             rd_ready_i,  // word taken
    input wire logic             pick_i       // track the word written this cycle
);

  logic              wr_ready;
  logic              rd_valid;
  logic [ Width-1:0] rd_data;
  logic [LevelW-1:0] level;

  hce_fifo_sync #(
      .Width      (Width),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data_i),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data),
      .level_o   (level)
  );

  // Reset in the first cycle; the checker turns itself off there and during resets.
  hce_formal_init u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .on_o  ()
  );

  // The bound checker's count, flag, level and order rules, with the tracked word free.
  hce_order_chk #(
      .Width     (Width),
      .Depth     (Depth),
      .Bypass    (FallThrough),
      .CheckLevel(1'b1),
      .LevelW    (LevelW)
  ) u_order_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .pick_i     (pick_i),
      .in_valid_i (wr_valid_i),
      .in_ready_i (wr_ready),
      .in_data_i  (wr_data_i),
      .out_valid_i(rd_valid),
      .out_ready_i(rd_ready_i),
      .out_data_i (rd_data),
      .level_i    (level)
  );

endmodule

`default_nettype wire
