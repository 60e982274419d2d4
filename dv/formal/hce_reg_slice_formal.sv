// Formal wrapper of hce_reg_slice: the cell's contract (doc/common.rst, "hce_reg_slice").
//
// Function: drives the slice from free inputs (input valid and data, output ready, the tracked
// word's pick, reset after the first cycle) and proves the rules of its bound checker
// hce_order_chk in every cycle out of reset, from the handshakes alone: at most two words
// held, no word out of an empty slice, a tracked word out in order and unchanged; out_valid_o
// high exactly while a word is held (so a word taken on one edge is offered from the next
// cycle, never in the cycle it is taken) and in_ready_o high exactly while fewer than two
// are held (a word every cycle while the output drains).
// Formal proofs only (dv/formal/reg_slice.sby).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_reg_slice_formal #(
    parameter int unsigned Width = 4  // payload bits
) (
    input wire logic             clk_i,        // clock
    input wire logic             rst_ni,       // reset, active low (low in the first cycle)
    input wire logic             in_valid_i,   // word offered
    input wire logic [Width-1:0] in_data_i,    // payload in
    input wire logic             out_ready_i,  // word taken
    input wire logic             pick_i        // track the word taken this cycle
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;

  hce_reg_slice #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  // Reset in the first cycle; the checker turns itself off there and during resets.
  hce_formal_init u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .on_o  ()
  );

  // The bound checker's count, flag and order rules, with the tracked word free.
  hce_order_chk #(
      .Width (Width),
      .Depth (2),
      .LevelW(2)
  ) u_order_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .pick_i     (pick_i),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_i (out_data),
      .level_i    (2'd0)
  );

endmodule

`default_nettype wire
