// Arbiter grant checker, bound to hce_arb_rr and hce_arb_wrr.
//
// Function: checks that the grant is one-hot or zero, given only to a requester that requests,
// given whenever any requester requests (gnt_valid_i is the OR of the requests and matches a
// non-zero grant), and that gnt_idx_i names the granted requester. Input-only. Latency and
// handshakes: none. No property is checked at the first clock edge, where a simulator may see the
// random initial values before the reset and the inputs are driven.

`default_nettype none

module hce_arb_chk #(
    parameter int unsigned N    = 4,  // requesters
    parameter int unsigned IdxW = 2   // grant index bits
) (
    input wire logic            clk_i,       // clock
    input wire logic            rst_ni,      // reset, active low
    input wire logic [   N-1:0] req_i,       // requests
    input wire logic [   N-1:0] gnt_i,       // grant
    input wire logic [IdxW-1:0] gnt_idx_i,   // index of the granted requester
    input wire logic            gnt_valid_i  // a grant is given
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

  // One directive for every grant rule (a directive costs the simulator a check per
  // evaluation); the message names the rule that failed.
  logic onehot_ok;
  logic requested_ok;
  logic valid_req_ok;
  logic valid_gnt_ok;
  logic idx_ok;

  assign onehot_ok    = $onehot0(gnt_i);
  assign requested_ok = (gnt_i & ~req_i) == '0;
  assign valid_req_ok = gnt_valid_i == (req_i != '0);
  assign valid_gnt_ok = gnt_valid_i == (gnt_i != '0);
  assign idx_ok       = !gnt_valid_i || gnt_i[gnt_idx_i];

  a_grant :
  assert property (@(posedge clk_i) disable iff (chk_off)
      onehot_ok && requested_ok && valid_req_ok && valid_gnt_ok && idx_ok)
  else
    $error(
        "%s",
        !$sampled(
            onehot_ok
        ) ? "arbiter grant has more than one bit set" : !$sampled(
            requested_ok
        ) ? "arbiter grant without a request" : !$sampled(
            valid_req_ok
        ) ? "arbiter gnt_valid does not match the requests" : !$sampled(
            valid_gnt_ok
        ) ? "arbiter gnt_valid does not match the grant" :
            "arbiter grant index does not name the granted requester"
    );

  // Cover point (collected with --coverage-user): a grant while another requester waits.
  c_contention :
  cover property (@(posedge clk_i) disable iff (chk_off) gnt_valid_i && ((req_i & ~gnt_i) != '0));

endmodule

`default_nettype wire
