// Commit byte count of the session control: the restored count plus the part's length.
//
// Function: sum_o = cnt_i + len_i (128-bit count, 32-bit length), with the carry split at the
// length's width. While load_i (the header's hand-over; cnt_i and len_i are stable from then
// until the commit) the low word's add and, per SUM_CHUNK_W-bit chunk of the upper word, its
// increment (the common cells' parallel-prefix incrementer) and all-ones flag are registered;
// after the registers the carry into each chunk (the flags of the chunks below it) selects the
// incremented chunk or cnt_i's own, so that no path crosses more than one chunk in a cycle.
// Latency: sum_o is valid from the cycle after the last load_i cycle. Handshakes: none.

`default_nettype none

module hce_pad_sess_cnt (
    input  wire logic                          clk_i,   // eclk
    input  wire logic                          rst_ni,  // eclk reset, active low
    input  wire logic                          load_i,  // register the partial sums
    input  wire logic [hce_pkg::CTX_CNT_W-1:0] cnt_i,   // restored count, stable after load_i
    input  wire logic [    hce_pkg::LEN_W-1:0] len_i,   // the part's bytes, stable after load_i
    output logic      [hce_pkg::CTX_CNT_W-1:0] sum_o    // cnt_i + len_i
);

  localparam int unsigned CNT_W = hce_pkg::CTX_CNT_W;
  localparam int unsigned LEN_W = hce_pkg::LEN_W;
  localparam int unsigned SUM_HI_W = CNT_W - LEN_W;  // count bits above a length
  localparam int unsigned SUM_CHUNK_W = 32;  // bits per chunk of the upper word's increment
  localparam int unsigned SUM_CHUNKS = SUM_HI_W / SUM_CHUNK_W;

  if ((SUM_CHUNKS < 2) || (SUM_CHUNKS * SUM_CHUNK_W != SUM_HI_W)) begin : gen_chunk_check
    $error("hce_pad_sess_cnt: the count bits above a length must be two or more whole chunks");
  end

  logic [LEN_W:0] sum_lo_q;  // low word of the count plus the length, with its carry
  logic [SUM_CHUNKS-1:0][SUM_CHUNK_W-1:0] sum_chunk;  // cnt_i's upper word, per chunk
  logic [SUM_CHUNKS-1:0][SUM_CHUNK_W-1:0] sum_chunk_inc;
  logic [SUM_CHUNKS-1:0] sum_chunk_ones;
  logic [SUM_CHUNKS-1:0][SUM_CHUNK_W-1:0] sum_chunk_inc_q;  // each chunk plus one
  logic [SUM_CHUNKS-2:0] sum_chunk_ones_q;  // ... all ones, for the chunks below the top
  logic [SUM_CHUNKS-1:0] sum_chunk_cin;  // carry into each chunk of the upper word plus one
  logic [SUM_HI_W-1:0] sum_hi_inc;  // upper word of the count plus one

  for (genvar k = 0; k < SUM_CHUNKS; k++) begin : gen_sum_chunk
    assign sum_chunk[k] = cnt_i[LEN_W+k*SUM_CHUNK_W+:SUM_CHUNK_W];

    hce_inc_prefix #(
        .Width(SUM_CHUNK_W)
    ) u_cnt_inc (
        .a_i    (sum_chunk[k]),
        .sum_o  (sum_chunk_inc[k]),
        .carry_o(sum_chunk_ones[k])
    );

    if (k == 0) begin : gen_cin_first
      assign sum_chunk_cin[k] = 1'b1;
    end else begin : gen_cin_next
      assign sum_chunk_cin[k] = sum_chunk_cin[k-1] && sum_chunk_ones_q[k-1];
    end

    assign sum_hi_inc[k*SUM_CHUNK_W+:SUM_CHUNK_W] = sum_chunk_cin[k] ? sum_chunk_inc_q[k] :
        sum_chunk[k];
  end

  // The top chunk's all-ones flag carries into no chunk.
  logic unused_top_ones;

  assign unused_top_ones = sum_chunk_ones[SUM_CHUNKS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin : sum_reg
    if (!rst_ni) begin
      sum_lo_q         <= '0;
      sum_chunk_inc_q  <= '0;
      sum_chunk_ones_q <= '0;
    end else if (load_i) begin
      sum_lo_q         <= {1'b0, cnt_i[LEN_W-1:0]} + {1'b0, len_i};
      sum_chunk_inc_q  <= sum_chunk_inc;
      sum_chunk_ones_q <= sum_chunk_ones[SUM_CHUNKS-2:0];
    end
  end

  assign sum_o = {sum_lo_q[LEN_W] ? sum_hi_inc : cnt_i[CNT_W-1:LEN_W], sum_lo_q[LEN_W-1:0]};

endmodule

`default_nettype wire
