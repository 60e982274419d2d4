// One-hot select checker: at most one bit of sel_i is high.
//
// Function: bound to arbiter grants and to any select that must be one-hot or zero. Input-only.
// Latency and handshakes: none. No property is checked at the first clock edge, where a simulator
// may see the random initial values before the reset and the inputs are driven.

`default_nettype none

module hce_onehot_chk #(
    parameter int unsigned N = 2  // select bits
) (
    input wire logic         clk_i,   // clock
    input wire logic         rst_ni,  // reset, active low
    input wire logic [N-1:0] sel_i    // select, one-hot or zero
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  property p_sel_onehot0;
    @(posedge clk_i) disable iff (chk_off) $onehot0(
        sel_i
    );
  endproperty

  a_sel_onehot0 :
  assert property (p_sel_onehot0)
  else $error("select has more than one bit set");

endmodule

`default_nettype wire
