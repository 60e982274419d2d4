// Start of a formal proof: reset in the first cycle, checks on after it.
//
// Function: assumes rst_ni low in the first cycle of every trace, so that each proof starts
// from the cells' reset state, and leaves rst_ni free after it (a reset may come at any later
// cycle). on_o is high in every cycle after the first one where rst_ni is high: the cycles in
// which the wrappers' properties are checked. The initial value of the first-cycle flag is
// the point of this module; it is used by the formal proofs only (dv/formal), never by the
// simulations.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_formal_init (
    input  wire logic clk_i,   // clock
    input  wire logic rst_ni,  // reset of the cell under proof, active low
    output logic      on_o     // properties checked this cycle
);

  logic init_q = 1'b1;  // first cycle of the trace

  always_ff @(posedge clk_i) begin : init_reg
    init_q <= 1'b0;
  end

  always_comb begin : reset_first
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  assign on_o = !init_q && rst_ni;

endmodule

`default_nettype wire
