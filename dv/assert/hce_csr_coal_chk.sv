// Interrupt coalescing checker, bound to hce_csr_coal.
//
// Function: the queue manager reports at most one record per cycle (one-hot or zero across
// queues and kinds); a record with an error status sets its queue's IRQ_STATUS.CQ bit in the
// same cycle (errors are never coalesced); a set without a record report needs a tick of the
// timers in that cycle (the time-out rule); COUNT 0 or 1 sets the bit in the cycle of every
// FLAG_IRQ record of queue 0.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_csr_coal_chk #(
    parameter int unsigned NumQueues = 8
) (
    input wire logic                 clk_i,
    input wire logic                 rst_ni,
    input wire logic [NumQueues-1:0] rec_irq_i,  // record with FLAG_IRQ and ST_OK
    input wire logic [NumQueues-1:0] rec_err_i,  // record with another status
    input wire logic                 tick_i,     // timer tick of this cycle
    input wire logic [          7:0] count0_i,   // IRQ_COAL.COUNT of queue 0
    input wire logic [NumQueues-1:0] set_i       // IRQ_STATUS.CQ set pulses
);

  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rec_irq_i, rec_err_i}))
  else $error("hce_csr_coal_chk: more than one record report in a cycle");

  a_error_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rec_err_i != '0) |=> ((set_i & $past(
      rec_err_i
  )) == $past(
      rec_err_i
  )))
  else $error("hce_csr_coal_chk: an error record did not set its interrupt at once");

  a_set_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((set_i & ~$past(
      rec_irq_i | rec_err_i
  )) != '0) |-> $past(
      tick_i
  ))
  else $error("hce_csr_coal_chk: interrupt set without a record or a timer tick");

  a_count_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rec_irq_i[0] && (count0_i <= 8'd1)) |-> set_i[0])
  else $error("hce_csr_coal_chk: COUNT 0 or 1 and a FLAG_IRQ record did not set the bit");

endmodule

`default_nettype wire
