// One completion record per descriptor per pass over the submission ring, bound to hce_top.
//
// Function: keeps one entry per (queue, sq_index): pending from the hand-over of the
// descriptor to the dispatcher until its completion record goes to the completion writer. A
// hand-over of a pending descriptor (handed on twice in one pass) or a record for a descriptor
// not pending (a second record, or a record for a descriptor never handed on) fails
// (programming guide, "Reset of one domain alone" and "Accounting").
// A reset of the bus domain clears every entry: the rings are set up again after it. A reset of
// the engine domain alone clears none: every job it ends still gets its one record.
// Input-only. Latency: a failure is reported one cycle after its handshake. Handshakes: none.

`default_nettype none

module hce_qmgr_once_chk #(
    parameter int unsigned NumQueues = 8  // queues of the configuration
) (
    input wire logic             clk_i,        // aclk
    input wire logic             rst_ni,       // aclk reset (synchronized)
    // Jobs handed to the dispatcher
    input wire logic             job_valid_i,
    input wire logic             job_ready_i,
    input wire hce_pkg::job_id_t job_id_i,
    // Records handed to the completion writer
    input wire logic             rec_valid_i,
    input wire logic             rec_ready_i,
    input wire hce_pkg::cpl_t    rec_i
);

  import hce_pkg::*;

  localparam int unsigned Entries = 1 << RING_IDX_W;
  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;  // array index

  // The initial value is the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  logic                  hand;
  logic                  rec;
  logic [   QUEUE_W-1:0] hand_queue;
  logic [RING_IDX_W-1:0] hand_idx;
  logic [   QUEUE_W-1:0] rec_queue;
  logic [RING_IDX_W-1:0] rec_idx;

  assign hand       = job_valid_i && job_ready_i && (32'(job_id_i.queue) < NumQueues);
  assign rec        = rec_valid_i && rec_ready_i && (32'(rec_i.queue) < NumQueues);
  assign hand_queue = job_id_i.queue;
  assign hand_idx   = job_id_i.sq_index;
  assign rec_queue  = rec_i.queue[QUEUE_W-1:0];
  assign rec_idx    = rec_i.sq_index;

  // An entry is pending when it holds the present reset epoch. A reset moves the epoch on,
  // which clears every entry at once: no loop over the array at a reset edge. Epoch 0 marks a
  // cleared entry and is never a present epoch. The array is read in this clocked block only,
  // never in an assertion, so the simulator keeps no sampled copy of it; the assertions read
  // one-bit results a cycle after the handshake they judge.
  /* verilator lint_off PROCASSINIT */
  int unsigned pend_epoch[NumQueues][Entries] = '{default: '{default: 0}};
  int unsigned epoch_q = 1;
  /* verilator lint_on PROCASSINIT */
  logic hand_dup_q;  // last cycle's hand-over found its entry pending
  logic rec_lost_q;  // last cycle's record found its entry not pending
  logic [QUEUE_W-1:0] hand_queue_q;
  logic [RING_IDX_W-1:0] hand_idx_q;
  logic [QUEUE_W-1:0] rec_queue_q;
  logic [RING_IDX_W-1:0] rec_idx_q;

  always @(posedge clk_i or negedge rst_ni) begin : pend_regs
    if (!rst_ni) begin
      epoch_q    <= (epoch_q == '1) ? 1 : epoch_q + 1;
      hand_dup_q <= 1'b0;
      rec_lost_q <= 1'b0;
    end else begin
      // Both look-ups see the entries before this cycle's updates.
      hand_dup_q <= hand && (pend_epoch[hand_queue[QIdxW-1:0]][hand_idx] == epoch_q);
      rec_lost_q <= rec && (pend_epoch[rec_queue[QIdxW-1:0]][rec_idx] != epoch_q);
      hand_queue_q <= hand_queue;
      hand_idx_q <= hand_idx;
      rec_queue_q <= rec_queue;
      rec_idx_q <= rec_idx;
      if (rec) begin
        pend_epoch[rec_queue[QIdxW-1:0]][rec_idx] <= 0;
      end
      if (hand) begin
        pend_epoch[hand_queue[QIdxW-1:0]][hand_idx] <= epoch_q;
      end
    end
  end

  a_once_handed :
  assert property (@(posedge clk_i) disable iff (chk_off) !hand_dup_q)
  else
    $error(
        "queue %0d sq_index %0d handed on again before its completion record",
        hand_queue_q,
        hand_idx_q
    );
  a_once_record :
  assert property (@(posedge clk_i) disable iff (chk_off) !rec_lost_q)
  else
    $error(
        "second completion record, or one never handed on: queue %0d sq_index %0d",
        rec_queue_q,
        rec_idx_q
    );
  a_record_queue :
  assert property (@(posedge clk_i) disable iff (chk_off)
      rec_valid_i |-> 32'(rec_i.queue) < NumQueues)
  else $error("completion record for queue %0d, which does not exist", rec_i.queue);

  // Cover point: a record (the checker saw traffic).
  c_record :
  cover property (@(posedge clk_i) disable iff (chk_off) rec);
endmodule

`default_nettype wire
