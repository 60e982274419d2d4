// Formal wrapper of hce_arb_rr (Weighted = 0) and hce_arb_wrr (Weighted = 1): the arbiters'
// contract (doc/common.rst, "hce_arb_prio, hce_arb_rr, hce_arb_wrr").
//
// Function: drives the arbiter from free requests and acks and, for hce_arb_wrr, weights that
// are constant over a trace (any value, 0 included), reset after the first cycle, and proves
// the rules of the bound checker hce_arb_chk in every cycle out of reset: the grant one-hot or
// zero, only to a requester, given whenever one requests, gnt_idx_o naming it; the grant
// unchanged while no ack is taken and the requests do not change; turns of up to the weight in
// acks (a weight of 0 counts as 1; hce_arb_rr, bound with weights of 0, gives turns of one ack);
// no starvation: a requester that keeps requesting sees at most the sum of the other
// requesters' turn lengths (N - 1 for hce_arb_rr) acks given to others, and is granted once it
// has seen that many. Formal proofs only (dv/formal/arb_rr.sby, arb_wrr.sby).
// Latency: none. Handshakes: none (every input free; an ack without a grant is ignored).

`default_nettype none

module hce_arb_formal #(
    parameter  int unsigned N        = 4,                      // requesters
    parameter  bit          Weighted = 1'b0,                   // 1: hce_arb_wrr, 0: hce_arb_rr
    parameter  int unsigned WeightW  = 1,                      // weight bits (hce_arb_wrr)
    // Derived: grant index width.
    localparam int unsigned IdxW     = hce_pkg::clog2_min1(N)
) (
    input wire logic         clk_i,   // clock
    input wire logic         rst_ni,  // reset, active low (first cycle low)
    input wire logic [N-1:0] req_i,   // requests
    input wire logic         ack_i    // the granted requester was served
);

  logic [   N-1:0]              gnt;
  logic [IdxW-1:0]              gnt_idx;
  logic                         gnt_valid;

  // Weights: the first cycle's values, held for the whole trace (a register with no reset and
  // no next-state change keeps its free initial value).
  logic [   N-1:0][WeightW-1:0] f_weight_q;

  always_ff @(posedge clk_i) begin : weight_reg
    f_weight_q <= f_weight_q;
  end

  if (Weighted) begin : gen_wrr
    hce_arb_wrr #(
        .N      (N),
        .WeightW(WeightW)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_i),
        .weight_i   (f_weight_q),
        .ack_i      (ack_i),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    // Induction aids (proved like the properties, and assumed by the induction step): the
    // arbiter's mask and turn count against the checker's turn model, and each requester's
    // acks waited plus the acks still owed to requesters ahead of it within the bound. With
    // them k-induction closes in a few steps at any weight width.
    hce_arb_wrr_aid #(
        .N      (N),
        .WeightW(WeightW)
    ) u_aid (
        .clk_i      (clk_i),
        .first_i    (u_init.init_q),
        .armed_i    (u_arb_chk.chk_armed),
        .on_i       (!u_arb_chk.chk_off),
        .restart_i  (u_arb_chk.restart),
        .mask_i     (u_dut.arb_mask_q),
        .count_i    (u_dut.arb_count_q),
        .turn_len_i (u_arb_chk.turn_len),
        .wait_max_i (u_arb_chk.wait_max),
        .wait_i     (u_arb_chk.wait_q),
        .turn_i     (u_arb_chk.turn_q),
        .turn_idx_i (u_arb_chk.turn_idx_q),
        .turn_acks_i(u_arb_chk.turn_acks_q),
        .turn_end_i (u_arb_chk.turn_end_q)
    );
  end else begin : gen_rr
    hce_arb_rr #(
        .N(N)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_i),
        .ack_i      (ack_i),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );
  end

  // Reset in the first cycle; the checker turns itself off there and during resets.
  hce_formal_init u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .on_o  ()
  );

  // The bound checker's grant, turn and starvation rules (hce_arb_rr with weights of 0: turns
  // of one ack, as it is bound).
  hce_arb_chk #(
      .N      (N),
      .IdxW   (IdxW),
      .WeightW(WeightW)
  ) u_arb_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .ack_i      (ack_i),
      .weight_i   (Weighted ? f_weight_q : '0),
      .gnt_i      (gnt),
      .gnt_idx_i  (gnt_idx),
      .gnt_valid_i(gnt_valid)
  );

endmodule

`default_nettype wire
