// Framing unit definitions: segment encoding, per-lane pass configuration, named widths and
// byte counts, and the encoders of NIST SP 800-185 section 2.3.1 (left_encode, right_encode).
//
// Function: shared by hce_pad, hce_pad_seq, hce_pad_dec, hce_pad_lane, hce_pad_pack and
// hce_pad_frame. Byte vectors are little-endian (byte 0 in bits 7:0), the order of the stream.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_pad_pkg;

  // ---------------------------------------------------------------------------------------------
  // Widths and byte counts
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LEN_W = hce_pkg::LEN_W;  // byte length fields
  localparam int unsigned KEY_W = hce_pkg::KEY_W;  // key slot payload
  localparam int unsigned KEY_LEN_W = hce_pkg::KEY_LEN_W;  // key length in bytes
  localparam int unsigned SEG_W = 4;  // segment index width
  localparam int unsigned SEG_NUM = 16;  // segment encodings
  localparam int unsigned CNT_W = 4;  // byte count 0..8 of one chunk or word
  localparam int unsigned OFF_W = 3;  // byte offset 0..7 inside a word
  localparam int unsigned BLKW_W = 5;  // 64-bit words per block, up to 21
  localparam int unsigned WORD_W = 64;  // block word and chunk width
  localparam int unsigned LE24_W = 32;  // left_encode of a value below 2^24: 4 bytes
  localparam int unsigned RE40_W = 48;  // right_encode of a value below 2^40: 6 bytes
  localparam int unsigned KHDR_W = 40;  // left_encode(rate) || left_encode(8 key bytes)
  localparam int unsigned HDR2_W = 32;  // left_encode(8 s_len)
  localparam int unsigned LEN128_W = 128;  // SHA-384/512 length field
  // Full 64-bit words for the SHA-2 length field (FIPS 180-4 section 5.1): the words of the
  // session before this pass (the session's byte count less the partial block replayed in
  // this pass, a multiple of the block size, over 8; 0 for a one-shot job), then the pass's.
  // The 128-bit bit count is this count times 64 plus the final word's bytes times 8, so the
  // count's bits above LEN128_W - 6 never reach the field.
  localparam int unsigned BASE_W = LEN128_W - 6;

  localparam logic [CNT_W-1:0] CNT_ZERO = 0;
  localparam logic [CNT_W-1:0] CNT_WORD = 8;  // bytes in a full word
  localparam logic [CNT_W-1:0] CNT_KMAC = 8;  // bytes of the KMAC header chunk
  localparam logic [CNT_W-1:0] CNT_LE_RATE = 2;  // bytes of left_encode(rate), rate < 256
  localparam logic [BLKW_W-1:0] BLKW_ONE = 1;
  localparam logic [BLKW_W-1:0] BLKW_TWO = 2;
  localparam logic [BLKW_W-1:0] BLKW_SHA256 = 8;  // words of a SHA-224/256 block

  // ---------------------------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------------------------
  // Segments of one pass, in stream order. A pass runs its enabled segments in this order; the
  // order of the values is the order of the stream and is relied on by the segment sequencer.
  typedef enum logic [SEG_W-1:0] {
    SEG_IDLE  = 4'd0,   // no pass running
    SEG_HKEY  = 4'd1,   // HMAC key block K0 ^ ipad or K0 ^ opad (FIPS 198-1 section 4)
    SEG_HDR   = 4'd2,   // left_encode(rate) || left_encode(8 n_len) [|| "KMAC"]
    SEG_N     = 4'd3,   // function name N from the stream
    SEG_HDR2  = 4'd4,   // left_encode(8 s_len)
    SEG_S     = 4'd5,   // customization string S from the stream
    SEG_FILL1 = 4'd6,   // zeros to the end of the block (bytepad of N and S)
    SEG_KHDR  = 4'd7,   // left_encode(rate) || left_encode(8 key bytes)
    SEG_KEY   = 4'd8,   // KMAC key bytes
    SEG_FILL2 = 4'd9,   // zeros to the end of the block (bytepad of the key)
    SEG_MSG   = 4'd10,  // message from the stream
    SEG_FB    = 4'd11,  // inner digest from the squeeze unit (HMAC outer pass)
    SEG_RENC  = 4'd12,  // right_encode(L) (KMAC, KMACXOF)
    SEG_PAD   = 4'd13,  // end-of-pass padding marker
    SEG_TAIL  = 4'd14,  // waiting for the framer to send the final block
    SEG_DONE  = 4'd15   // pass finished in this lane
  } seg_e;

  // Marker that ends a run of bytes in the packer: nothing, zero fill to the block end, or the
  // end-of-pass padding.
  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_FILL = 2'd1,
    MARK_PAD  = 2'd2
  } mark_e;

  // One chunk of bytes from a lane's sources to its packer: bytes 0 .. cnt-1 of data (the
  // bytes above cnt are don't-care), or a marker with cnt = 0.
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [CNT_W-1:0]  cnt;
    mark_e             mark;
  } chunk_t;

  // ---------------------------------------------------------------------------------------------
  // Padding and HMAC constants
  // ---------------------------------------------------------------------------------------------
  // First padding byte (FIPS 180-4 section 5.1.1; FIPS 202 sections 5.1 and 6; NIST SP 800-185
  // section 3.3): the domain suffix followed by the first 1 of pad10*1.
  localparam logic [7:0] PADB_SHA2 = 8'h80;
  localparam logic [7:0] PADB_SHA3 = 8'h06;
  localparam logic [7:0] PADB_SHAKE = 8'h1f;
  localparam logic [7:0] PADB_CSHAKE = 8'h04;
  localparam logic [7:0] HMAC_IPAD = 8'h36;
  localparam logic [7:0] HMAC_OPAD = 8'h5c;
  // "KMAC" as bytes, little-endian: 'K' first (NIST SP 800-185 section 4.3.1).
  localparam logic [31:0] KMAC_NAME = 32'h43414d4b;
  // left_encode(32), the bit length of "KMAC": bytes 01 20.
  localparam logic [15:0] LE_KMAC_NAME_LEN = 16'h2001;
  // First byte of left_encode(rate): the rate is below 256, one byte.
  localparam logic [7:0] LE_ONE_BYTE = 8'h01;

  // ---------------------------------------------------------------------------------------------
  // Pass configuration of one lane, stable from pass start to pass end
  // ---------------------------------------------------------------------------------------------
  // Block framing: the part of the pass configuration that the framer uses.
  typedef struct packed {
    logic              sha2;       // Merkle-Damgard padding with the length field
    logic              len128;     // 128-bit length field (two words)
    logic [BLKW_W-1:0] blk_words;  // 64-bit words per block (8, 16, or the rate lanes)
    logic [7:0]        pad_byte;   // first padding byte
    logic              nopad;      // session INIT or UPDATE: whole blocks only, tail to save
    logic [BASE_W-1:0] len_base;   // session OP_FINAL: words before this pass (length field)
  } frame_cfg_t;

  // Session control of the pass (hce_pad_sess), given with the job header. nopad (INIT,
  // UPDATE, SQUEEZE): no padding, whole blocks only, the bytes past them to the save buffer.
  typedef struct packed {
    logic                sess;      // a multi-part part (INIT .. SQUEEZE)
    logic                nopad;     // no padding, tail to the save buffer
    logic                nocore;    // fewer bytes than a block: no core pass at all
    logic                sqz;       // OP_SQUEEZE: a core pass with no block
    logic                cust;      // customized cSHAKE session: FINAL pads with 0x04
    hce_pkg::sqz_pos_t   sqz_off;   // OP_SQUEEZE: squeeze offset, 1 to the rate
    hce_pkg::core_init_e init;      // where the core pass starts
    logic [BASE_W-1:0]   len_base;  // OP_FINAL of SHA-2: words before this pass
    logic [LEN_W-1:0]    msg_len;   // bytes of the pass's message: replayed and new
    hce_pkg::status_e    err;       // the part failed before its pass (restore check)
    logic                key;       // keyed part: a key request before the pass
    logic                key_hold;  // ... a HOLD (no key bytes), else a FETCH
    logic                key_sess;  // ... bound to key_gen (a part after its OP_INIT)
    hce_pkg::key_gen_t   key_gen;   // the session's load count of its key slot
    logic                hmac;      // HMAC session: inner pass of an OP_INIT or OP_FINAL
  } sess_cfg_t;

  typedef struct packed {
    frame_cfg_t        frm;       // block framing
    logic              hkey;      // the pass starts with an HMAC key block
    logic [7:0]        hkey_pad;  // ipad or opad
    logic              cust;      // bytepad(encode_string(N) || encode_string(S))
    logic              n_strm;    // N comes from the stream (else "KMAC" is in hdr)
    logic              kmac;      // bytepad(encode_string(K))
    logic              renc_en;   // right_encode(L) (KMAC's last pass)
    logic              msg;       // the message stream is part of this pass
    logic              fb;        // the inner digest is part of this pass
    logic [WORD_W-1:0] hdr;       // SEG_HDR bytes
    logic [CNT_W-1:0]  hdr_cnt;
    logic [HDR2_W-1:0] hdr2;      // SEG_HDR2 bytes
    logic [CNT_W-1:0]  hdr2_cnt;
    logic [RE40_W-1:0] renc;      // SEG_RENC bytes
    logic [CNT_W-1:0]  renc_cnt;
    logic [15:0]       n_len;     // N bytes on the stream
    logic [15:0]       s_len;     // S bytes on the stream
    logic [LEN_W-1:0]  msg_len;   // message bytes on the stream
  } lane_cfg_t;

  // ---------------------------------------------------------------------------------------------
  // Encoders
  // ---------------------------------------------------------------------------------------------
  // left_encode(x) of NIST SP 800-185 section 2.3.1 for x < 2^24: the byte count n, then x in
  // n big-endian bytes (n >= 1). Returns the bytes little-endian and their count.
  typedef struct packed {
    logic [CNT_W-1:0]  cnt;
    logic [LE24_W-1:0] bytes;
  } enc24_t;

  function automatic enc24_t left_encode24(logic [23:0] x);
    enc24_t e;
    if (x[23:16] != 8'h00) begin
      e.bytes = {x[7:0], x[15:8], x[23:16], 8'h03};
      e.cnt   = 4'd4;
    end else if (x[15:8] != 8'h00) begin
      e.bytes = {8'h00, x[7:0], x[15:8], 8'h02};
      e.cnt   = 4'd3;
    end else begin
      e.bytes = {16'h0000, x[7:0], 8'h01};
      e.cnt   = 4'd2;
    end
    return e;
  endfunction

  // right_encode(x) of NIST SP 800-185 section 2.3.1 for x < 2^40: x in n big-endian bytes,
  // then n. Returns the bytes little-endian and their count.
  typedef struct packed {
    logic [CNT_W-1:0]  cnt;
    logic [RE40_W-1:0] bytes;
  } enc40_t;

  function automatic enc40_t right_encode40(logic [39:0] x);
    enc40_t e;
    if (x[39:32] != 8'h00) begin
      e.bytes = {8'h05, x[7:0], x[15:8], x[23:16], x[31:24], x[39:32]};
      e.cnt   = 4'd6;
    end else if (x[31:24] != 8'h00) begin
      e.bytes = {8'h00, 8'h04, x[7:0], x[15:8], x[23:16], x[31:24]};
      e.cnt   = 4'd5;
    end else if (x[23:16] != 8'h00) begin
      e.bytes = {16'h0000, 8'h03, x[7:0], x[15:8], x[23:16]};
      e.cnt   = 4'd4;
    end else if (x[15:8] != 8'h00) begin
      e.bytes = {24'h000000, 8'h02, x[7:0], x[15:8]};
      e.cnt   = 4'd3;
    end else begin
      e.bytes = {32'h00000000, 8'h01, x[7:0]};
      e.cnt   = 4'd2;
    end
    return e;
  endfunction

  // Byte reversal of a 64-bit word: stream order (byte 0 first) to big-endian SHA-2 words.
  function automatic logic [WORD_W-1:0] bswap64(logic [WORD_W-1:0] x);
    logic [WORD_W-1:0] y;
    for (int unsigned b = 0; b < 8; b++) begin
      y[8*b+:8] = x[8*(7-b)+:8];
    end
    return y;
  endfunction

endpackage

`default_nettype wire
