// Credit counter checker, bound to hce_credit_cnt.
//
// Function: checks that no credit is taken when none is free and none is returned past
// MaxCredits (a take and a give in one cycle cancel), that the count stays within
// 0 .. MaxCredits, moves by give - take each cycle, and that avail_i is
// count_i != 0. Input-only. Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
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

  localparam logic [CountW-1:0] FullCount = CountW'(MaxCredits);

  property p_take_needs_credit;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) take_i && !give_i |-> count_i != '0;
  endproperty

  property p_give_within_max;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      give_i && !take_i |-> count_i != FullCount;
  endproperty

  property p_count_in_range;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) count_i <= FullCount;
  endproperty

  property p_take_step;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      take_i && !give_i && (count_i != '0) |=> count_i == $past(
        count_i
    ) - 1'b1;
  endproperty

  property p_give_step;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      give_i && !take_i && (count_i != FullCount) |=> count_i == $past(
        count_i
    ) + 1'b1;
  endproperty

  property p_hold;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) take_i == give_i |=> $stable(
        count_i
    );
  endproperty

  property p_avail;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) avail_i == (count_i != '0);
  endproperty

  a_take_needs_credit :
  assert property (p_take_needs_credit)
  else $error("credit taken with none free");
  a_give_within_max :
  assert property (p_give_within_max)
  else $error("credit returned past MaxCredits");
  a_count_in_range :
  assert property (p_count_in_range)
  else $error("credit count above max");
  a_take_step :
  assert property (p_take_step)
  else $error("credit count not decremented");
  a_give_step :
  assert property (p_give_step)
  else $error("credit count not incremented");
  a_hold :
  assert property (p_hold)
  else $error("credit count changed without a net take/give");
  a_avail :
  assert property (p_avail)
  else $error("avail does not match count");


  // Cover points (collected with --coverage-user): every credit in use (the limit), and a take
  // and a give in one cycle.
  c_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) count_i == '0);
  c_take_give :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) take_i && give_i);

endmodule

`default_nettype wire
