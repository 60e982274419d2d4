// Formal wrapper of hce_arb_prio: the cell's contract (doc/common.rst, "hce_arb_prio").
//
// Function: drives the encoder from free request and mask inputs and checks, for every
// input, each grant bit against the contract: requester i is granted exactly when it requests
// and, if any requester inside mask_i requests, it is inside mask_i and no lower requester
// inside mask_i requests, or, if none inside requests, no lower requester requests at all; so
// the grant is one-hot or zero and only to a requester. gnt_valid_o is "any request" and
// gnt_idx_o names the granted requester. Formal proofs only (dv/formal/arb_prio.sby).
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_arb_prio_formal #(
    parameter int unsigned N = 4,  // requesters
    // Derived: grant index width (1 for N <= 2).
    localparam int unsigned IdxW = hce_pkg::clog2_min1(N)
) (
    input wire logic [N-1:0] req_i,  // requests
    input wire logic [N-1:0] mask_i  // requesters that come first
);

  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            gnt_valid;

  hce_arb_prio #(
      .N(N)
  ) u_dut (
      .req_i      (req_i),
      .mask_i     (mask_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // The grant the contract gives: the lowest masked requester, else the lowest requester.
  logic [N-1:0] f_gnt;

  always_comb begin : gnt_model
    logic masked_any;
    logic masked_below;
    logic any_below;
    masked_any   = (req_i & mask_i) != '0;
    masked_below = 1'b0;
    any_below    = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      f_gnt[i] = req_i[i] && (masked_any ? (mask_i[i] && !masked_below) : !any_below);
      masked_below |= req_i[i] && mask_i[i];
      any_below |= req_i[i];
    end
  end

  always_comb begin : checks
    a_gnt : assert (gnt == f_gnt);
    a_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
    a_valid : assert (gnt_valid == (req_i != '0));
    a_idx : assert (!gnt_valid || (gnt == (N'(1) << gnt_idx)));
  end

endmodule

`default_nettype wire
