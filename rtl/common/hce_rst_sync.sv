// Reset synchronizer: asynchronous assertion, synchronous release.
//
// Function: rst_no goes low as soon as rst_ni goes low, whatever the state of clk_i, and goes
// high on the second rising clk_i edge after rst_ni has gone high, so that every flop of the
// clk_i domain leaves reset on the same edge with full recovery time.
// Latency: assertion combinational through the flop reset; release after two clk_i edges.
// Handshakes: none. The rst_ni pulse must be at least the flop's minimum reset pulse width.

`default_nettype none

module hce_rst_sync (
    input  wire logic clk_i,   // clock of the domain that receives the reset
    input  wire logic rst_ni,  // asynchronous reset request, active low
    output logic      rst_no   // reset for the clk_i domain, active low
);

  // First stage: released asynchronously, may go metastable on release.
  logic rst_meta_q;
  // Second stage: the synchronized reset.
  logic rst_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rst_regs
    if (!rst_ni) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_no = rst_out_q;

endmodule

`default_nettype wire
