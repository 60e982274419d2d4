// Masked priority encoder for the round-robin arbiters.
//
// Function: grants the lowest requester inside mask_i, or, when no requester is inside, the
// lowest requester overall. Each lowest-set-bit isolation is x & -x (one carry chain), so the
// depth grows with log2(N) in a prefix adder rather than with N.
// Latency: combinational. Handshakes: none. Used by hce_arb_rr and hce_arb_wrr.

`default_nettype none

module hce_arb_prio #(
    parameter int unsigned N = 4,  // requesters
    // Derived: grant index width (1 for N <= 2).
    localparam int unsigned IdxW = hce_pkg::clog2_min1(N)
) (
    input  wire logic [   N-1:0] req_i,       // requests
    input  wire logic [   N-1:0] mask_i,      // requesters that come first
    output logic      [   N-1:0] gnt_o,       // grant, one-hot or zero
    output logic      [IdxW-1:0] gnt_idx_o,   // index of the granted requester
    output logic                 gnt_valid_o  // a grant is given
);

  logic [N-1:0] prio_masked_req;
  logic [N-1:0] prio_masked_gnt;
  logic [N-1:0] prio_plain_gnt;

  assign prio_masked_req = req_i & mask_i;
  assign prio_masked_gnt = prio_masked_req & (~prio_masked_req + 1'b1);
  assign prio_plain_gnt  = req_i & (~req_i + 1'b1);
  assign gnt_o           = (prio_masked_req != '0) ? prio_masked_gnt : prio_plain_gnt;
  assign gnt_valid_o     = (req_i != '0);

  // One-hot to index: bit b of the index is the OR of the grants whose index has bit b set.
  for (genvar b = 0; b < IdxW; b++) begin : gen_idx_bit
    logic [N-1:0] idx_sel;
    for (genvar i = 0; i < N; i++) begin : gen_sel
      assign idx_sel[i] = ((i >> b) & 1) == 1;
    end
    assign gnt_idx_o[b] = |(gnt_o & idx_sel);
  end

endmodule

`default_nettype wire
