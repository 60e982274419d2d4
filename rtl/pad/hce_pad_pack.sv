// Byte packer of one framing lane: chunks of 0 to 8 bytes in, 64-bit words out.
//
// Function: two stages. The chunk register takes one chunk (bytes 0 .. cnt-1 of its data, or a
// fill or pad marker with no bytes); the holding stage appends the registered chunk's bytes to
// a 16-byte holding register, in the cycle where the oldest 8 bytes leave if they do, and
// presents the oldest 8 bytes as a word once 8 are held. A marker flushes the held bytes: the
// last word of the run leaves with 0 to 8 bytes and carries the marker. Bytes above the held
// count are always zero, so a flushed word is zero-filled.
// Timing: the byte shift of the holding stage is by the registered held count (two shifts, by
// count and by count - 8, selected by the output handshake at the end of the cycle).
// Latency: a chunk is in the output word two cycles after it is accepted; 8 bytes a cycle.
// Handshakes: in_valid_i/in_ready_o (in_ready_o is high while the chunk register is empty or
// moves on, which may depend on out_ready_i); out_valid_o/out_ready_i (out_valid_o and the
// word come from registers). clr_i empties both stages; it wins over both handshakes.

`default_nettype none

module hce_pad_pack
  import hce_pad_pkg::*;
(
    input  wire logic                clk_i,        // eclk
    input  wire logic                rst_ni,       // eclk reset, active low
    input  wire logic                clr_i,        // empty both stages
    // Input chunks
    input  wire logic                in_valid_i,   // chunk present
    output logic                     in_ready_o,   // chunk taken
    input  wire chunk_t              in_i,         // bytes, count and marker
    // Output words
    output logic                     out_valid_o,  // word present
    input  wire logic                out_ready_i,  // word taken
    output logic        [WORD_W-1:0] out_data_o,   // bytes, byte 0 in bits 7:0
    output logic        [ CNT_W-1:0] out_cnt_o,    // valid bytes 0..8
    output mark_e                    out_mark_o,   // marker of the run this word ends
    output logic                     empty_o       // nothing held, no flush pending
);

  localparam int unsigned HOLD_BYTES = 16;
  localparam int unsigned HOLD_W = 8 * HOLD_BYTES;
  localparam int unsigned HCNT_W = 5;  // held bytes 0..16
  localparam logic [HCNT_W-1:0] HCNT_WORD = 8;

  // Chunk register (stage 1)
  logic                pk_s1_valid_q;
  logic                pk_s1_valid_d;
  chunk_t              pk_s1_q;
  logic                pk_s1_load;  // input chunk taken
  logic                pk_s1_move;  // registered chunk enters the holding register
  // Holding register (stage 2)
  logic   [HOLD_W-1:0] pk_hold_q;
  logic   [HOLD_W-1:0] pk_hold_d;
  logic                pk_hold_en;
  logic   [HCNT_W-1:0] pk_cnt_q;
  logic   [HCNT_W-1:0] pk_cnt_d;
  mark_e               pk_flush_q;
  mark_e               pk_flush_d;

  logic                pk_full_word;  // 8 or more bytes held
  logic                pk_pop;  // output word taken
  logic                pk_take;  // the holding register can take the chunk
  logic                pk_push;  // byte chunk enters
  logic                pk_mark_in;  // marker enters
  logic   [WORD_W-1:0] pk_masked;  // chunk bytes above its count cleared
  logic   [HOLD_W-1:0] pk_at_cnt;  // chunk placed after the held bytes (no pop)
  logic   [HOLD_W-1:0] pk_at_cnt_m8;  // chunk placed after the held bytes left by a pop
  logic   [HOLD_W-1:0] pk_hold_pop;  // holding register after the pop

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  assign pk_full_word = (pk_cnt_q >= HCNT_WORD);
  assign out_valid_o  = pk_full_word || (pk_flush_q != MARK_NONE);
  assign out_data_o   = pk_hold_q[WORD_W-1:0];
  assign out_cnt_o    = pk_full_word ? CNT_WORD : CNT_W'(pk_cnt_q);
  assign out_mark_o   = (pk_cnt_q <= HCNT_WORD) ? pk_flush_q : MARK_NONE;
  assign empty_o      = (pk_cnt_q == '0) && (pk_flush_q == MARK_NONE) && !pk_s1_valid_q;
  assign pk_pop       = out_valid_o && out_ready_i;

  // The holding register takes a chunk while no flush is pending and the chunk fits after this
  // cycle's pop: 8 bytes or fewer held, or a word leaving.
  assign pk_take      = (pk_flush_q == MARK_NONE) && ((pk_cnt_q <= HCNT_WORD) || pk_pop);
  assign pk_s1_move   = pk_s1_valid_q && pk_take;
  assign in_ready_o   = !pk_s1_valid_q || pk_s1_move;
  assign pk_s1_load   = in_valid_i && in_ready_o;
  assign pk_push      = pk_s1_move && (pk_s1_q.mark == MARK_NONE);
  assign pk_mark_in   = pk_s1_move && (pk_s1_q.mark != MARK_NONE);

  // ---------------------------------------------------------------------------------------------
  // Chunk register
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pk_s1_valid_d = pk_s1_valid_q;
    if (pk_s1_load) begin
      pk_s1_valid_d = 1'b1;
    end else if (pk_s1_move) begin
      pk_s1_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Holding register: pop, then the chunk lands at the first free byte
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      pk_masked[8*b+:8] = (CNT_W'(b) < pk_s1_q.cnt) ? pk_s1_q.data[8*b+:8] : 8'h00;
    end
  end

  // Both placements come from registers; the pop selects one late in the cycle. A pop with a
  // chunk entering means 8 to 16 bytes were held, so count - 8 is 0 to 8.
  assign pk_at_cnt    = {{WORD_W{1'b0}}, pk_masked} << {pk_cnt_q, 3'b000};
  assign pk_at_cnt_m8 = {{WORD_W{1'b0}}, pk_masked} << {pk_cnt_q - HCNT_WORD, 3'b000};
  assign pk_hold_pop  = pk_pop ? {{WORD_W{1'b0}}, pk_hold_q[HOLD_W-1:WORD_W]} : pk_hold_q;

  always_comb begin
    pk_hold_d = pk_hold_pop;
    if (pk_push) begin
      pk_hold_d = pk_hold_pop | (pk_pop ? pk_at_cnt_m8 : pk_at_cnt);
    end
  end

  // Held bytes: minus the word that leaves (all of them for a flushed word), plus the chunk.
  always_comb begin
    pk_cnt_d = pk_cnt_q;
    if (pk_pop) begin
      pk_cnt_d = pk_full_word ? (pk_cnt_q - HCNT_WORD) : '0;
    end
    if (pk_push) begin
      pk_cnt_d = pk_cnt_d + HCNT_W'(pk_s1_q.cnt);
    end
  end

  assign pk_hold_en = pk_pop || pk_push || clr_i;

  // Flush marker: set by a marker chunk, cleared when the word that carries it leaves.
  always_comb begin
    pk_flush_d = pk_flush_q;
    if (pk_mark_in) begin
      pk_flush_d = pk_s1_q.mark;
    end else if (pk_pop && (out_mark_o != MARK_NONE)) begin
      pk_flush_d = MARK_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_s1_valid_q <= 1'b0;
      pk_cnt_q      <= '0;
      pk_flush_q    <= MARK_NONE;
    end else if (clr_i) begin
      pk_s1_valid_q <= 1'b0;
      pk_cnt_q      <= '0;
      pk_flush_q    <= MARK_NONE;
    end else begin
      pk_s1_valid_q <= pk_s1_valid_d;
      pk_cnt_q      <= pk_cnt_d;
      pk_flush_q    <= pk_flush_d;
    end
  end

  // Chunk register: datapath, loaded with each accepted chunk, cleared with the lane.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_s1_q <= '0;
    end else if (pk_s1_load || clr_i) begin
      pk_s1_q <= clr_i ? '0 : in_i;
    end
  end

  // The holding register is datapath but is reset and cleared: its zero bytes above the count
  // are relied on, and a cleared lane must not keep key bytes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_hold_q <= '0;
    end else if (pk_hold_en) begin
      pk_hold_q <= clr_i ? '0 : pk_hold_d;
    end
  end

endmodule

`default_nettype wire
