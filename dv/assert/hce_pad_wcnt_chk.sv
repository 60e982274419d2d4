// Word count checker of the block framer (hce_pad_frame): the chunked count is exact.
//
// Function: bound to hce_pad_frame. A counted full word adds exactly one to the word count
// (CountW bits, 122 for the whole count) in the next cycle, whatever chunks carry; the chunks'
// registered all-ones flags equal the chunks' values whenever a carry can use them (a counted
// word with the low chunk all ones); the count never wraps, and a pass start never loads a
// length base with bits above the count. Input-only. Latency and handshakes: none. No property
// is checked at the first clock edge, where a simulator may see the random initial values
// before the reset.

`default_nettype none

module hce_pad_wcnt_chk #(
    parameter int unsigned CountW = 122,  // bits of the word count
    parameter int unsigned LoW    = 6,    // bits of the low chunk
    parameter int unsigned Chunks = 4,    // chunks above the low chunk
    parameter int unsigned ChunkW = 29,   // bits of each of them
    parameter int unsigned BaseW  = 122   // bits of the length base
) (
    input wire logic              clk_i,    // eclk
    input wire logic              rst_ni,   // reset, active low
    input wire logic              load_i,   // a pass start loads the count
    input wire logic              word_i,   // a full word is counted
    input wire logic [CountW-1:0] count_i,  // the word count
    input wire logic [Chunks-1:0] ones_i,   // chunks all ones, a cycle ago
    input wire logic [ BaseW-1:0] base_i    // length base loaded at a pass start
);

  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  localparam int unsigned OnesW = (Chunks > 1) ? Chunks - 1 : 1;

  logic [OnesW-1:0] ones_now;  // the chunks below the top all ones in this cycle
  logic             lo_ones;  // the low chunk all ones
  logic             base_fits;  // the length base has no bit above the count

  if (Chunks > 1) begin : gen_ones
    for (genvar k = 0; k < Chunks - 1; k++) begin : gen_chunk
      assign ones_now[k] = count_i[LoW+k*ChunkW+:ChunkW] == '1;
    end
  end else begin : gen_no_ones
    assign ones_now = '0;
  end

  if (BaseW > CountW) begin : gen_base_hi
    assign base_fits = base_i[BaseW-1:CountW] == '0;
  end else begin : gen_base_all
    assign base_fits = 1'b1;
  end

  assign lo_ones = count_i[LoW-1:0] == '1;

  a_wcnt_step :
  assert property (@(posedge clk_i) disable iff (chk_off) word_i && !load_i |=> count_i == $past(
      count_i
  ) + CountW'(1))
  else $error("word count did not step by one on a counted word");

  a_wcnt_ones_fresh :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_i && !load_i && lo_ones |-> ones_i == ones_now)
  else $error("word count carry used a stale all-ones flag: %b, chunks %b", ones_i, ones_now);

  a_wcnt_no_wrap :
  assert property (@(posedge clk_i) disable iff (chk_off) word_i && !load_i |-> count_i != '1)
  else $error("word count wrapped past its %0d bits", CountW);

  a_wcnt_base_fits :
  assert property (@(posedge clk_i) disable iff (chk_off) load_i |-> base_fits)
  else $error("length base %h does not fit the %0d-bit word count", base_i, CountW);

  c_wcnt_carry :
  cover property (@(posedge clk_i) disable iff (chk_off) word_i && !load_i && lo_ones);

endmodule

`default_nettype wire
