// Valid/ready handshake checker, bound to any valid/ready interface.
//
// Function: checks that valid stays high until ready and that the payload is stable while valid and
// not ready. Input-only; bound to RTL modules from the bind files in dv/assert/. Latency and
// handshakes: none. No property is checked at the first clock edge, where a simulator may see the
// random initial values before the reset and the inputs are driven.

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

  // One directive for both rules (a directive costs the simulator a check per evaluation, and
  // this checker has hundreds of instances); the message names the rule that failed.
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
      valid_i && !ready_i |=> valid_i && $stable(
      data_i
  ))
  else
    $error(
        "%s", $sampled(valid_i) ? "payload changed while stalled" : "valid dropped before ready"
    );

  // Cover points (collected with --coverage-user): a transfer, and a stall held to a transfer.
  c_transfer :
  cover property (@(posedge clk_i) disable iff (chk_off) valid_i && ready_i);
  c_stall :
  cover property (@(posedge clk_i) disable iff (chk_off) valid_i && !ready_i);

endmodule

`default_nettype wire
