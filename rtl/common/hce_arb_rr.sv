// Round-robin arbiter.
//
// Function: grants one of N requesters. The priority mask holds the requesters at and after
// the first one in round-robin order; the grant is the lowest masked request, or the lowest
// request when no masked requester asks (a thermometer-masked priority encoder, two
// lowest-set-bit isolations, no sequential search). ack_i moves the mask past the granted
// requester. N from 1 to 16 (any N >= 1 elaborates).
// Latency: gnt_o is combinational from req_i and the mask; the mask moves on the edge of ack_i.
// Handshakes: ack_i is taken only while gnt_valid_o is high.

`default_nettype none

module hce_arb_rr #(
    parameter int unsigned N = 4,  // requesters
    // Derived: grant index width (1 for N <= 2).
    localparam int unsigned IdxW = hce_pkg::clog2_min1(N)
) (
    input  wire logic            clk_i,       // clock
    input  wire logic            rst_ni,      // reset, active low, asynchronous
    input  wire logic [   N-1:0] req_i,       // requests
    input  wire logic            ack_i,       // the granted requester was served this cycle
    output logic      [   N-1:0] gnt_o,       // grant, one-hot or zero
    output logic      [IdxW-1:0] gnt_idx_o,   // index of the granted requester
    output logic                 gnt_valid_o  // a grant is given
);

  if (N < 1) begin : gen_n_check
    $error("hce_arb_rr: N must be at least 1");
  end

  // Priority mask, thermometer code: bits at and above the first requester in turn. Never
  // zero: after the last requester it returns to all ones.
  logic [N-1:0] arb_mask_q;
  logic [N-1:0] arb_mask_d;

  hce_arb_prio #(
      .N(N)
  ) u_prio (
      .req_i      (req_i),
      .mask_i     (arb_mask_q),
      .gnt_o      (gnt_o),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid_o)
  );

  // Next mask: the requesters strictly above the one granted, or all after the last one.
  logic [N-1:0] arb_above_gnt;
  assign arb_above_gnt = ~(gnt_o | (gnt_o - 1'b1));
  assign arb_mask_d    = (arb_above_gnt == '0) ? '1 : arb_above_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin : mask_reg
    if (!rst_ni) begin
      arb_mask_q <= '1;
    end else if (ack_i && gnt_valid_o) begin
      arb_mask_q <= arb_mask_d;
    end
  end

endmodule

`default_nettype wire
