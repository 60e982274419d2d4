// Two-flop synchronizer for single bits or Gray-coded buses.
//
// Function: samples d_i, which may change at any time relative to clk_i, through two flops so
// that a metastable first stage has one clk_i period to resolve before q_o is used. A bus is
// only safe when at most one bit changes between samples (Gray code, or a level that is held
// until acknowledged); bits of a bus are synchronized independently.
// Latency: q_o follows d_i after two to three rising clk_i edges.
// Handshakes: none. Reset: both stages take ResetValue while rst_ni is low.

`default_nettype none

module hce_sync_2ff #(
    parameter int unsigned             Width      = 1,  // bits synchronized
    parameter logic        [Width-1:0] ResetValue = '0  // stage value during reset
) (
    input  wire logic             clk_i,   // destination clock
    input  wire logic             rst_ni,  // destination reset, active low, asynchronous
    input  wire logic [Width-1:0] d_i,     // asynchronous input
    output logic      [Width-1:0] q_o      // synchronized output
);

  if (Width < 1) begin : gen_width_check
    $error("hce_sync_2ff: Width must be at least 1");
  end

  // First stage: may go metastable, read only by the second stage.
  logic [Width-1:0] sync_meta_q;
  // Second stage: the synchronized value.
  logic [Width-1:0] sync_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sync_regs
    if (!rst_ni) begin
      sync_meta_q <= ResetValue;
      sync_out_q  <= ResetValue;
    end else begin
      sync_meta_q <= d_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule

`default_nettype wire
