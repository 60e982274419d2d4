// Chain value and midstate registers of the chain and tree sequencer.
//
// Function: the chain value register (64 bytes) takes every stream beat of a chain job by
// shifting it in at the top (the first chain value, the last n bytes of the stream, ends
// right-aligned), the final state of every step or node from the core, truncated by position
// (SHA-256: H0..H7 of job lane 0 in the low halves, big-endian; SHA-512: H0..H7 big-endian;
// SHAKE256: lanes 0..7 little-endian, FIPS 202 section B.1), left-aligned, and a carried leaf
// of a tree job. It gives its bytes to the template image and one output beat at a time. The
// midstate register keeps the prefix pass's chaining words (as the core offers them) and
// presents them whole to the core's one-cycle midstate port (or takes another lane's midstate
// register, lane 1 of a split tree), or the chaining words of a context slot one at a time
// (SEQ_PRE_CTX: SHA-256 words in bits 31:0). cap_o gives the offered state in
// digest order in the capture cycle (the step control's capture patch). A SHA-256-only
// instance (Sha256Only, job lane 1) keeps 32 value bytes and the low 32-bit half of each
// midstate word; its other bytes and halves read as zero.
// Latency: the shift and the captures take effect at the next edge; reads are combinational.
// Handshakes: none (strobes of the step control, at most one per cycle per register).

`default_nettype none

module hce_seq_val #(
    parameter bit Sha256Only = 1'b0,  // job lane 1: SHA-256 values and midstates only
    localparam int unsigned Bytes = Sha256Only ? hce_seq_pkg::VAL1_BYTES :
                                                 hce_seq_pkg::VAL_BYTES,  // value bytes kept
    localparam int unsigned MidW = Sha256Only ? hce_pkg::LANE_W / 2 : hce_pkg::LANE_W
) (
    input wire logic clk_i,  // eclk
    input wire hce_seq_pkg::seq_fn_e fn_i,  // hash function of the job
    // Stream beat shifted in
    input wire logic shift_i,
    input wire logic [hce_pkg::EBEAT_W-1:0] shift_data_i,
    input wire logic [hce_pkg::EKEEP_CNT_W-1:0] shift_keep_i,  // 0 to 8 bytes
    // Final state of a pass
    input wire logic cap_i,  // into the chain value register
    input wire logic xor_i,  // XMSS form: XORed into the chain value register (a bitmask)
    input wire logic mid_cap_i,  // into the midstate register
    input wire logic mid_load_i,  // mid_load_val_i into the midstate register
    input wire logic [hce_seq_pkg::MID_WORDS-1:0][hce_pkg::LANE_W-1:0] mid_load_val_i,
    input wire logic mid_wr_i,  // one chaining word of a context slot into the midstate register
    input wire hce_core_pkg::core_state_word_t mid_wr_word_i,
    input wire logic load_i,  // a value (a carried leaf) into the value register
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] load_val_i,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] state_i,
    // Reads
    output logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] val_o,
    input wire logic [$clog2(hce_seq_pkg::VAL_BEATS)-1:0] beat_idx_i,
    output logic [hce_pkg::EBEAT_W-1:0] beat_data_o,
    output logic [hce_seq_pkg::MID_WORDS-1:0][hce_pkg::LANE_W-1:0] mid_o,
    output logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] cap_o  // state_i in digest order, truncated
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  logic [VAL_BYTES-1:0][7:0] cap_bytes;
  logic [Bytes-1:0][7:0] val_q;
  logic [Bytes-1:0][7:0] val_d;
  logic [MID_WORDS-1:0][MidW-1:0] mid_q;

  // Final state bytes in digest order.
  always_comb begin : capture_order
    cap_bytes = '0;
    for (int unsigned i = 0; i < MID_WORDS; i++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        unique case (fn_i)
          SFN_SHA256: begin
            if (j < 4) begin
              cap_bytes[4*i+j] = state_i[i][31-8*j-:8];
            end
          end
          SFN_SHA512: cap_bytes[8*i+j] = state_i[i][63-8*j-:8];
          default: cap_bytes[8*i+j] = state_i[i][8*j+:8];
        endcase
      end
    end
  end

  // Shift by keep bytes: byte k takes byte k + keep, or beat byte k + keep - Bytes.
  always_comb begin : value_next
    val_d = val_q;
    if (cap_i) begin
      val_d = cap_bytes[Bytes-1:0];
    end else if (xor_i) begin
      val_d = val_q ^ cap_bytes[Bytes-1:0];
    end else if (load_i) begin
      val_d = load_val_i[Bytes-1:0];
    end else if (shift_i) begin
      for (int unsigned k = 0; k < Bytes; k++) begin
        for (int unsigned s = 1; s <= EBEAT_BYTES; s++) begin
          if (shift_keep_i == EKEEP_CNT_W'(s)) begin
            if (k + s < Bytes) begin
              val_d[k] = val_q[k+s];
            end else begin
              val_d[k] = shift_data_i[8*(k+s-Bytes)+:8];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : value_reg
    if (cap_i || xor_i || load_i || shift_i) begin
      val_q <= val_d;
    end
  end

  always_ff @(posedge clk_i) begin : mid_reg
    for (int unsigned w = 0; w < MID_WORDS; w++) begin
      if (mid_cap_i) begin
        mid_q[w] <= state_i[w][MidW-1:0];
      end else if (mid_load_i) begin
        mid_q[w] <= mid_load_val_i[w][MidW-1:0];
      end else if (mid_wr_i && (mid_wr_word_i.idx == LANE_IDX_W'(w))) begin
        mid_q[w] <= mid_wr_word_i.data[MidW-1:0];
      end
    end
  end

  always_comb begin : reads
    val_o = '0;
    val_o[Bytes-1:0] = val_q;
    mid_o = '0;
    for (int unsigned w = 0; w < MID_WORDS; w++) begin
      mid_o[w][MidW-1:0] = mid_q[w];
    end
  end

  assign beat_data_o = EBEAT_W'(val_o[EBEAT_BYTES*beat_idx_i+:EBEAT_BYTES]);
  assign cap_o       = cap_bytes;

  // The word's last flag is the step control's.
  logic unused_word;

  assign unused_word = mid_wr_word_i.last;

  // A SHA-256-only instance drops the value bytes and midstate halves it never holds.
  if (Sha256Only) begin : gen_unused
    logic unused_val;

    always_comb begin : unused_bits
      unused_val = ^{load_val_i[VAL_BYTES-1:Bytes], mid_wr_word_i.data[LANE_W-1:MidW]};
      for (int unsigned w = 0; w < MID_WORDS; w++) begin
        unused_val = unused_val ^ (^mid_load_val_i[w][LANE_W-1:MidW]);
      end
    end
  end

endmodule

`default_nettype wire
