// FIFO occupancy checker, bound to the FIFO common cells.
//
// Function: checks that a FIFO never takes a push while full or a pop while empty, that its level
// stays within 0 .. Depth, and, with ExactLevel, that the level moves by exactly push - pop each
// cycle, that clr_i empties it and that wr_ready_i and rd_valid_i follow the level. Push, pop and
// level are checked one cycle late and only while en_i has been high for two cycles, so a side of
// an asynchronous FIFO can mask the cycles in which its view of the other pointer is being cleared.
// Input-only. Latency and handshakes: none. No property is checked at the first clock edge, where a
// simulator may see the random initial values before the reset and the inputs are driven.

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

  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  // Last cycle's inputs, in explicit registers so that each rule group is one directive (a
  // directive costs the simulator a check per evaluation, and every FIFO has this checker).
  logic              last_on_q;  // last cycle checked (not off, en_i high)
  logic              last_clr_q;
  logic              last_push_q;
  logic              last_pop_q;
  logic [LevelW-1:0] last_level_q;
  logic              push_full;  // last cycle pushed while full
  logic              pop_empty;  // last cycle popped while empty
  logic              over_depth;  // last cycle's level above Depth

  always @(posedge clk_i) begin
    last_on_q    <= !chk_off && en_i;
    last_clr_q   <= clr_i;
    last_push_q  <= push_i;
    last_pop_q   <= pop_i;
    last_level_q <= level_i;
  end

  assign push_full  = last_push_q && (last_level_q >= FullLevel);
  assign pop_empty  = last_pop_q && (last_level_q == '0);
  assign over_depth = last_level_q > FullLevel;

  a_level_ok :
  assert property (@(posedge clk_i) disable iff (chk_off)
      !(en_i && last_on_q) || (!push_full && !pop_empty && !over_depth))
  else
    $error(
        "%s",
        $sampled(
            push_full
        ) ? "FIFO push while full" : $sampled(
            pop_empty
        ) ? "FIFO pop while empty" : "FIFO level above Depth"
    );

  if (ExactLevel) begin : gen_exact
    logic level_step_ok;  // level moved by last cycle's push - pop, or to 0 after a clear
    logic ready_ok;  // wr_ready_i is not full
    logic valid_ok;  // rd_valid_i is not empty

    assign level_step_ok = !last_on_q || (last_clr_q ? (level_i == '0) :
        (level_i == last_level_q + LevelW'(last_push_q) - LevelW'(last_pop_q)));
    assign ready_ok = wr_ready_i == (level_i != FullLevel);
    assign valid_ok = rd_valid_i == (level_i != '0);

    a_level_exact :
    assert property (@(posedge clk_i) disable iff (chk_off) level_step_ok && ready_ok && valid_ok)
    else
      $error(
          "%s",
          !$sampled(
              level_step_ok
          ) ? ($sampled(
              last_clr_q
          ) ? "FIFO not empty after clr" : "FIFO level not push - pop") : !$sampled(
              ready_ok
          ) ? "FIFO ready does not match level" : "FIFO valid does not match level"
      );
  end

  // Cover points (collected with --coverage-user): the FIFO full, and a push and a pop in one
  // cycle.
  c_full :
  cover property (@(posedge clk_i) disable iff (chk_off) en_i && (level_i == FullLevel));
  c_push_pop :
  cover property (@(posedge clk_i) disable iff (chk_off) en_i && push_i && pop_i);

endmodule

`default_nettype wire
