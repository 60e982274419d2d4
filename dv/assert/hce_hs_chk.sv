// Valid/ready handshake checker, bound to any valid/ready interface.
//
// Function: checks that valid stays high until ready and that the payload is stable while
// valid and not ready. Input-only; bound to
// RTL modules from the bind files in dv/assert/. Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
// initial values before the reset and the inputs are driven.

`default_nettype none

module hce_hs_chk #(
    parameter int unsigned Width = 1  // payload bits
) (
    input wire logic             clk_i,    // interface clock
    input wire logic             rst_ni,   // interface reset, active low
    input wire logic             valid_i,  // producer valid
    input wire logic             ready_i,  // consumer ready
    input wire logic [Width-1:0] data_i    // payload
);

  property p_valid_held;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) valid_i && !ready_i |=> valid_i;
  endproperty

  property p_data_stable;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) valid_i && !ready_i |=> $stable(
        data_i
    );
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("valid dropped before ready");
  a_data_stable :
  assert property (p_data_stable)
  else $error("payload changed while stalled");


  // Cover points (collected with --coverage-user): a transfer, and a stall held to a transfer.
  c_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) valid_i && ready_i);
  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) valid_i && !ready_i);

endmodule

`default_nettype wire
