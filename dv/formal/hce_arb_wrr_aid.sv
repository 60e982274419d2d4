// Induction aids for the formal proof of hce_arb_wrr (dv/formal/arb_wrr.sby).
//
// Function: states, as assertions, the invariants that make the weighted arbiter's turn and
// starvation rules inductive: the checker is armed after the first cycle and its wait counts
// restart only at a reset (the weights are constant); the priority mask is a thermometer code,
// never zero, whose lowest bit, the holder, has used fewer acks than its turn length; before any
// ack the mask is all ones and the count zero; the checker's turn ended exactly when its acks
// reach its turn length; while a turn is open the mask starts at the turn's requester with the
// turn's acks as its count; after a turn ends the mask starts just past its requester (all ones
// past the last) with a count of zero; and, for each requester, the acks it has waited plus the
// acks still owed to the requesters from the holder up to it (the holder's unused acks and every
// full turn in between, in round-robin order) stay within the sum of the other requesters' turn
// lengths. Reads the arbiter's registers and the bound checker's turn model; the properties
// themselves are the checker's. Formal proofs only.
// Latency: none. Handshakes: none.

`default_nettype none

module hce_arb_wrr_aid #(
    parameter  int unsigned N       = 4,                       // requesters
    parameter  int unsigned WeightW = 8,                       // weight bits
    // Derived: index and wait widths (as hce_arb_chk's).
    localparam int unsigned IdxW    = hce_pkg::clog2_min1(N),
    localparam int unsigned WaitW   = WeightW + IdxW + 1
) (
    input wire logic                            clk_i,        // clock
    input wire logic                            first_i,      // first cycle of the trace
    input wire logic                            armed_i,      // checker past its first edge
    input wire logic                            on_i,         // checker on this cycle
    input wire logic                            restart_i,    // checker: a reset or weight change
    input wire logic [      N-1:0]              mask_i,       // arbiter's priority mask
    input wire logic [WeightW-1:0]              count_i,      // arbiter's acks in the holder's turn
    input wire logic [      N-1:0][WeightW-1:0] turn_len_i,   // checker: turn length per requester
    input wire logic [      N-1:0][  WaitW-1:0] wait_max_i,   // checker: starvation bound
    input wire logic [      N-1:0][  WaitW-1:0] wait_i,       // checker: acks waited
    input wire logic                            turn_i,       // checker: an ack since the reset
    input wire logic [   IdxW-1:0]              turn_idx_i,   // checker: the turn's requester
    input wire logic [WeightW-1:0]              turn_acks_i,  // checker: the turn's acks
    input wire logic                            turn_end_i    // checker: the turn ended
);

  // Holder: the lowest set bit of the mask, and its index.
  logic [N-1:0] holder;
  logic [IdxW-1:0] holder_idx;

  assign holder = mask_i & ~(mask_i << 1);

  always_comb begin : holder_index
    holder_idx = '0;
    for (int unsigned j = 0; j < N; j++) begin
      if (holder[j]) begin
        holder_idx = IdxW'(j);
      end
    end
  end

  logic mask_ok;  // thermometer, never zero, holder count below its turn length
  logic turn_ok;  // mask and count as the checker's turn model says
  logic [N-1:0] owed_ok;  // acks waited plus acks owed ahead within the bound

  assign mask_ok = (mask_i != '0) && (((mask_i << 1) & ~mask_i) == '0) &&
      (count_i < turn_len_i[holder_idx]);

  always_comb begin : turn_check
    if (!turn_i) begin
      turn_ok = (mask_i == '1) && (count_i == '0);
    end else if (turn_end_i != (turn_acks_i >= turn_len_i[turn_idx_i])) begin
      turn_ok = 1'b0;
    end else if (!turn_end_i) begin
      turn_ok = (mask_i == ~((N'(1) << turn_idx_i) - 1'b1)) && (count_i == turn_acks_i);
    end else begin
      turn_ok = (count_i == '0) && (mask_i == ((turn_idx_i == IdxW'(N - 1)) ? '1 :
          ~((N'(2) << turn_idx_i) - 1'b1)));
    end
  end

  // Turn lengths of the requesters below each index, and of all of them.
  logic [N:0][WaitW-1:0] below;

  always_comb begin : below_sums
    below[0] = '0;
    for (int unsigned j = 0; j < N; j++) begin
      below[j+1] = below[j] + WaitW'(turn_len_i[j]);
    end
  end

  for (genvar i = 0; i < N; i++) begin : gen_owed
    logic [WaitW-1:0] owed;  // acks owed to the requesters from the holder up to i

    always_comb begin : owed_sum
      if (holder_idx == IdxW'(i)) begin
        owed = '0;
      end else if (holder_idx < IdxW'(i)) begin
        owed = below[i] - below[holder_idx] - WaitW'(count_i);
      end else begin
        owed = below[N] - below[holder_idx] + below[i] - WaitW'(count_i);
      end
    end

    assign owed_ok[i] = (wait_i[i] + owed) <= wait_max_i[i];
  end

  a_aid_armed :
  assert property (@(posedge clk_i) first_i || armed_i);
  a_aid_weight :
  assert property (@(posedge clk_i) !on_i || !restart_i);
  a_aid_mask :
  assert property (@(posedge clk_i) !on_i || mask_ok);
  a_aid_turn :
  assert property (@(posedge clk_i) !on_i || turn_ok);
  a_aid_owed :
  assert property (@(posedge clk_i) !on_i || (owed_ok == '1));

endmodule

`default_nettype wire
