// Arbiter grant checker, bound to hce_arb_rr and hce_arb_wrr.
//
// Function: checks that the grant is one-hot or zero, given only to a requester that requests,
// given whenever any requester requests (gnt_valid_i is the OR of the requests and matches a
// non-zero grant), and that gnt_idx_i names the granted requester; that the grant does not change
// while no ack is taken and the requests do not change; the turns: a requester keeps the grant for
// up to its turn length of acks while it keeps requesting (weight_i, 0 counting as 1; hce_arb_rr
// is bound with weights of 0, a turn of one ack), and after the ack that ends its turn the grant
// goes to another requester whenever one requests; and no starvation: a requester that keeps
// requesting sees at most the sum of the other requesters' turn lengths of acks given to others
// (N - 1 for hce_arb_rr), and is granted once it has seen that many. Weights may change in any
// cycle: each ack is counted against the turn length given with it, with the acks already in
// the turn, and whether it ends the turn is decided then (a turn whose acks already reach a
// lowered weight ends at the next ack); the wait counts start again at a weight change, and the
// wait rule is not checked in the cycle of the change. Input-only. Latency and handshakes: none.
// No property is checked at the first clock edge, where a simulator may see the random initial
// values before the reset and the inputs are driven.

`default_nettype none

module hce_arb_chk #(
    parameter  int unsigned N       = 4,                  // requesters
    parameter  int unsigned IdxW    = 2,                  // grant index bits
    parameter  int unsigned WeightW = 1,                  // weight bits
    // Derived: width of the acks a requester waits.
    localparam int unsigned WaitW   = WeightW + IdxW + 1
) (
    input wire logic                         clk_i,       // clock
    // The turn and wait counts restart on the reset, sampled synchronously.
    /* verilator lint_off SYNCASYNCNET */
    input wire logic                         rst_ni,      // reset, active low
    /* verilator lint_on SYNCASYNCNET */
    input wire logic [   N-1:0]              req_i,       // requests
    input wire logic                         ack_i,       // the granted requester was served
    input wire logic [   N-1:0][WeightW-1:0] weight_i,    // acks per turn (0 counts as 1)
    input wire logic [   N-1:0]              gnt_i,       // grant
    input wire logic [IdxW-1:0]              gnt_idx_i,   // index of the granted requester
    input wire logic                         gnt_valid_i  // a grant is given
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

  assign onehot_ok    = (gnt_i & (gnt_i - 1'b1)) == '0;
  assign requested_ok = (gnt_i & ~req_i) == '0;
  assign valid_req_ok = gnt_valid_i == (req_i != '0);
  assign valid_gnt_ok = gnt_valid_i == (gnt_i != '0);
  assign idx_ok       = !gnt_valid_i || (gnt_i == (N'(1) << gnt_idx_i));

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

  // Turn length of each requester and the sum of the others', the starvation bound.
  logic [    N-1:0][WeightW-1:0] turn_len;
  logic [    N-1:0][  WaitW-1:0] wait_max;
  logic [WaitW-1:0]              turn_sum;

  always_comb begin
    turn_sum = '0;
    for (int unsigned i = 0; i < N; i++) begin
      turn_len[i] = (weight_i[i] == '0) ? WeightW'(1) : weight_i[i];
      turn_sum += WaitW'(turn_len[i]);
    end
    for (int unsigned i = 0; i < N; i++) begin
      wait_max[i] = turn_sum - WaitW'(turn_len[i]);
    end
  end

  // Last cycle's requests, grant, ack and weights.
  logic                      acked;
  logic                      last_on_q;
  logic                      last_acked_q;
  logic [N-1:0]              last_req_q;
  logic [N-1:0]              last_gnt_q;
  logic [N-1:0][WeightW-1:0] last_weight_q;
  logic                      weight_chg;  // a weight differs from last cycle's
  logic                      restart;  // reset, or a weight change: the wait counts anew

  assign acked      = ack_i && gnt_valid_i;
  assign weight_chg = weight_i != last_weight_q;
  assign restart    = chk_off || weight_chg;

  always @(posedge clk_i) begin
    last_on_q     <= !chk_off;
    last_acked_q  <= acked;
    last_req_q    <= req_i;
    last_gnt_q    <= gnt_i;
    last_weight_q <= weight_i;
  end

  // Present turn: the requester of the last ack, its acks in this turn, whether that ack
  // ended the turn, and whether its requester has kept requesting since that ack. The end is
  // decided at the ack, against the turn length given with it; a weight that changes while
  // the turn is open counts at the next ack (an open turn has fewer acks than the largest
  // turn length, so the count does not wrap).
  logic               turn_q;  // an ack has been taken since the reset
  logic [   IdxW-1:0] turn_idx_q;
  logic [WeightW-1:0] turn_acks_q;
  logic               turn_end_q;  // the last ack ended the turn
  logic               turn_held_q;
  logic [WeightW-1:0] turn_acks;  // the turn's acks after this cycle's ack
  logic [      N-1:0] turn_sel;  // the turn's requester, one-hot

  assign turn_acks = (turn_q && (turn_idx_q == gnt_idx_i) && !turn_end_q) ?
      turn_acks_q + 1'b1 : WeightW'(1);
  assign turn_sel = N'(1) << turn_idx_q;

  always @(posedge clk_i) begin
    if (chk_off) begin
      turn_q <= 1'b0;
    end else if (acked) begin
      turn_q      <= 1'b1;
      turn_idx_q  <= gnt_idx_i;
      turn_acks_q <= turn_acks;
      turn_end_q  <= turn_acks >= turn_len[gnt_idx_i];
      turn_held_q <= 1'b1;
    end else if ((req_i & turn_sel) == '0) begin
      turn_held_q <= 1'b0;
    end
  end

  // Acks given to others while each requester keeps requesting.
  logic [N-1:0][WaitW-1:0] wait_q;
  logic [N-1:0]            wait_ok;

  for (genvar i = 0; i < N; i++) begin : gen_wait
    always @(posedge clk_i) begin
      if (restart || !req_i[i] || (acked && gnt_i[i])) begin
        wait_q[i] <= '0;
      end else if (acked) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    // Not in the cycle of a weight change, where wait_q[i] still counts acks under the old
    // weights.
    assign wait_ok[i] = weight_chg || (wait_q[i] < wait_max[i]) ||
        ((wait_q[i] == wait_max[i]) && (!req_i[i] || gnt_i[i]));
  end

  // Grant held, turn kept and turn ended: one directive.
  logic hold_ok;  // no ack and the same requests: the same grant
  logic keep_ok;  // turn not over, its requester still requesting: it keeps the grant
  logic move_ok;  // turn over, another requester requesting: the grant moves on
  logic turn_open;
  logic turn_done;

  assign turn_open = turn_q && !turn_end_q && turn_held_q && ((req_i & turn_sel) != '0);
  assign turn_done = turn_q && turn_end_q;
  assign hold_ok   = !last_on_q || last_acked_q || (req_i != last_req_q) || (gnt_i == last_gnt_q);
  assign keep_ok   = !turn_open || (gnt_i == turn_sel);
  assign move_ok   = !(turn_done && ((req_i & ~turn_sel) != '0)) || ((gnt_i & turn_sel) == '0);

  a_turn :
  assert property (@(posedge clk_i) disable iff (chk_off) hold_ok && keep_ok && move_ok)
  else
    $error(
        "%s",
        !$sampled(
            hold_ok
        ) ? "arbiter grant changed without an ack" : !$sampled(
            keep_ok
        ) ? "arbiter grant left a turn before its weight" : "arbiter turn not ended at its weight"
    );

  a_no_starve :
  assert property (@(posedge clk_i) disable iff (chk_off) &wait_ok)
  else $error("arbiter requester waited past the other requesters' turns");

  // Cover point (collected with --coverage-user): a grant while another requester waits.
  c_contention :
  cover property (@(posedge clk_i) disable iff (chk_off) gnt_valid_i && ((req_i & ~gnt_i) != '0));

endmodule

`default_nettype wire
