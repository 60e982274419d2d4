// Synchronizer test wrapper: one hce_sync_2ff and one hce_rst_sync on one clock.
//
// Function: puts both synchronizers in one simulation; each keeps its own reset input.
// Latency and handshakes: those of the two cells.

`default_nettype none

module hce_sync_tb #(
    parameter int unsigned             Width      = 4,  // hce_sync_2ff data bits
    parameter logic        [Width-1:0] ResetValue = '0  // hce_sync_2ff value in reset
) (
    input  wire logic             clk_i,        // clock of both cells
    input  wire logic             rst_ni,       // hce_sync_2ff reset, active low
    input  wire logic [Width-1:0] d_i,          // hce_sync_2ff input
    output logic      [Width-1:0] q_o,          // hce_sync_2ff output
    input  wire logic             sync_rst_ni,  // hce_rst_sync asynchronous reset input
    output logic                  rst_no        // hce_rst_sync output
);

  hce_sync_2ff #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

  hce_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_ni),
      .rst_no(rst_no)
  );

endmodule

`default_nettype wire
