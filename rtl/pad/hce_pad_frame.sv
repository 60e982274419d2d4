// Block framer of one framing lane: packer words in, padded block words in core order out.
//
// Function: counts the words of the block, forwards packer words, zero-fills to the block end
// after a fill marker (bytepad), and after the pad marker places the first padding byte right
// after the last byte, zeros, and either the SHA-2 length field in the last one or two words
// (FIPS 180-4 section 5.1; a new block when the field does not fit) or the final 1 of pad10*1
// in bit 7 of the block's last byte (FIPS 202 section 5.1). The length field is the pass's bit
// count: a registered count of full words (chunked, exact in every cycle) and the
// final word's bytes, zero-extended to 64 or 128 bits. SHA-2 words are byte-reversed (big-endian);
// Keccak lanes pass in stream (little-endian) order. A session pass (cfg_i.nopad) has no
// padding: its whole blocks go to the core, msg_last on the last of them, and the words of
// the block that pass_bytes_i leaves incomplete go to the tail port (the save buffer); a
// prefix of pre_bytes_i bytes before the message (the bytepad blocks of cSHAKE and KMAC) is
// framed as in any pass, zero fill included, and counted apart from pass_bytes_i. A
// session pass cut short by a failed lane (its pad marker before the tail) zero-fills the
// block and ends it with msg_last, so that the core's pass and the squeeze status still come.
// Latency: none (the word is built from the packer's registered word); one word per cycle.
// Handshakes: pk_valid_i/pk_ready_o from the packer; out_valid_o/out_ready_i to the lane
// multiplexer; tail_valid_o always taken. pass_start_i arms the framer for a pass; done_o is
// high after the word with msg_last has left. clr_i (abort) returns the framer to idle.

`default_nettype none

module hce_pad_frame
  import hce_pad_pkg::*;
#(
    // 29-bit chunks of the SHA-2 word count above its low 6 bits: 4 for the whole 122-bit
    // count of a session, fewer where no pass has a length base (see "SHA-2 length" below)
    parameter int unsigned CountChunks = 4
) (
    input  wire logic                    clk_i,           // eclk
    input  wire logic                    rst_ni,          // eclk reset, active low
    input  wire logic                    clr_i,           // abort: back to idle, nothing sent
    input  wire logic                    pass_start_i,    // pulse: a pass starts in this lane
    input  wire frame_cfg_t              cfg_i,           // block framing of the pass
    // Packer words
    input  wire logic                    pk_valid_i,      // word present
    output logic                         pk_ready_o,      // word taken
    input  wire logic       [WORD_W-1:0] pk_data_i,       // byte 0 in 7:0, zero above cnt
    input  wire logic       [ CNT_W-1:0] pk_cnt_i,        // valid bytes 0..8
    input  wire mark_e                   pk_mark_i,       // marker ending the run
    // Block words
    output logic                         out_valid_o,     // word present
    input  wire logic                    out_ready_i,     // word taken
    output logic            [WORD_W-1:0] out_data_o,      // word in core order
    output logic                         out_blk_last_o,
    output logic                         out_msg_last_o,
    output logic                         done_o,          // the pass's final word has left
    // Session pass (cfg_i.nopad): bytes of the pass, and the tail words to the save buffer
    input  wire logic       [ LEN_W-1:0] pass_bytes_i,
    input  wire logic       [ LEN_W-1:0] pre_bytes_i,     // prefix bytes before the message
    output logic                         tail_valid_o,
    output logic            [WORD_W-1:0] tail_data_o,     // stream order, zero above cnt
    output logic            [ CNT_W-1:0] tail_cnt_o
);

  // Framer states.
  typedef enum logic [2:0] {
    FR_IDLE  = 3'd0,  // no pass
    FR_DATA  = 3'd1,  // forwarding packer words
    FR_ZFILL = 3'd2,  // zero words to the block end (bytepad)
    FR_PADB  = 3'd3,  // the padding byte goes at byte 0 of this word
    FR_TAIL  = 3'd4,  // zero words, then the length field or the final bit
    FR_DONE  = 3'd5   // final word sent
  } fr_state_e;

  // SHA-2 word count: a low chunk and CountChunks chunks above it (see "SHA-2 length").
  localparam int unsigned WcntLoW = 6;  // bits of the low chunk: a carry every 64 words
  localparam int unsigned WcntMaxChunks = 4;  // chunks of the whole 122-bit count
  localparam int unsigned WcntChunkW = (BASE_W - WcntLoW) / WcntMaxChunks;  // bits of each
  localparam int unsigned WcntChunks = CountChunks;  // chunks above the low chunk
  localparam int unsigned WcntCountW = WcntLoW + WcntChunks * WcntChunkW;  // count bits
  localparam int unsigned WcntOnesW = (WcntChunks > 1) ? WcntChunks - 1 : 1;

  if (WcntLoW + WcntMaxChunks * WcntChunkW != BASE_W) begin : gen_wcnt_check
    $error("hce_pad_frame: the word count above the low chunk must split into equal chunks");
  end
  if (CountChunks < 1 || CountChunks > WcntMaxChunks) begin : gen_chunks_check
    $error("hce_pad_frame: CountChunks must be 1 to %0d, got %0d", WcntMaxChunks, CountChunks);
  end

  fr_state_e                  fr_state_q;
  fr_state_e                  fr_state_d;
  logic      [    BLKW_W-1:0] fr_widx_q;  // word index in the block
  logic      [    BLKW_W-1:0] fr_widx_d;
  logic                       fr_final_q;  // the block in FR_TAIL is the pass's final block
  logic                       fr_final_d;
  logic      [WcntCountW-1:0] fr_wcnt_q;  // full words of the session (SHA-2 length)
  logic      [WcntCountW-1:0] fr_wcnt_d;
  logic      [     OFF_W-1:0] fr_tailb_q;  // bytes of the final partial word (SHA-2 length)
  logic      [     OFF_W-1:0] fr_tailb_d;
  logic                       fr_cnt_en;

  logic                       fr_fire;  // output word taken
  logic                       fr_blk_end;  // this word is the block's last
  logic      [    BLKW_W-1:0] fr_len_words;  // words of the length field (0 for Keccak)
  logic                       fr_fits;  // a padding byte at this index leaves room for the length
  logic      [    WORD_W-1:0] fr_word;  // word in stream order
  logic                       fr_padb_here;  // this word carries the padding byte
  logic      [     OFF_W-1:0] fr_padb_pos;  // its byte position
  logic                       fr_final_word;  // this word carries msg_last
  logic                       fr_len_word;  // this word is a length word (already big-endian)
  logic      [  LEN128_W-1:0] fr_bit_len;  // length field of the pass, in bits
  logic      [    BLKW_W-1:0] fr_last_idx;  // index of the block's last word

  assign fr_last_idx  = cfg_i.blk_words - BLKW_ONE;
  assign fr_blk_end   = (fr_widx_q == fr_last_idx);
  assign fr_len_words = cfg_i.sha2 ? (cfg_i.len128 ? BLKW_TWO : BLKW_ONE) : '0;
  assign fr_fits      = (fr_widx_q < (cfg_i.blk_words - fr_len_words));
  assign fr_bit_len   = LEN128_W'({fr_wcnt_q, fr_tailb_q, 3'b000});
  assign fr_fire      = out_valid_o && out_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Session pass without padding: bytes left, tail diversion, final whole block
  // ---------------------------------------------------------------------------------------------
  logic [  LEN_W:0] np_left_q;  // bytes of the pass not yet framed
  logic [  LEN_W:0] np_left_d;
  logic             np_div_q;  // the rest of the pass goes to the tail port
  logic             np_fin_q;  // the block being framed is the pass's last whole block
  logic [      8:0] np_blk_bytes;
  logic             np_div;  // this word goes to the tail port
  logic             np_fin;  // this word's block is the last whole block
  logic             np_word;  // a packer word is framed in FR_DATA this cycle
  logic             np_blk_start;
  logic             np_cut_word;  // the pad marker of a failed pass, in a block sent to the core
  logic             np_cut_q;  // zero-filling the block of a failed pass: msg_last at its end
  logic             np_cut_d;

  // Prefix of a session's OP_INIT (bytepad blocks): its bytes are counted down apart, and the
  // message's decisions start once they are all framed and the zero fill after them is done
  // (np_arm). The prefix's last block is the pass's last block sent to the core when the
  // message has less than a block: that word carries msg_last (np_pre_fin).
  logic [LEN_W-1:0] np_pre_q;  // prefix bytes not yet framed
  logic             np_pend_q;  // the prefix's last fill marker is not taken yet
  logic             np_pre_last;  // the packer word holds the prefix's last bytes (or none)
  logic             np_arm;  // the message's decisions apply
  logic             np_pre_end;  // this word is in the prefix's last block, past its bytes
  logic             np_pre_fin;

  assign np_pre_last = np_pend_q && pk_valid_i && (np_pre_q == LEN_W'(pk_cnt_i));
  assign np_arm = !np_pend_q && (fr_state_q != FR_ZFILL);
  assign np_pre_end = ((fr_state_q == FR_ZFILL) && !np_pend_q) ||
      ((fr_state_q == FR_DATA) && np_pre_last);
  assign np_pre_fin = cfg_i.nopad && !np_arm && np_pre_end &&
      (np_left_q < (LEN_W + 1)'(np_blk_bytes));

  // At each block start the bytes left decide: fewer than a block, the rest is the tail;
  // fewer than two blocks, this block is the last one sent to the core.
  assign np_blk_bytes = {1'b0, cfg_i.blk_words, 3'b000};
  assign np_blk_start = (fr_widx_q == '0);
  assign np_div = cfg_i.nopad && np_arm &&
      (np_div_q || (np_blk_start && (np_left_q < (LEN_W + 1)'(np_blk_bytes))));
  assign np_fin = np_arm &&
      (np_blk_start ? (np_left_q < (LEN_W + 1)'({np_blk_bytes, 1'b0})) : np_fin_q);
  assign np_word = (fr_state_q == FR_DATA) && pk_valid_i && pk_ready_o;
  // A pass that is not cut has its pad marker in the tail (or after its last whole block).
  assign np_cut_word = cfg_i.nopad && (fr_state_q == FR_DATA) && pk_valid_i &&
      (pk_mark_i == MARK_PAD) && !np_div;

  assign tail_valid_o = np_word && np_div && (pk_cnt_i != CNT_ZERO);
  assign tail_data_o = pk_data_i;
  assign tail_cnt_o = pk_cnt_i;
  assign np_left_d = np_left_q - (LEN_W + 1)'(pk_cnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : np_reg
    if (!rst_ni) begin
      np_left_q <= '0;
      np_div_q  <= 1'b0;
      np_fin_q  <= 1'b0;
    end else if (pass_start_i) begin
      np_left_q <= {1'b0, pass_bytes_i};
      np_div_q  <= 1'b0;
      np_fin_q  <= 1'b0;
    end else if (np_word && np_arm) begin
      np_left_q <= np_left_d;
      np_div_q  <= np_div;
      np_fin_q  <= np_fin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : np_pre_reg
    if (!rst_ni) begin
      np_pre_q  <= '0;
      np_pend_q <= 1'b0;
    end else if (clr_i) begin
      np_pre_q  <= '0;
      np_pend_q <= 1'b0;
    end else if (pass_start_i) begin
      np_pre_q  <= pre_bytes_i;
      np_pend_q <= cfg_i.nopad && (pre_bytes_i != '0);
    end else if (np_word && np_pend_q) begin
      np_pre_q  <= np_pre_q - LEN_W'(pk_cnt_i);
      np_pend_q <= !(np_pre_last && (pk_mark_i == MARK_FILL));
    end
  end

  // Output word and its flags, by state.
  always_comb begin
    out_valid_o   = 1'b0;
    pk_ready_o    = 1'b0;
    fr_word       = '0;
    fr_padb_here  = 1'b0;
    fr_padb_pos   = '0;
    fr_len_word   = 1'b0;
    fr_final_word = 1'b0;
    unique case (fr_state_q)
      FR_DATA: begin
        // A fill marker with no bytes at a block start adds nothing: the run was aligned.
        // A session pass's tail words leave on the tail port, which is always ready.
        out_valid_o = pk_valid_i && !np_div &&
                      !((pk_mark_i == MARK_FILL) && (pk_cnt_i == '0) && (fr_widx_q == '0));
        pk_ready_o = out_ready_i || !out_valid_o;
        fr_word = pk_data_i;
        if (cfg_i.nopad) begin
          fr_final_word = 1'b0;
        end else if ((pk_mark_i == MARK_PAD) && (pk_cnt_i != CNT_WORD)) begin
          fr_padb_here  = 1'b1;
          fr_padb_pos   = pk_cnt_i[OFF_W-1:0];
          fr_final_word = !cfg_i.sha2 && fr_blk_end;
        end
      end
      FR_ZFILL: begin
        out_valid_o = 1'b1;
      end
      FR_PADB: begin
        out_valid_o   = 1'b1;
        fr_padb_here  = 1'b1;
        fr_final_word = !cfg_i.sha2 && fr_blk_end;
      end
      FR_TAIL: begin
        out_valid_o   = 1'b1;
        fr_final_word = fr_final_q && fr_blk_end;
        if (fr_final_q && cfg_i.sha2) begin
          if (fr_blk_end) begin
            fr_len_word = 1'b1;
            fr_word     = fr_bit_len[WORD_W-1:0];
          end else if (cfg_i.len128 && (fr_widx_q == (cfg_i.blk_words - BLKW_TWO))) begin
            fr_len_word = 1'b1;
            fr_word     = fr_bit_len[LEN128_W-1:WORD_W];
          end
        end
      end
      default: begin
      end
    endcase
    if (fr_padb_here) begin
      fr_word = fr_word | (WORD_W'(cfg_i.pad_byte) << {fr_padb_pos, 3'b000});
    end
    // The final 1 of pad10*1 is bit 7 of the last byte of the rate.
    if (fr_final_word && !cfg_i.sha2) begin
      fr_word[WORD_W-1] = 1'b1;
    end
  end

  assign out_data_o = (cfg_i.sha2 && !fr_len_word) ? bswap64(fr_word) : fr_word;
  assign out_blk_last_o = fr_blk_end;
  assign out_msg_last_o = cfg_i.nopad ?
      (fr_blk_end && (np_fin || np_cut_word || np_cut_q || np_pre_fin)) : fr_final_word;
  assign done_o = (fr_state_q == FR_DONE);

  // Next state.
  always_comb begin
    fr_state_d = fr_state_q;
    fr_final_d = fr_final_q;
    np_cut_d   = np_cut_q;
    unique case (fr_state_q)
      FR_IDLE, FR_DONE: begin
        if (pass_start_i) begin
          fr_state_d = FR_DATA;
        end
      end
      FR_DATA: begin
        if (cfg_i.nopad) begin
          // No padding: the pass ends with the word that carries the pad marker; a prefix's
          // fill marker zero-fills its block as in any pass.
          if (np_word && (pk_mark_i == MARK_PAD)) begin
            fr_state_d = (np_cut_word && !fr_blk_end) ? FR_ZFILL : FR_DONE;
            np_cut_d   = np_cut_word && !fr_blk_end;
          end else if (fr_fire && (pk_mark_i == MARK_FILL) && !fr_blk_end) begin
            fr_state_d = FR_ZFILL;
          end
        end else if (fr_fire) begin
          unique case (pk_mark_i)
            MARK_FILL: fr_state_d = fr_blk_end ? FR_DATA : FR_ZFILL;
            MARK_PAD: begin
              if (pk_cnt_i == CNT_WORD) begin
                fr_state_d = FR_PADB;
              end else if (fr_final_word) begin
                fr_state_d = FR_DONE;
              end else begin
                // Keccak: the final bit is in this block. SHA-2: the length field is in this
                // block if the padding byte left room for it, else in a new block.
                fr_state_d = FR_TAIL;
                fr_final_d = !cfg_i.sha2 || fr_fits || fr_blk_end;
              end
            end
            default: begin
            end
          endcase
        end
      end
      FR_ZFILL: begin
        if (fr_fire && fr_blk_end) begin
          fr_state_d = np_cut_q ? FR_DONE : FR_DATA;
          np_cut_d   = 1'b0;
        end
      end
      FR_PADB: begin
        if (fr_fire) begin
          fr_state_d = fr_final_word ? FR_DONE : FR_TAIL;
          fr_final_d = !cfg_i.sha2 || fr_fits || fr_blk_end;
        end
      end
      FR_TAIL: begin
        if (fr_fire) begin
          if (fr_final_word) begin
            fr_state_d = FR_DONE;
          end else if (fr_blk_end) begin
            fr_final_d = 1'b1;
          end
        end
      end
      default: begin
        fr_state_d = FR_IDLE;
      end
    endcase
  end

  // Word index in the block.
  always_comb begin
    fr_widx_d = fr_widx_q;
    if (pass_start_i) begin
      fr_widx_d = '0;
    end else if (fr_fire || (np_word && np_div)) begin
      fr_widx_d = fr_blk_end ? '0 : (fr_widx_q + BLKW_ONE);
    end
  end

  // SHA-2 length: full words counted one at a time, the final partial word's bytes kept apart.
  // The word count (WcntCountW bits: 122 for CountChunks = 4) is a low chunk (WcntLoW bits) and
  // WcntChunks chunks above it of WcntChunkW bits each, so that no single-cycle path runs
  // through more than one chunk: a counted word increments the low chunk, and chunk k takes a
  // carry in the same cycle when the low chunk and every chunk below k are all ones. The
  // chunks' all-ones flags are registers (fr_wcnt_ones_q), one cycle behind the count, which is
  // exact where they are used: a carry needs the low chunk all ones, and after a carry the low
  // chunk is zero, so no carry follows a change of a chunk in the next cycle; after a pass
  // start's load the flags are taken from the loaded value. The count is therefore exact in
  // every cycle. The low chunk is small so that passes of more than 2^WcntLoW words make
  // carries in simulation. A count narrower than BASE_W loads the low bits of the length base:
  // it serves a lane whose passes have none and whose pass bytes, below 2^LEN_W, fit in its
  // words (hce_pad_wcnt_chk asserts both: the base's bits above the count are zero at each
  // load, and the count never wraps).
  typedef logic [WcntChunks-1:0][WcntChunkW-1:0] wcnt_hi_t;  // the chunks above the low chunk
  typedef logic [WcntOnesW-1:0][WcntChunkW-1:0] wcnt_base_t;  // ... below the top one

  logic fr_wcnt_word;  // a full word is counted this cycle
  logic [WcntLoW-1:0] fr_wcnt_lo_inc;  // low chunk plus one
  logic fr_wcnt_lo_ones;  // low chunk all ones
  wcnt_hi_t fr_wcnt_hi_q;  // the chunks above the low chunk
  logic [WcntChunks-1:0][WcntChunkW-1:0] fr_wcnt_hi_inc;  // ... each plus one
  wcnt_base_t fr_wcnt_base_hi;  // ... below the top, as loaded
  logic [WcntChunks-1:0] fr_wcnt_cy;  // chunks that take a carry this cycle
  logic [WcntOnesW-1:0] fr_wcnt_ones_q;  // chunks below the top all ones, a cycle ago
  logic [WcntOnesW-1:0] fr_wcnt_ones_d;

  assign fr_wcnt_word = fr_fire && (fr_state_q == FR_DATA) && (pk_cnt_i == CNT_WORD);
  assign fr_wcnt_hi_q = wcnt_hi_t'(fr_wcnt_q[WcntCountW-1:WcntLoW]);

  // A one-chunk count has no chunk below the top: no flag, and no base bits for one.
  if (WcntChunks > 1) begin : gen_base_hi
    assign fr_wcnt_base_hi = wcnt_base_t'(cfg_i.len_base[WcntCountW-WcntChunkW-1:WcntLoW]);
  end else begin : gen_no_base_hi
    logic unused_ones;
    assign fr_wcnt_base_hi = '0;
    assign fr_wcnt_ones_d  = '0;
    assign unused_ones     = ^{fr_wcnt_base_hi, fr_wcnt_ones_q};
  end

  // The length base's bits above a narrower count are zero (hce_pad_wcnt_chk asserts it).
  if (WcntCountW < BASE_W) begin : gen_base_unused
    logic unused_base_hi;
    assign unused_base_hi = ^cfg_i.len_base[BASE_W-1:WcntCountW];
  end

  hce_inc_prefix #(
      .Width(WcntLoW)
  ) u_wcnt_lo_inc (
      .a_i    (fr_wcnt_q[WcntLoW-1:0]),
      .sum_o  (fr_wcnt_lo_inc),
      .carry_o(fr_wcnt_lo_ones)
  );

  for (genvar k = 0; k < WcntChunks; k++) begin : gen_wcnt_chunk
    hce_inc_prefix #(
        .Width(WcntChunkW)
    ) u_inc (
        .a_i    (fr_wcnt_hi_q[k]),
        .sum_o  (fr_wcnt_hi_inc[k]),
        // verilator lint_off PINCONNECTEMPTY
        // carry out: the registered all-ones flag below stands in for it
        .carry_o()
        // verilator lint_on PINCONNECTEMPTY
    );

    // Chunk k carries with the low chunk and every chunk below it all ones.
    if (k == 0) begin : gen_first
      assign fr_wcnt_cy[k] = fr_wcnt_word && fr_wcnt_lo_ones;
    end else begin : gen_next
      assign fr_wcnt_cy[k] = fr_wcnt_word && fr_wcnt_lo_ones && (fr_wcnt_ones_q[k-1:0] == '1);
    end

    // The top chunk's flag would carry into nothing: the count wraps past any pass.
    if (k < WcntChunks - 1) begin : gen_ones
      assign fr_wcnt_ones_d[k] = pass_start_i ? (fr_wcnt_base_hi[k] == '1) :
                                                (fr_wcnt_hi_q[k] == '1);
    end
  end

  always_comb begin
    fr_wcnt_d  = fr_wcnt_q;
    fr_tailb_d = fr_tailb_q;
    fr_cnt_en  = 1'b0;
    if (pass_start_i) begin
      fr_wcnt_d  = WcntCountW'(cfg_i.len_base);
      fr_tailb_d = '0;
      fr_cnt_en  = 1'b1;
    end else if (fr_fire && (fr_state_q == FR_DATA)) begin
      fr_cnt_en = 1'b1;
      if (fr_wcnt_word) begin
        fr_wcnt_d[WcntLoW-1:0] = fr_wcnt_lo_inc;
        for (int unsigned k = 0; k < WcntChunks; k++) begin
          if (fr_wcnt_cy[k]) begin
            fr_wcnt_d[WcntLoW+k*WcntChunkW+:WcntChunkW] = fr_wcnt_hi_inc[k];
          end
        end
      end else begin
        fr_tailb_d = pk_cnt_i[OFF_W-1:0];
      end
    end
  end

  // Registers. The abort clear wins over every transition.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_state_q <= FR_IDLE;
      fr_widx_q  <= '0;
      fr_final_q <= 1'b0;
      np_cut_q   <= 1'b0;
    end else if (clr_i) begin
      fr_state_q <= FR_IDLE;
      fr_widx_q  <= '0;
      fr_final_q <= 1'b0;
      np_cut_q   <= 1'b0;
    end else begin
      fr_state_q <= fr_state_d;
      fr_widx_q  <= fr_widx_d;
      fr_final_q <= fr_final_d;
      np_cut_q   <= pass_start_i ? 1'b0 : np_cut_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_wcnt_q  <= '0;
      fr_tailb_q <= '0;
    end else if (fr_cnt_en) begin
      fr_wcnt_q  <= fr_wcnt_d;
      fr_tailb_q <= fr_tailb_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_wcnt_ones_q <= '0;
    end else begin
      fr_wcnt_ones_q <= fr_wcnt_ones_d;
    end
  end

endmodule

`default_nettype wire
