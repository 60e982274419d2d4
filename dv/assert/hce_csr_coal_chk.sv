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

  // Every input is registered here first and the properties read only these registers: the
  // record reports and the set pulses are combinational from different register stages, and
  // the simulator's sampling of such a mix in one property is not consistent.
  logic [NumQueues-1:0] irq_q;
  logic [NumQueues-1:0] err_q;
  logic [NumQueues-1:0] set_q;
  logic                 tick_q;
  logic [          7:0] count0_q;
  logic                 live_q;  // the registers hold a cycle out of reset

  // Armed at a clock edge inside the first reset: before it, the simulator's random initial
  // values can give clock edges with rst_ni high. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit                   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= chk_armed;
    end
  end

  always_ff @(posedge clk_i) begin
    irq_q    <= rec_irq_i;
    err_q    <= rec_err_i;
    set_q    <= set_i;
    tick_q   <= tick_i;
    count0_q <= count0_i;
  end

  a_one_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed) live_q |-> $onehot0(
      {irq_q, err_q}
  ))
  else $error("hce_csr_coal_chk: more than one record report in a cycle");

  a_error_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed)
      live_q |-> ((set_q & err_q) == err_q))
  else $error("hce_csr_coal_chk: an error record did not set its interrupt at once");

  a_set_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed)
                   (live_q && ((set_q & ~(irq_q | err_q)) != '0)) |-> tick_q)
  else $error("hce_csr_coal_chk: interrupt set without a record or a timer tick");

  a_count_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed)
                   (live_q && irq_q[0] && (count0_q <= 8'd1)) |-> set_q[0])
  else $error("hce_csr_coal_chk: COUNT 0 or 1 and a FLAG_IRQ record did not set the bit");

endmodule

`default_nettype wire
