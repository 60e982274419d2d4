// RAS unit checker, bound to hce_ras.
//
// Function: the error log writes at most one record per cycle and never holds more than
// RAS_LOG_DEPTH records; every counter only grows (saturating at its maximum) until CNT_CLEAR;
// the log arbiter's grant is one-hot or zero and goes to a non-empty event FIFO; a cause bit
// rises only in the cycle after an event that sets it; the error interrupt pulse follows an
// enabled cause only; an injection register is disarmed the cycle after its access, so one arm
// injects one access. Input-only. Latency and handshakes: none.

`default_nettype none

module hce_ras_chk #(
    parameter int unsigned NumEv   = 9,
    parameter int unsigned NumCnt  = 17,
    parameter int unsigned NumRams = 7
) (
    input wire logic clk_i,
    input wire logic rst_ni,
    // Log and arbiter
    input wire logic log_write_i,  // arbiter grant
    input wire logic [$clog2(hce_pkg::RAS_LOG_DEPTH+1)-1:0] log_level_i,
    input wire logic [NumEv-1:0] arb_gnt_i,
    input wire logic [NumEv-1:0] fifo_valid_i,
    // Counters
    input wire logic [NumCnt-1:0][hce_pkg::RAS_CNT_W-1:0] cnt_i,
    input wire logic cnt_clear_i,
    // Cause and interrupt
    input wire logic [10:0] cause_i,
    input wire logic [10:0] cause_set_i,
    input wire logic [10:0] cause_en_i,
    input wire logic irq_i,
    // Injection registers
    input wire logic [NumRams-1:0] inj_armed_i,
    input wire logic [NumRams-1:0] inj_done_i
);

  import hce_pkg::*;

  // The checks start at the first reset, armed at its falling edge or at a clock edge while it
  // is low: a reset low from time 0 (a synchronized reset whose flop starts at 0) has no falling
  // edge, and before the first reset the unit's state is not defined. The initial value is the
  // point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  a_log_level_max :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(log_level_i) <= RAS_LOG_DEPTH)
  else $error("error log level %0d above its depth", log_level_i);

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(arb_gnt_i))
  else $error("log arbiter grant not one-hot");

  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (chk_off) (arb_gnt_i & ~fifo_valid_i) == '0)
  else $error("log arbiter grant to an empty event FIFO");

  a_write_is_grant :
  assert property (@(posedge clk_i) disable iff (chk_off) log_write_i == (arb_gnt_i != '0))
  else $error("a log write without a grant, or a grant not written");

  for (genvar k = 0; k < NumCnt; k++) begin : gen_cnt
    a_cnt_monotonic :
    assert property (@(posedge clk_i) disable iff (chk_off) !$past(
        cnt_clear_i
    ) && $past(
        rst_ni
    ) |-> cnt_i[k] >= $past(
        cnt_i[k]
    ))
    else $error("counter %0d decreased without CNT_CLEAR", k);

    a_cnt_cleared :
    assert property (@(posedge clk_i) disable iff (chk_off) $past(
        cnt_clear_i
    ) && $past(
        rst_ni
    ) |-> cnt_i[k] == '0)
    else $error("counter %0d not cleared by CNT_CLEAR", k);
  end

  for (genvar b = 0; b < 11; b++) begin : gen_cause
    a_cause_set_by_event :
    assert property (@(posedge clk_i) disable iff (chk_off) $past(
        rst_ni
    ) && cause_i[b] && !$past(
        cause_i[b]
    ) |-> $past(
        cause_set_i[b]
    ))
    else $error("RAS_CAUSE bit %0d set without its event", b);
  end

  a_irq_enabled_cause :
  assert property (@(posedge clk_i) disable iff (chk_off) $past(
      rst_ni
  ) && irq_i |-> $past(
      (cause_set_i & cause_en_i) != '0
  ))
  else $error("error interrupt pulse without an enabled cause");

  for (genvar r = 0; r < NumRams; r++) begin : gen_inj
    a_inj_once :
    assert property (@(posedge clk_i) disable iff (chk_off)
        inj_armed_i[r] && inj_done_i[r] |=> !inj_armed_i[r])
    else $error("injection register %0d still armed after its injected access", r);

    c_inj_done :
    cover property (@(posedge clk_i) disable iff (chk_off) inj_armed_i[r] && inj_done_i[r]);
  end

endmodule

`default_nettype wire
