// Context store: save buffer of one engine.
//
// Function: the tail words of the running part (the bytes past its last whole block), 21 words
// of 64 bits in flops, written in order from word 0 with the bytes past each word's keep count
// cleared, read by the commit at rd_idx_i; zero_i clears every word and the write position.
// The buffer holds session data, so it is reset and zeroized after every part.
// Latency: a word written is readable in the next cycle; the read is combinational.
// Handshakes: tail_valid_i is taken in the cycle it is high (no ready); words past the 21st
// are dropped (a part never has more: the largest rate less one byte).

`default_nettype none

module hce_ctx_sbuf (
    input  wire logic                                      clk_i,         // eclk
    input  wire logic                                      rst_ni,        // reset, active low
    // Tail words of the running part
    input  wire logic                                      tail_valid_i,
    input  wire hce_pkg::ebeat_t                           tail_i,
    // Commit read and clear
    input  wire logic            [                    4:0] rd_idx_i,      // partial word index
    output logic                 [hce_pkg::CTX_WORD_W-1:0] rd_data_o,
    input  wire logic                                      zero_i         // clear every word
);

  import hce_pkg::*;

  localparam int unsigned IdxW = 5;

  if (CTX_PART_WORDS >= (1 << IdxW)) begin : gen_words_check
    $error("hce_ctx_sbuf: CTX_PART_WORDS must fit the 5-bit word index");
  end

  logic [      IdxW-1:0] wr_idx_q;
  logic [CTX_WORD_W-1:0] tail_masked;
  logic [CTX_WORD_W-1:0] buf_q       [CTX_PART_WORDS];

  // Bytes past the word's count are cleared, so that the slot stores zeros past part_bytes.
  always_comb begin : tail_mask
    tail_masked = '0;
    for (int unsigned b = 0; b < EBEAT_BYTES; b++) begin
      if (EKEEP_CNT_W'(b) < tail_i.keep) begin
        tail_masked[8*b+:8] = tail_i.data[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_idx_reg
    if (!rst_ni) begin
      wr_idx_q <= '0;
    end else if (zero_i) begin
      wr_idx_q <= '0;
    end else if (tail_valid_i && (wr_idx_q < IdxW'(CTX_PART_WORDS))) begin
      wr_idx_q <= wr_idx_q + 1'b1;
    end
  end

  for (genvar i = 0; i < CTX_PART_WORDS; i++) begin : gen_word
    logic word_we;

    assign word_we = tail_valid_i && (32'(wr_idx_q) == i);

    always_ff @(posedge clk_i or negedge rst_ni) begin : word_reg
      if (!rst_ni) begin
        buf_q[i] <= '0;
      end else if (zero_i) begin
        buf_q[i] <= '0;
      end else if (word_we) begin
        buf_q[i] <= tail_masked;
      end
    end
  end

  assign rd_data_o = (32'(rd_idx_i) < CTX_PART_WORDS) ? buf_q[rd_idx_i] : '0;

  logic unused_tail;

  assign unused_tail = ^{tail_i.last, tail_i.poison, tail_i.lane};

endmodule

`default_nettype wire
