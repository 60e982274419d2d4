// Node FIFO of the chain and tree sequencer: the leaf pairs' parents of a SHA-256 tree job that
// runs in both lanes, from lane 1 (which hashes the leaf pairs) to lane 0 (which reduces them).
//
// Function: a circular buffer of Words 64-bit words; a node takes W = ceil(n / 8) consecutive
// words (1 to 4; bytes in memory order from the first word's byte 0), so it holds
// floor(Words / W) nodes (8 of 16 bytes, 4 of 32 bytes with 16 words). A push writes the W
// words of one node from lane 1's value register at once; the read gives the two oldest nodes
// as a pair, the oldest in bytes 0 to 31 of pair_o and the next in bytes 32 to 63 (the bytes of
// a node past its W words are zero); a pop takes one node (a carried last node) or two (a
// pair).
// Latency: a push or pop takes effect at the next edge; the read is combinational.
// Handshakes: none: push_i only with room_o high, pop_i only with enough nodes held (the step
// controls check both before they start the pass that pushes or the patch that pops).

`default_nettype none

module hce_seq_nfifo #(
    parameter int unsigned Words = 16,  // 64-bit words held
    localparam int unsigned CntW = $clog2(Words + 1)  // width of the node and word counts
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic clear_i,  // job start: empty
    input wire logic [3:0] words_i,  // W, 1 to 4, stable for the job
    // Write: one node value
    input wire logic push_i,
    input wire logic [hce_seq_pkg::NODE_BYTES-1:0][7:0] push_val_i,
    // Read: the two oldest nodes
    input wire logic pop_i,
    input wire logic pop_two_i,  // with pop_i: take two nodes
    output logic [2*hce_seq_pkg::NODE_BYTES-1:0][7:0] pair_o,
    output logic [CntW-1:0] count_o,  // nodes held
    output logic room_o  // a push fits
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  localparam int unsigned PtrW = $clog2(Words);
  localparam int unsigned NodeWords = NODE_BYTES / EBEAT_BYTES;  // words of the largest node

  if ((Words < 2 * NodeWords) || ((Words & (Words - 1)) != 0)) begin : gen_words_check
    $error("hce_seq_nfifo: Words must be a power of two holding at least two 32-byte nodes");
  end

  typedef logic [NodeWords-1:0][LANE_W-1:0] node_words_t;
  typedef logic [2*NODE_BYTES-1:0][7:0] pair_bytes_t;

  logic        [Words-1:0][LANE_W-1:0] mem_q;
  logic        [ PtrW-1:0]             rd_q;
  logic        [ PtrW-1:0]             wr_q;
  logic        [ CntW-1:0]             ncnt_q;  // nodes held
  logic        [ CntW-1:0]             ncnt_d;
  logic        [ CntW-1:0]             wcnt_q;  // words held
  logic        [ CntW-1:0]             wcnt_d;
  logic        [ PtrW-1:0]             w_step;  // W, as a pointer step
  logic        [ PtrW-1:0]             pop_step;  // words a pop takes: W or 2W
  node_words_t                         push_words;
  node_words_t [      1:0]             pair_words;

  assign w_step     = PtrW'(words_i);
  assign pop_step   = pop_two_i ? PtrW'({words_i, 1'b0}) : w_step;
  assign push_words = node_words_t'(push_val_i);
  assign count_o    = ncnt_q;
  assign room_o     = (32'(wcnt_q) + 32'(words_i)) <= 32'(Words);

  // Read: word k of the oldest node at rd + k, of the next at rd + W + k.
  always_comb begin : pair_read
    pair_words = '0;
    for (int unsigned k = 0; k < NodeWords; k++) begin
      if (4'(k) < words_i) begin
        pair_words[0][k] = mem_q[rd_q+PtrW'(k)];
        pair_words[1][k] = mem_q[rd_q+w_step+PtrW'(k)];
      end
    end
  end

  assign pair_o = pair_bytes_t'({pair_words[1], pair_words[0]});

  always_comb begin : count_next
    ncnt_d = ncnt_q;
    wcnt_d = wcnt_q;
    if (push_i) begin
      ncnt_d = ncnt_d + 1'b1;
      wcnt_d = wcnt_d + CntW'(words_i);
    end
    if (pop_i) begin
      ncnt_d = ncnt_d - (pop_two_i ? CntW'(2) : CntW'(1));
      wcnt_d = wcnt_d - CntW'(pop_step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pointer_reg
    if (!rst_ni) begin
      rd_q   <= '0;
      wr_q   <= '0;
      ncnt_q <= '0;
      wcnt_q <= '0;
    end else if (clear_i) begin
      rd_q   <= '0;
      wr_q   <= '0;
      ncnt_q <= '0;
      wcnt_q <= '0;
    end else begin
      ncnt_q <= ncnt_d;
      wcnt_q <= wcnt_d;
      if (push_i) begin
        wr_q <= wr_q + w_step;
      end
      if (pop_i) begin
        rd_q <= rd_q + pop_step;
      end
    end
  end

  // A push writes words wr .. wr + W - 1 with the node's words 0 .. W - 1.
  for (genvar e = 0; e < Words; e++) begin : gen_word
    logic [PtrW-1:0] k;  // word of the pushed node that lands here

    assign k = PtrW'(unsigned'(e)) - wr_q;

    always_ff @(posedge clk_i) begin : word_reg
      if (push_i && (32'(k) < 32'(words_i))) begin
        mem_q[e] <= push_words[k[1:0]];
      end
    end
  end

endmodule

`default_nettype wire
