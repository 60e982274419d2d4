// Node FIFO checker, bound to every hce_seq_nfifo.
//
// Function: a push only with room for the node and a pop only of nodes held (the step
// controls' side of the FIFO's contract), the words held never above the FIFO's size and
// always W per node held. Input-only. Latency and handshakes: none. No property is checked at
// the first clock edge, where a simulator may see the random initial values before the reset.

`default_nettype none

module hce_seq_nfifo_chk #(
    parameter int unsigned Words = 16  // 64-bit words of the FIFO
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic [3:0] words_i,  // W, words of a node
    input wire logic push_i,
    input wire logic pop_i,
    input wire logic pop_two_i,
    input wire logic room_o,
    input wire logic [$clog2(Words+1)-1:0] ncnt_i,  // nodes held
    input wire logic [$clog2(Words+1)-1:0] wcnt_i  // words held
);

  // Off at the first clock edge (random initial values); a flop rather than a test of $time.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  a_push_room :
  assert property (@(posedge clk_i) disable iff (chk_off) push_i |-> room_o)
  else $error("node FIFO push with no room: %0d words held, node of %0d", wcnt_i, words_i);

  a_pop_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
      pop_i |-> 32'(ncnt_i) >= (pop_two_i ? 32'd2 : 32'd1))
  else $error("node FIFO pop of more nodes than the %0d held", ncnt_i);

  a_words_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (32'(wcnt_i) <= 32'(Words)) && (32'(wcnt_i) == 32'(ncnt_i) * 32'(words_i)))
  else $error("node FIFO holds %0d words for %0d nodes of %0d", wcnt_i, ncnt_i, words_i);

endmodule

`default_nettype wire
