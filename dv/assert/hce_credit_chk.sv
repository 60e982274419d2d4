// Credit counter checker, bound to hce_credit_cnt.
//
// Function: checks that no credit is taken when none is free and none is returned past MaxCredits
// (a take and a give in one cycle cancel), that the count stays within 0 .. MaxCredits, is
// MaxCredits after a reset, moves by give - take each cycle (unchanged, saturated, after a
// protocol error), and that avail_i is count_i != 0. Input-only. Latency and handshakes:
// none. No property is checked at the first clock edge, where a simulator may see the random
// initial values before the reset and the inputs are driven.

`default_nettype none

module hce_credit_chk #(
    parameter int unsigned MaxCredits = 4,  // credits out of reset
    parameter int unsigned CountW     = 3   // count width
) (
    input wire logic              clk_i,    // clock
    input wire logic              rst_ni,   // reset, active low
    input wire logic              take_i,   // credit used
    input wire logic              give_i,   // credit returned
    input wire logic              avail_i,  // credit free
    input wire logic [CountW-1:0] count_i   // credits free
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

  localparam logic [CountW-1:0] FullCount = CountW'(MaxCredits);

  // Last cycle's inputs, in explicit registers so that the rules are one directive (a directive
  // costs the simulator a check per evaluation).
  logic              last_on_q;  // last cycle checked
  logic              last_reset_q;  // last cycle in reset (armed): the count is MaxCredits now
  logic              last_take_q;
  logic              last_give_q;
  logic [CountW-1:0] last_count_q;
  logic              take_none;  // a take with no credit free (and no give)
  logic              give_over;  // a give past MaxCredits (and no take)
  logic              now_ok;  // this cycle's rules: no take_none, no give_over, range, avail
  logic              step_ok;  // the count moved by last cycle's give - take, or reset

  always @(posedge clk_i) begin
    last_on_q    <= !chk_off;
    last_reset_q <= chk_armed && chk_off;
    last_take_q  <= take_i;
    last_give_q  <= give_i;
    last_count_q <= count_i;
  end

  assign take_none = take_i && !give_i && (count_i == '0);
  assign give_over = give_i && !take_i && (count_i == FullCount);
  assign now_ok = !take_none && !give_over && (count_i <= FullCount) &&
      (avail_i == (count_i != '0));
  always_comb begin
    step_ok = 1'b1;
    if (last_reset_q) begin
      step_ok = count_i == FullCount;
    end else if (last_on_q) begin
      if (last_take_q && !last_give_q && (last_count_q != '0)) begin
        step_ok = count_i == last_count_q - 1'b1;
      end else if (last_give_q && !last_take_q && (last_count_q != FullCount)) begin
        step_ok = count_i == last_count_q + 1'b1;
      end else begin
        // Both, neither, or a protocol error (the count saturates).
        step_ok = count_i == last_count_q;
      end
    end
  end

  a_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) now_ok && step_ok)
  else
    $error(
        "%s",
        $sampled(
            take_none
        ) ? "credit taken with none free" : $sampled(
            give_over
        ) ? "credit returned past MaxCredits" : ($sampled(
            count_i
        ) > FullCount) ? "credit count above max" : !$sampled(
            step_ok
        ) ? "credit count not moved by give - take, or not MaxCredits after reset" :
            "avail does not match count"
    );

  // Cover points (collected with --coverage-user): every credit in use (the limit), and a take
  // and a give in one cycle.
  c_exhausted :
  cover property (@(posedge clk_i) disable iff (chk_off) count_i == '0);
  c_take_give :
  cover property (@(posedge clk_i) disable iff (chk_off) take_i && give_i);

endmodule

`default_nettype wire
