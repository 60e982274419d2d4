// One framing lane: the segment sequence of a pass, its byte sources, the packer and the framer.
//
// Function: runs the enabled segments of the pass in stream order (hce_pad_pkg::seg_e): the
// HMAC key block, the cSHAKE/KMAC headers from registers, N, S and the message from the lane's
// stream (split at segment ends inside a beat), the KMAC key, the inner digest, right_encode(L)
// and the fill and pad markers; each source gives one chunk of up to 8 bytes per cycle to the
// packer. Tracks the lane's stream (bytes left in the segment, offset in the beat, last seen)
// and drops the rest of it up to last once its segments are done or the lane has failed.
// Keeps the lane status: the first error wins, an abort overrides. On an error the pass is cut
// short (packer cleared, pad marker next), so the core still sees whole blocks and a final
// block; the cut waits while out_hold_i says the offered word is stalled at a full output
// buffer, so that word is never withdrawn. On an abort (kill_i) the packer and framer are
// cleared and the pass ends at once with no further word. A session pass without padding
// sends its tail words out on the tail port.
// Latency: a stream byte reaches the block word output two cycles after its beat is presented
// (chunk register, holding register; the framer is combinational).
// Handshakes: dat_*, fb_*, out_* valid/ready; job_start_i, pass_start_i and kill_i pulses
// from the job sequencer; pass_done_o high from the pass's final word until the next start.

`default_nettype none

module hce_pad_lane
  import hce_pad_pkg::*;
#(
    parameter int unsigned CountChunks = 4  // SHA-2 word count chunks (hce_pad_frame)
) (
    input  wire logic                             clk_i,           // eclk
    input  wire logic                             rst_ni,          // eclk reset, active low
    // Job sequencer
    input  wire logic                             job_start_i,     // pulse: job lane start
    input  wire logic                             pass_start_i,    // pulse: a pass starts
    input  wire logic                             kill_i,          // pulse: abort, no more words
    input  wire lane_cfg_t                        cfg_i,           // pass configuration
    input  wire logic                             err_set_i,       // end the lane, err_code_i
    input  wire hce_pkg::status_e                 err_code_i,
    input  wire logic             [    KEY_W-1:0] key_i,           // zero above key_len_i
    input  wire logic             [KEY_LEN_W-1:0] key_len_i,       // key bytes
    input  wire logic             [   KHDR_W-1:0] khdr_i,          // SEG_KHDR bytes
    input  wire logic             [    CNT_W-1:0] khdr_cnt_i,
    input  wire logic                             fb_pending_i,    // an inner digest is owed
    output logic                                  fb_last_o,       // pulse: its last beat taken
    output hce_pkg::status_e                      status_o,        // lane status
    output logic                                  pass_done_o,     // pass finished in this lane
    output logic                                  strm_last_o,     // stream consumed up to last
    output logic                                  idle_o,          // no pass, nothing held
    // Message stream of this lane
    input  wire logic                             dat_valid_i,
    output logic                                  dat_ready_o,
    input  wire hce_pkg::ebeat_t                  dat_i,
    // Inner digest from the squeeze unit
    input  wire logic                             fb_valid_i,
    output logic                                  fb_ready_o,
    input  wire hce_pkg::ebeat_t                  fb_i,
    // Block words
    output logic                                  out_valid_o,
    input  wire logic                             out_ready_i,
    input  wire logic                             out_hold_i,      // offered word must stay
    output logic                  [   WORD_W-1:0] out_data_o,      // core order
    output logic                                  out_blk_last_o,
    output logic                                  out_msg_last_o,
    // Tail words of a session pass without padding (to the save buffer, always taken)
    output logic                                  tail_valid_o,
    output logic                  [   WORD_W-1:0] tail_data_o,
    output logic                  [    CNT_W-1:0] tail_cnt_o
);

  localparam int unsigned KWORDS = KEY_W / WORD_W;  // 64-bit words of a key slot
  localparam int unsigned KW_W = 4;  // HMAC block words, up to 16
  localparam logic [KEY_LEN_W-1:0] KEY_WORD_BYTES = 8;

  // Segment sequencer
  seg_e                               ln_seg_q;
  seg_e                               ln_seg_d;
  logic             [    SEG_NUM-1:0] ln_seg_en;  // segments enabled in this pass
  seg_e                               ln_seg_next;  // first enabled segment after ln_seg_base
  seg_e                               ln_seg_base;
  logic                               ln_seg_adv;  // the present segment is complete
  logic                               ln_fail;  // error: the pass is to be cut short
  logic                               ln_cut;  // error: cut the pass short in this cycle
  hce_pkg::status_e                   ln_status_q;
  hce_pkg::status_e                   ln_status_d;
  logic                               ln_ok;  // no error
  logic                               ln_aborted;  // aborted: no further word of this job

  // Stream tracker
  logic             [      LEN_W-1:0] ln_rem_q;  // stream bytes left in the segment
  logic             [      LEN_W-1:0] ln_rem_d;
  logic             [      OFF_W-1:0] ln_off_q;  // bytes of the present beat already taken
  logic             [      OFF_W-1:0] ln_off_d;
  logic                               ln_strm_en;
  logic                               ln_last_q;  // the stream's last beat was taken
  logic                               ln_last_d;
  logic                               ln_done_q;  // the stream segments are over
  logic                               ln_done_d;
  logic                               ln_strm_seg;  // in N, S or the message, lane healthy
  logic                               ln_beat_ok;  // a beat with bytes for the segment
  logic             [      CNT_W-1:0] ln_avail;  // bytes of the beat not yet taken
  logic             [      CNT_W-1:0] ln_take;  // bytes taken from the beat by this chunk
  logic                               ln_rem_le;  // the segment ends inside this beat
  logic                               ln_beat_empty;  // beat with no byte left (empty last beat)
  logic                               ln_beat_used;  // the chunk takes the rest of the beat
  logic                               ln_err_poison;
  logic                               ln_err_short;
  logic                               ln_drain;
  logic                               ln_pop;
  logic                               ln_strm_fire;  // a stream chunk enters the packer
  logic             [        CNT_W:0] ln_rem_lo;  // low bits of rem - take, with the borrow
  logic             [LEN_W-CNT_W-1:0] ln_rem_hi_dec;  // high bits of rem, minus one

  // Key source
  logic             [       KW_W-1:0] ln_kw_q;  // key word index (HKEY, KEY)
  logic             [       KW_W-1:0] ln_kw_d;
  logic                               ln_kw_en;
  logic             [     WORD_W-1:0] ln_key_word;
  logic             [  KEY_LEN_W-1:0] ln_key_rem;
  logic             [      CNT_W-1:0] ln_key_cnt;

  // Packer input chunk, packer to framer
  logic                               pk_in_valid;
  logic                               pk_in_ready;
  chunk_t                             pk_in;
  logic                               pk_in_go;  // chunk offered to the packer
  logic                               pk_in_fire;
  logic                               pk_clr;
  logic                               pk_empty;
  logic                               pk_out_valid;
  logic                               pk_out_ready;
  logic             [     WORD_W-1:0] pk_out_data;
  logic             [      CNT_W-1:0] pk_out_cnt;
  mark_e                              pk_out_mark;
  logic                               fr_done;
  logic                               ln_fb_drop;

  // Routing fields of the beats (lane) and the feedback's poison, which the squeeze unit never
  // sets, are not used here.
  logic                               unused_beat_fields;
  assign unused_beat_fields = ^{dat_i.lane, fb_i.lane, fb_i.poison};

  assign ln_ok              = (ln_status_q == hce_pkg::ST_OK);
  assign ln_aborted         = (ln_status_q == hce_pkg::ST_ABORTED);
  assign status_o           = ln_status_q;
  assign pass_done_o        = (ln_seg_q == SEG_DONE);
  assign strm_last_o        = ln_last_q;
  assign idle_o             = ((ln_seg_q == SEG_IDLE) || (ln_seg_q == SEG_DONE)) && pk_empty;

  // ---------------------------------------------------------------------------------------------
  // Segment sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ln_seg_en            = '0;
    ln_seg_en[SEG_HKEY]  = cfg_i.hkey;
    ln_seg_en[SEG_HDR]   = cfg_i.cust;
    ln_seg_en[SEG_N]     = cfg_i.cust && cfg_i.n_strm && (cfg_i.n_len != '0);
    ln_seg_en[SEG_HDR2]  = cfg_i.cust;
    ln_seg_en[SEG_S]     = cfg_i.cust && (cfg_i.s_len != '0);
    ln_seg_en[SEG_FILL1] = cfg_i.cust;
    ln_seg_en[SEG_KHDR]  = cfg_i.kmac;
    ln_seg_en[SEG_KEY]   = cfg_i.kmac && (key_len_i != '0);
    ln_seg_en[SEG_FILL2] = cfg_i.kmac;
    ln_seg_en[SEG_MSG]   = cfg_i.msg && (cfg_i.msg_len != '0);
    ln_seg_en[SEG_FB]    = cfg_i.fb;
    ln_seg_en[SEG_RENC]  = cfg_i.renc_en;
    ln_seg_en[SEG_PAD]   = 1'b1;
    ln_seg_en[SEG_TAIL]  = 1'b1;
    ln_seg_en[SEG_DONE]  = 1'b1;
  end

  // First enabled segment after the present one, or the first of the pass at its start
  // (SEG_PAD is always enabled, so the search always ends at SEG_PAD or before).
  assign ln_seg_base = pass_start_i ? SEG_IDLE : ln_seg_q;
  always_comb begin
    ln_seg_next = SEG_DONE;
    for (int unsigned s = SEG_NUM - 2; s > 0; s--) begin
      if (ln_seg_en[s] && (seg_e'(s) > ln_seg_base)) begin
        ln_seg_next = seg_e'(s);
      end
    end
  end

  // A failed lane drops what its packer holds and goes to the pad marker; an aborted lane
  // sends nothing more. The packer takes no chunk from the error to the cut. The cut waits
  // while the framer's word (the packer's word in FR_DATA) is offered to a full output buffer:
  // clearing the packer then would withdraw a word the buffer has been offered. The buffer
  // drains at the core's pace, so the wait ends; the word is taken in the cycle of the cut.
  assign ln_fail = !ln_ok && !ln_aborted && (ln_seg_q >= SEG_HKEY) && (ln_seg_q <= SEG_RENC);
  assign ln_cut  = ln_fail && !out_hold_i;

  always_comb begin
    ln_seg_d = ln_seg_q;
    if (kill_i) begin
      ln_seg_d = SEG_DONE;
    end else if (job_start_i) begin
      ln_seg_d = SEG_IDLE;
    end else if (pass_start_i) begin
      if (ln_aborted) begin
        ln_seg_d = SEG_DONE;
      end else begin
        ln_seg_d = ln_ok ? ln_seg_next : SEG_PAD;
      end
    end else if (ln_cut) begin
      ln_seg_d = SEG_PAD;
    end else if (ln_seg_adv) begin
      ln_seg_d = ln_seg_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stream source: take, pop and errors
  // ---------------------------------------------------------------------------------------------
  assign ln_strm_seg   = ln_ok && ((ln_seg_q == SEG_N) || (ln_seg_q == SEG_S) ||
                                   (ln_seg_q == SEG_MSG));
  assign ln_avail = (dat_i.keep > CNT_W'(ln_off_q)) ? (dat_i.keep - CNT_W'(ln_off_q)) : CNT_ZERO;
  // Both compares are on registers (bytes left, offset) and the input slice's beat.
  assign ln_rem_le = (ln_rem_q[LEN_W-1:CNT_W] == '0) && (ln_rem_q[CNT_W-1:0] <= ln_avail);
  assign ln_take = ln_rem_le ? ln_rem_q[CNT_W-1:0] : ln_avail;
  assign ln_beat_empty = (ln_avail == CNT_ZERO);
  assign ln_beat_used = !ln_rem_le || (ln_rem_q[CNT_W-1:0] == ln_avail);
  assign ln_beat_ok = ln_strm_seg && dat_valid_i && !dat_i.poison && !ln_last_q;
  assign ln_strm_fire = ln_strm_seg && pk_in_fire;
  assign ln_err_poison = ln_strm_seg && dat_valid_i && dat_i.poison;
  // The stream ended before its declared length.
  assign ln_err_short = ln_strm_seg && ln_last_q;
  assign ln_drain = ln_done_q && !ln_last_q;

  // Pop the beat when its bytes are all taken, when it is empty, or while draining.
  always_comb begin
    ln_pop = 1'b0;
    if (ln_drain) begin
      ln_pop = dat_valid_i;
    end else if (ln_beat_ok) begin
      ln_pop = ln_beat_empty || (pk_in_fire && ln_beat_used);
    end
  end
  assign dat_ready_o = ln_pop;

  // Stream flags: last beat taken; segments over (sticky for the job lane).
  always_comb begin
    ln_last_d = ln_last_q;
    ln_done_d = ln_done_q;
    if (job_start_i) begin
      ln_last_d = 1'b0;
      ln_done_d = 1'b0;
    end else begin
      ln_last_d = ln_last_q || (ln_pop && dat_i.last);
      ln_done_d = ln_done_q || !ln_ok || ((ln_seg_q > SEG_MSG) && (ln_seg_q != SEG_IDLE));
    end
  end

  // Bytes left in the segment: loaded at each segment change, minus each chunk's bytes. The
  // subtraction of at most 8 is split: a 5-bit difference and a borrow into the high bits,
  // whose decrement is computed from the register alone.
  assign ln_rem_lo     = {1'b0, ln_rem_q[CNT_W-1:0]} - {1'b0, ln_take};
  assign ln_rem_hi_dec = ln_rem_q[LEN_W-1:CNT_W] - 1'b1;

  always_comb begin
    ln_rem_d = ln_rem_q;
    if (ln_seg_d != ln_seg_q) begin
      unique case (ln_seg_d)
        SEG_N:   ln_rem_d = LEN_W'(cfg_i.n_len);
        SEG_S:   ln_rem_d = LEN_W'(cfg_i.s_len);
        SEG_MSG: ln_rem_d = cfg_i.msg_len;
        default: ln_rem_d = '0;
      endcase
    end else if (ln_strm_fire) begin
      ln_rem_d[CNT_W-1:0]     = ln_rem_lo[CNT_W-1:0];
      ln_rem_d[LEN_W-1:CNT_W] = ln_rem_lo[CNT_W] ? ln_rem_hi_dec : ln_rem_q[LEN_W-1:CNT_W];
    end
  end

  // Offset in the beat: advanced by each chunk, back to 0 when the beat is popped.
  always_comb begin
    ln_off_d = ln_off_q;
    if (job_start_i || ln_pop) begin
      ln_off_d = '0;
    end else if (ln_strm_fire) begin
      ln_off_d = ln_off_q + ln_take[OFF_W-1:0];
    end
  end

  assign ln_strm_en = job_start_i || pk_in_fire || ln_pop || (ln_seg_d != ln_seg_q);

  // ---------------------------------------------------------------------------------------------
  // Key source: word kw of the key, its bytes left and count
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ln_key_word = '0;
    for (int unsigned w = 0; w < KWORDS; w++) begin
      if (ln_kw_q == KW_W'(w)) begin
        ln_key_word = key_i[WORD_W*w+:WORD_W];
      end
    end
  end
  assign ln_key_rem = key_len_i - KEY_LEN_W'({ln_kw_q[OFF_W-1:0], 3'b000});
  assign ln_key_cnt = (ln_key_rem >= KEY_WORD_BYTES) ? CNT_WORD : CNT_W'(ln_key_rem);

  // Key word index: counts the words of HKEY and KEY, 0 at each segment change.
  always_comb begin
    ln_kw_d  = ln_kw_q;
    ln_kw_en = 1'b0;
    if (ln_seg_d != ln_seg_q) begin
      ln_kw_d  = '0;
      ln_kw_en = 1'b1;
    end else if (pk_in_fire && ((ln_seg_q == SEG_HKEY) || (ln_seg_q == SEG_KEY))) begin
      ln_kw_d  = ln_kw_q + 1'b1;
      ln_kw_en = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Chunk multiplexer and segment completion
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pk_in_valid = 1'b0;
    pk_in       = '0;
    pk_in.mark  = MARK_NONE;
    ln_seg_adv  = 1'b0;
    unique case (ln_seg_q)
      SEG_HKEY: begin
        pk_in_valid = 1'b1;
        pk_in.data  = ln_key_word ^ {8{cfg_i.hkey_pad}};
        pk_in.cnt   = CNT_WORD;
        ln_seg_adv  = pk_in_fire && (BLKW_W'(ln_kw_q) == (cfg_i.frm.blk_words - BLKW_ONE));
      end
      SEG_HDR: begin
        pk_in_valid = 1'b1;
        pk_in.data  = cfg_i.hdr;
        pk_in.cnt   = cfg_i.hdr_cnt;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_HDR2: begin
        pk_in_valid = 1'b1;
        pk_in.data  = WORD_W'(cfg_i.hdr2);
        pk_in.cnt   = cfg_i.hdr2_cnt;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_KHDR: begin
        pk_in_valid = 1'b1;
        pk_in.data  = WORD_W'(khdr_i);
        pk_in.cnt   = khdr_cnt_i;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_RENC: begin
        pk_in_valid = 1'b1;
        pk_in.data  = WORD_W'(cfg_i.renc);
        pk_in.cnt   = cfg_i.renc_cnt;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_KEY: begin
        pk_in_valid = 1'b1;
        pk_in.data  = ln_key_word;
        pk_in.cnt   = ln_key_cnt;
        ln_seg_adv  = pk_in_fire && (ln_key_rem <= KEY_WORD_BYTES);
      end
      SEG_N, SEG_S, SEG_MSG: begin
        pk_in_valid = ln_beat_ok && !ln_beat_empty;
        pk_in.data  = dat_i.data >> {ln_off_q, 3'b000};
        pk_in.cnt   = ln_take;
        ln_seg_adv  = pk_in_fire && ln_rem_le;
      end
      SEG_FB: begin
        pk_in_valid = ln_ok && fb_valid_i;
        pk_in.data  = fb_i.data;
        pk_in.cnt   = fb_i.keep;
        ln_seg_adv  = pk_in_fire && fb_i.last;
      end
      SEG_FILL1, SEG_FILL2: begin
        pk_in_valid = 1'b1;
        pk_in.mark  = MARK_FILL;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_PAD: begin
        pk_in_valid = 1'b1;
        pk_in.mark  = MARK_PAD;
        ln_seg_adv  = pk_in_fire;
      end
      SEG_TAIL: begin
        ln_seg_adv = fr_done;
      end
      default: begin
      end
    endcase
  end

  assign pk_clr     = ln_cut || kill_i;
  assign pk_in_go   = pk_in_valid && !pk_clr && !ln_fail;
  assign pk_in_fire = pk_in_go && pk_in_ready;

  // Inner digest: taken in SEG_FB; dropped while none is owed (the rest of an aborted one) and
  // by a failed lane that still owes it.
  assign ln_fb_drop = !fb_pending_i || !ln_ok;
  assign fb_ready_o = ln_fb_drop || ((ln_seg_q == SEG_FB) && pk_in_ready);
  assign fb_last_o  = fb_valid_i && fb_ready_o && fb_i.last && fb_pending_i;

  // ---------------------------------------------------------------------------------------------
  // Lane status: an abort overrides, otherwise the first error wins
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ln_status_d = job_start_i ? hce_pkg::ST_OK : ln_status_q;
    if (kill_i) begin
      ln_status_d = hce_pkg::ST_ABORTED;
    end else if (ln_status_d == hce_pkg::ST_OK) begin
      if (err_set_i) begin
        ln_status_d = err_code_i;
      end else if (ln_err_poison && !job_start_i) begin
        ln_status_d = hce_pkg::ST_RD_SLVERR;
      end else if (ln_err_short && !job_start_i) begin
        ln_status_d = hce_pkg::ST_BAD_LENGTH;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Packer and framer
  // ---------------------------------------------------------------------------------------------
  hce_pad_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (pk_clr),
      .in_valid_i (pk_in_go),
      .in_ready_o (pk_in_ready),
      .in_i       (pk_in),
      .out_valid_o(pk_out_valid),
      .out_ready_i(pk_out_ready),
      .out_data_o (pk_out_data),
      .out_cnt_o  (pk_out_cnt),
      .out_mark_o (pk_out_mark),
      .empty_o    (pk_empty)
  );

  // Bytes of the segments before the message (the bytepad prefixes without their zero fill),
  // which a session's OP_INIT pass frames ahead of the bytes it counts for its tail.
  logic [LEN_W-1:0] ln_pre_bytes;

  always_comb begin : pre_bytes
    ln_pre_bytes = '0;
    if (cfg_i.cust) begin
      ln_pre_bytes = LEN_W'(cfg_i.hdr_cnt) + LEN_W'(cfg_i.hdr2_cnt) + LEN_W'(cfg_i.s_len) +
                     (cfg_i.n_strm ? LEN_W'(cfg_i.n_len) : '0);
    end
    if (cfg_i.kmac) begin
      ln_pre_bytes = ln_pre_bytes + LEN_W'(khdr_cnt_i) + LEN_W'(key_len_i);
    end
  end

  // Bytes that a session pass without padding counts for its tail: the message, and the HMAC
  // key block ahead of it (an HMAC OP_INIT: one whole block, so the tail is message bytes).
  logic [LEN_W-1:0] ln_pass_bytes;

  assign ln_pass_bytes = cfg_i.hkey ?
      (cfg_i.msg_len + LEN_W'({cfg_i.frm.blk_words, 3'b000})) : cfg_i.msg_len;

  hce_pad_frame #(
      .CountChunks(CountChunks)
  ) u_frame (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (kill_i),
      .pass_start_i  (pass_start_i && !kill_i && !ln_aborted),
      .cfg_i         (cfg_i.frm),
      .pk_valid_i    (pk_out_valid),
      .pk_ready_o    (pk_out_ready),
      .pk_data_i     (pk_out_data),
      .pk_cnt_i      (pk_out_cnt),
      .pk_mark_i     (pk_out_mark),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_data_o    (out_data_o),
      .out_blk_last_o(out_blk_last_o),
      .out_msg_last_o(out_msg_last_o),
      .done_o        (fr_done),
      .pass_bytes_i  (ln_pass_bytes),
      .pre_bytes_i   (ln_pre_bytes),
      .tail_valid_o  (tail_valid_o),
      .tail_data_o   (tail_data_o),
      .tail_cnt_o    (tail_cnt_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_seg_q    <= SEG_IDLE;
      ln_status_q <= hce_pkg::ST_OK;
      ln_last_q   <= 1'b0;
      ln_done_q   <= 1'b0;
    end else begin
      ln_seg_q    <= ln_seg_d;
      ln_status_q <= ln_status_d;
      ln_last_q   <= ln_last_d;
      ln_done_q   <= ln_done_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_rem_q <= '0;
      ln_off_q <= '0;
    end else if (ln_strm_en) begin
      ln_rem_q <= ln_rem_d;
      ln_off_q <= ln_off_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_kw_q <= '0;
    end else if (ln_kw_en) begin
      ln_kw_q <= ln_kw_d;
    end
  end

endmodule

`default_nettype wire
