// Word count and order checker, bound to hce_fifo_sync and hce_reg_slice.
//
// Function: counts the words the cell holds from its two handshakes alone (input less output,
// zero after clr_i or a reset) and checks that no word is taken while Depth words are held, that
// no word leaves while none is held (with Bypass, except a word that passes an empty cell in the
// cycle it is offered, which must then be that word), that in_ready_i is "fewer than Depth held"
// and out_valid_i "a word held" (with Bypass, or a word offered, not flushed), that level_i equals
// the count (CheckLevel), and that a tracked word leaves in order and unchanged: a word taken
// while pick_i is high and no word is tracked is recorded with the count of words ahead of it;
// each output handshake moves it one place, and the output handshake that finds none ahead must
// show the recorded word; a flush drops it. The bind ties pick_i high (the next word is tracked
// as soon as the last one has left); the formal proofs (dv/formal) leave it free, so every word
// at every position is tracked. Input-only. Latency and handshakes: none. No property is checked
// at the first clock edge, where a simulator may see the random initial values before the reset.

`default_nettype none

module hce_order_chk #(
    parameter int unsigned Width      = 1,     // bits per word
    parameter int unsigned Depth      = 2,     // words the cell holds
    parameter bit          Bypass     = 1'b0,  // 1: an empty cell passes the offered word through
    parameter bit          CheckLevel = 1'b0,  // 1: level_i is checked against the count
    parameter int unsigned LevelW     = 2      // level width, at least $clog2(Depth + 1)
) (
    input wire logic              clk_i,        // cell clock
    input wire logic              rst_ni,       // cell reset, active low
    input wire logic              clr_i,        // flush: the cell is empty after this edge
    input wire logic              pick_i,       // track the next word taken
    input wire logic              in_valid_i,   // input valid
    input wire logic              in_ready_i,   // input ready
    input wire logic [ Width-1:0] in_data_i,    // input word
    input wire logic              out_valid_i,  // output valid
    input wire logic              out_ready_i,  // output ready
    input wire logic [ Width-1:0] out_data_i,   // output word
    /* verilator lint_off UNUSEDSIGNAL */
    // level_i is read only when CheckLevel is set.
    input wire logic [LevelW-1:0] level_i       // words held, as the cell reports them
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

  logic in_hs;
  logic out_hs;

  assign in_hs  = in_valid_i && in_ready_i;
  assign out_hs = out_valid_i && out_ready_i;

  // Words held, from the handshakes alone.
  logic [LevelW-1:0] held_q;

  always @(posedge clk_i) begin
    if (chk_off || clr_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + LevelW'(in_hs) - LevelW'(out_hs);
    end
  end

  // Tracked word: its value and the words ahead of it.
  logic              trk_q;
  logic [ Width-1:0] trk_data_q;
  logic [LevelW-1:0] trk_ahead_q;
  logic              trk_start;  // the word taken now is tracked
  logic              trk_pass;  // ... and leaves in the same cycle, through an empty cell
  logic              trk_out;  // the tracked word leaves now

  assign trk_start = pick_i && in_hs && !clr_i && !trk_q;
  assign trk_pass  = trk_start && out_hs && (held_q == '0);
  assign trk_out   = trk_q && out_hs && (trk_ahead_q == '0);

  always @(posedge clk_i) begin
    if (chk_off || clr_i || trk_out) begin
      trk_q <= 1'b0;
    end else if (trk_start && !trk_pass) begin
      trk_q       <= 1'b1;
      trk_data_q  <= in_data_i;
      trk_ahead_q <= held_q - LevelW'(out_hs);
    end else if (trk_q && out_hs) begin
      trk_ahead_q <= trk_ahead_q - 1'b1;
    end
  end

  // One directive for the count and flag rules and one for the order (a directive costs the
  // simulator a check per evaluation, and every FIFO and slice has this checker).
  logic passing;  // an empty cell shows the offered word
  logic no_overflow;
  logic no_underflow;
  logic flags_ok;
  logic level_ok;
  logic order_ok;

  assign passing = Bypass && in_valid_i && !clr_i;
  assign no_overflow = !(in_hs && (held_q == FullLevel));
  assign no_underflow = !(out_hs && (held_q == '0) && !(passing && in_hs));
  assign flags_ok     = (in_ready_i == (held_q != FullLevel)) &&
      (out_valid_i == ((held_q != '0) || passing));
  assign level_ok = !CheckLevel || (level_i == held_q);
  assign order_ok     = (!trk_out || (out_data_i == trk_data_q)) &&
      (!(out_valid_i && (held_q == '0)) || (out_data_i == in_data_i)) &&
      (!trk_q || (trk_ahead_q < held_q));

  a_count :
  assert property (@(posedge clk_i) disable iff (chk_off)
      no_overflow && no_underflow && flags_ok && level_ok)
  else
    $error(
        "%s",
        !$sampled(
            no_overflow
        ) ? "word taken while full" : !$sampled(
            no_underflow
        ) ? "word out while empty" : !$sampled(
            flags_ok
        ) ? "ready or valid does not match the words held" : "level does not match the words held"
    );

  a_order :
  assert property (@(posedge clk_i) disable iff (chk_off) order_ok)
  else $error("word out of order or changed");

  // Cover point (collected with --coverage-user): a tracked word out behind others.
  c_order_behind :
  cover property (@(posedge clk_i) disable iff (chk_off) trk_out && (held_q > LevelW'(1)));

endmodule

`default_nettype wire
