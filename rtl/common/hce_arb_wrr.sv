// Weighted round-robin arbiter.
//
// Function: as hce_arb_rr, but the granted requester keeps the grant for up to weight_i of
// its acks (a weight of 0 counts as 1) while it keeps requesting; then, or as soon as it
// stops requesting, priority moves on in round-robin order. While a holder's acks are
// counted the priority mask starts at the holder; it moves past it when the count reaches
// the weight. N from 1 to 16 (any N >= 1 elaborates).
// Latency: gnt_o is combinational from req_i and the mask; mask and count move on the edge
// of ack_i. Handshakes: ack_i is taken only while gnt_valid_o is high.

`default_nettype none

module hce_arb_wrr #(
    parameter  int unsigned N       = 4,                      // requesters
    parameter  int unsigned WeightW = 8,                      // weight bits
    // Derived: grant index width (1 for N <= 2).
    localparam int unsigned IdxW    = hce_pkg::clog2_min1(N)
) (
    input  wire logic                         clk_i,       // clock
    input  wire logic                         rst_ni,      // reset, active low, asynchronous
    input  wire logic [   N-1:0]              req_i,       // requests
    input  wire logic [   N-1:0][WeightW-1:0] weight_i,    // acks per turn, per requester
    input  wire logic                         ack_i,       // the granted requester was served
    output logic      [   N-1:0]              gnt_o,       // grant, one-hot or zero
    output logic      [IdxW-1:0]              gnt_idx_o,   // index of the granted requester
    output logic                              gnt_valid_o  // a grant is given
);

  if (N < 1) begin : gen_n_check
    $error("hce_arb_wrr: N must be at least 1");
  end
  if (WeightW < 1) begin : gen_weight_check
    $error("hce_arb_wrr: WeightW must be at least 1");
  end

  // Priority mask, thermometer code, never zero; its lowest set bit is the holder.
  logic [      N-1:0] arb_mask_q;
  logic [      N-1:0] arb_mask_d;
  // Acks the holder has had in its present turn.
  logic [WeightW-1:0] arb_count_q;
  logic [WeightW-1:0] arb_count_d;

  hce_arb_prio #(
      .N(N)
  ) u_prio (
      .req_i      (req_i),
      .mask_i     (arb_mask_q),
      .gnt_o      (gnt_o),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid_o)
  );

  // Weight of the granted requester, 0 read as 1.
  logic [WeightW-1:0] arb_gnt_weight;
  logic [WeightW-1:0] arb_turn_len;

  always_comb begin : gnt_weight_mux
    arb_gnt_weight = '0;
    for (int unsigned i = 0; i < N; i++) begin
      arb_gnt_weight |= gnt_o[i] ? weight_i[i] : '0;
    end
  end

  assign arb_turn_len = (arb_gnt_weight == '0) ? WeightW'(1) : arb_gnt_weight;

  // Holder: the lowest bit of the mask. A grant elsewhere starts a new turn.
  logic [      N-1:0] arb_holder;
  logic               arb_same_turn;
  logic [WeightW-1:0] arb_acks;

  assign arb_holder    = arb_mask_q & ~(arb_mask_q << 1);
  assign arb_same_turn = (gnt_o == arb_holder);
  assign arb_acks      = arb_same_turn ? arb_count_q + 1'b1 : WeightW'(1);

  // Next mask and count on an ack: past the granted requester when its turn is over, else
  // starting at it.
  logic [N-1:0] arb_above_gnt;
  logic         arb_turn_over;

  assign arb_above_gnt = ~(gnt_o | (gnt_o - 1'b1));
  assign arb_turn_over = (arb_acks >= arb_turn_len);

  always_comb begin : mask_count_next
    if (arb_turn_over) begin
      arb_mask_d  = (arb_above_gnt == '0) ? '1 : arb_above_gnt;
      arb_count_d = '0;
    end else begin
      arb_mask_d  = ~(gnt_o - 1'b1);
      arb_count_d = arb_acks;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mask_count_regs
    if (!rst_ni) begin
      arb_mask_q  <= '1;
      arb_count_q <= '0;
    end else if (ack_i && gnt_valid_o) begin
      arb_mask_q  <= arb_mask_d;
      arb_count_q <= arb_count_d;
    end
  end

endmodule

`default_nettype wire
