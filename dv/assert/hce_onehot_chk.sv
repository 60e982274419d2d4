// One-hot select checker: at most one bit of sel_i is high.
//
// Function: bound to arbiter grants and to any select that must be one-hot or zero.
// Input-only. Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
// initial values before the reset and the inputs are driven.

`default_nettype none

module hce_onehot_chk #(
    parameter int unsigned N = 2  // select bits
) (
    input wire logic         clk_i,   // clock
    input wire logic         rst_ni,  // reset, active low
    input wire logic [N-1:0] sel_i    // select, one-hot or zero
);

  property p_sel_onehot0;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) $onehot0(
        sel_i
    );
  endproperty

  a_sel_onehot0 :
  assert property (p_sel_onehot0)
  else $error("select has more than one bit set");

endmodule

`default_nettype wire
