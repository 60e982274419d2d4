// Arbiter grant checker, bound to hce_arb_rr and hce_arb_wrr.
//
// Function: checks that the grant is one-hot or zero, given only to a requester that
// requests, given whenever any requester requests (gnt_valid_i is the OR of the requests and
// matches a non-zero grant), and that gnt_idx_i names the granted requester. Input-only.
// Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
// initial values before the reset and the inputs are driven.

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

  property p_onehot0;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) $onehot0(
        gnt_i
    );
  endproperty

  property p_gnt_requested;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) (gnt_i & ~req_i) == '0;
  endproperty

  property p_valid_is_any_req;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) gnt_valid_i == (req_i != '0);
  endproperty

  property p_valid_is_gnt;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) gnt_valid_i == (gnt_i != '0);
  endproperty

  property p_idx_matches;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) gnt_valid_i |-> gnt_i[gnt_idx_i];
  endproperty

  a_onehot0 :
  assert property (p_onehot0)
  else $error("arbiter grant has more than one bit set");
  a_gnt_requested :
  assert property (p_gnt_requested)
  else $error("arbiter grant without a request");
  a_valid_is_any_req :
  assert property (p_valid_is_any_req)
  else $error("arbiter gnt_valid does not match the requests");
  a_valid_is_gnt :
  assert property (p_valid_is_gnt)
  else $error("arbiter gnt_valid does not match the grant");
  a_idx_matches :
  assert property (p_idx_matches)
  else $error("arbiter grant index does not name the granted requester");


  // Cover point (collected with --coverage-user): a grant while another requester waits.
  c_contention :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      gnt_valid_i && ((req_i & ~gnt_i) != '0));

endmodule

`default_nettype wire
