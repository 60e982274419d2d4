// One completion record per descriptor per pass over the submission ring, bound to hce_top.
//
// Function: keeps one bit per (queue, sq_index): set when the queue manager hands the
// descriptor to the dispatcher, cleared when its completion record goes to the completion
// writer. A hand-over of a descriptor whose bit is set (handed on twice in one pass) or a
// record for a descriptor whose bit is clear (a second record, or a record for a descriptor
// never handed on) fails (programming guide, "Reset of one domain alone" and "Accounting").
// A reset of the bus domain clears every bit: the rings are set up again after it. A reset of
// the engine domain alone clears none: every job it ends still gets its one record.
// Input-only. Latency and handshakes: none.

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
  logic [   QUEUE_W-1:0] rec_queue;
  logic [RING_IDX_W-1:0] rec_idx;
  bit                    pend_q    [NumQueues][Entries];
  bit                    hand_pend;
  bit                    rec_pend;

  assign hand      = job_valid_i && job_ready_i && (32'(job_id_i.queue) < NumQueues);
  assign rec       = rec_valid_i && rec_ready_i && (32'(rec_i.queue) < NumQueues);
  assign rec_queue = rec_i.queue[QUEUE_W-1:0];
  assign rec_idx   = rec_i.sq_index;
  assign hand_pend = hand && pend_q[job_id_i.queue][job_id_i.sq_index];
  assign rec_pend  = rec && pend_q[rec_queue][rec_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin : pend_regs
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (int unsigned i = 0; i < Entries; i++) begin
          pend_q[q][i] <= 1'b0;
        end
      end
    end else begin
      if (rec) begin
        pend_q[rec_queue][rec_idx] <= 1'b0;
      end
      if (hand) begin
        pend_q[job_id_i.queue][job_id_i.sq_index] <= 1'b1;
      end
    end
  end

  a_once_handed :
  assert property (@(posedge clk_i) disable iff (chk_off) hand |-> !hand_pend)
  else
    $error(
        "queue %0d sq_index %0d handed on again before its completion record",
        job_id_i.queue,
        job_id_i.sq_index
    );
  a_once_record :
  assert property (@(posedge clk_i) disable iff (chk_off) rec |-> rec_pend)
  else
    $error(
        "second completion record, or one never handed on: queue %0d sq_index %0d",
        rec_queue,
        rec_idx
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
