// FIFO occupancy checker, bound to the FIFO common cells.
//
// Function: checks that a FIFO never takes a push while full or a pop while empty, that its
// level stays within 0 .. Depth, and, with ExactLevel, that the level moves by
// exactly push - pop each cycle, that clr_i empties it and that wr_ready_i and rd_valid_i
// follow the level. Push, pop and level are checked one cycle late and only while en_i has
// been high for two cycles, so a side of an asynchronous FIFO can mask the cycles in which
// its view of the other pointer is being cleared. Input-only. Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
// initial values before the reset and the inputs are driven.

`default_nettype none

module hce_fifo_chk #(
    parameter int unsigned Depth      = 4,  // FIFO words
    parameter int unsigned LevelW     = 3,  // level width
    parameter bit          ExactLevel = 1   // level, ready and valid exact (synchronous FIFO)
) (
    input wire logic              clk_i,       // FIFO clock (of the side checked)
    input wire logic              rst_ni,      // FIFO reset, active low
    input wire logic              en_i,        // level meaningful this cycle
    /* verilator lint_off UNUSEDSIGNAL */
    // clr_i, wr_ready_i and rd_valid_i are read only when ExactLevel is set.
    input wire logic              clr_i,       // synchronous flush
    input wire logic              push_i,      // word written
    input wire logic              pop_i,       // word read
    input wire logic [LevelW-1:0] level_i,     // words held
    input wire logic              wr_ready_i,  // write side ready (ExactLevel only)
    input wire logic              rd_valid_i   // read side valid (ExactLevel only)
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  property p_no_push_when_full;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) en_i && $past(
        en_i
    ) && $past(
        push_i
    ) |-> $past(
        level_i
    ) < FullLevel;
  endproperty

  property p_no_pop_when_empty;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) en_i && $past(
        en_i
    ) && $past(
        pop_i
    ) |-> $past(
        level_i
    ) != '0;
  endproperty

  property p_level_in_range;
    @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) en_i && $past(
        en_i
    ) |-> $past(
        level_i
    ) <= FullLevel;
  endproperty

  a_no_push_when_full :
  assert property (p_no_push_when_full)
  else $error("FIFO push while full");
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty)
  else $error("FIFO pop while empty");
  a_level_in_range :
  assert property (p_level_in_range)
  else $error("FIFO level above Depth");

  if (ExactLevel) begin : gen_exact

    property p_level_step;
      @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) !clr_i |=> level_i == $past(
          level_i
      ) + LevelW'($past(
          push_i
      )) - LevelW'($past(
          pop_i
      ));
    endproperty

    property p_clr_empties;
      @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) clr_i |=> level_i == '0;
    endproperty

    property p_ready_is_not_full;
      @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) wr_ready_i == (level_i != FullLevel);
    endproperty

    property p_valid_is_not_empty;
      @(posedge clk_i) disable iff (!rst_ni || ($time == 0)) rd_valid_i == (level_i != '0);
    endproperty

    a_level_step :
    assert property (p_level_step)
    else $error("FIFO level not push - pop");
    a_clr_empties :
    assert property (p_clr_empties)
    else $error("FIFO not empty after clr");
    a_ready_is_not_full :
    assert property (p_ready_is_not_full)
    else $error("FIFO ready does not match level");
    a_valid_is_not_empty :
    assert property (p_valid_is_not_empty)
    else $error("FIFO valid does not match level");

  end


  // Cover points (collected with --coverage-user): the FIFO full, and a push and a pop in one
  // cycle.
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      en_i && (level_i == FullLevel));
  c_push_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) en_i && push_i && pop_i);

endmodule

`default_nettype wire
