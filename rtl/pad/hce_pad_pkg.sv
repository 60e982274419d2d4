// Framing unit definitions: segment encoding, per-lane pass configuration and the encoders of
// NIST SP 800-185 section 2.3 (left_encode, right_encode) used to build header bytes.
//
// Function: shared by hce_pad, hce_pad_seq, hce_pad_lane, hce_pad_pack and hce_pad_frame.
// Byte vectors are little-endian (byte 0 in bits 7:0), the order of the byte stream.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_pad_pkg;

  localparam int unsigned SEG_W = 4;  // segment index width

  // Segments of one pass, in stream order. A pass runs the enabled segments in this order; the
  // order of the values is the order of the stream and is relied on by the sequencing logic.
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

  localparam int unsigned SEG_NUM = 16;

  // Marker that ends a run of bytes in the packer: nothing, zero fill to the block end, or the
  // end-of-pass padding.
  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_FILL = 2'd1,
    MARK_PAD  = 2'd2
  } mark_e;

  // Padding bytes (FIPS 180-4 section 5.1.1; FIPS 202 sections 5.1 and 6; NIST SP 800-185
  // section 3.3): the first padding byte holds the domain suffix and the first 1 of pad10*1.
  localparam logic [7:0] PADB_SHA2   = 8'h80;
  localparam logic [7:0] PADB_SHA3   = 8'h06;
  localparam logic [7:0] PADB_SHAKE  = 8'h1f;
  localparam logic [7:0] PADB_CSHAKE = 8'h04;
  localparam logic [7:0] HMAC_IPAD   = 8'h36;
  localparam logic [7:0] HMAC_OPAD   = 8'h5c;
  // "KMAC" as bytes, little-endian: 'K' first.
  localparam logic [31:0] KMAC_NAME  = 32'h43414d4b;

  localparam int unsigned HDR_BYTES  = 8;  // largest header chunk
  localparam int unsigned CNT_W      = 4;  // byte count 0..8 of one chunk
  localparam int unsigned BLKW_W     = 5;  // words per block, up to 21
  localparam int unsigned WCNT_W     = 122;  // full 64-bit words of a SHA-2 pass (128-bit length)

  // Pass configuration of one lane, stable from pass start to pass end.
  typedef struct packed {
    logic                   sha2;       // Merkle-Damgard padding with the length field
    logic                   len128;     // 128-bit length field (two words)
    logic [BLKW_W-1:0]      blk_words;  // 64-bit words per block (8, 16, or the rate lanes)
    logic [7:0]             pad_byte;   // first padding byte
    logic                   hkey;       // the pass starts with an HMAC key block
    logic [7:0]             hkey_pad;   // ipad or opad
    logic                   cust;       // bytepad(encode_string(N) || encode_string(S))
    logic                   n_strm;     // N comes from the stream (else "KMAC" is in hdr)
    logic                   kmac;       // bytepad(encode_string(K)) and right_encode(L)
    logic                   msg;        // the message stream is part of this pass
    logic                   fb;         // the inner digest is part of this pass
    logic [63:0]            hdr;        // SEG_HDR bytes
    logic [CNT_W-1:0]       hdr_cnt;
    logic [31:0]            hdr2;       // SEG_HDR2 bytes
    logic [CNT_W-1:0]       hdr2_cnt;
    logic [47:0]            renc;       // SEG_RENC bytes
    logic [CNT_W-1:0]       renc_cnt;
    logic [15:0]            n_len;
    logic [15:0]            s_len;
    logic [31:0]            msg_len;
  } lane_cfg_t;

  // left_encode(x) of NIST SP 800-185 section 2.3.1 for x < 2^24: the byte count n, then x in
  // n big-endian bytes (n >= 1). Returns the bytes little-endian in [31:0] and their count.
  function automatic logic [35:0] left_encode24(logic [23:0] x);
    logic [31:0] bytes;
    logic [3:0]  cnt;
    if (x[23:16] != 8'h00) begin
      bytes = {x[7:0], x[15:8], x[23:16], 8'h03};
      cnt   = 4'd4;
    end else if (x[15:8] != 8'h00) begin
      bytes = {8'h00, x[7:0], x[15:8], 8'h02};
      cnt   = 4'd3;
    end else begin
      bytes = {16'h0000, x[7:0], 8'h01};
      cnt   = 4'd2;
    end
    return {cnt, bytes};
  endfunction

  // right_encode(x) of NIST SP 800-185 section 2.3.1 for x < 2^40: x in n big-endian bytes,
  // then n. Returns the bytes little-endian in [47:0] and their count.
  function automatic logic [51:0] right_encode40(logic [39:0] x);
    logic [47:0] bytes;
    logic [3:0]  cnt;
    if (x[39:32] != 8'h00) begin
      bytes = {8'h05, x[7:0], x[15:8], x[23:16], x[31:24], x[39:32]};
      cnt   = 4'd6;
    end else if (x[31:24] != 8'h00) begin
      bytes = {8'h00, 8'h04, x[7:0], x[15:8], x[23:16], x[31:24]};
      cnt   = 4'd5;
    end else if (x[23:16] != 8'h00) begin
      bytes = {16'h0000, 8'h03, x[7:0], x[15:8], x[23:16]};
      cnt   = 4'd4;
    end else if (x[15:8] != 8'h00) begin
      bytes = {24'h000000, 8'h02, x[7:0], x[15:8]};
      cnt   = 4'd3;
    end else begin
      bytes = {32'h00000000, 8'h01, x[7:0]};
      cnt   = 4'd2;
    end
    return {cnt, bytes};
  endfunction

  // Byte reversal of a 64-bit word: stream order (byte 0 first) to big-endian SHA-2 words.
  function automatic logic [63:0] bswap64(logic [63:0] x);
    logic [63:0] y;
    for (int unsigned b = 0; b < 8; b++) begin
      y[8*b+:8] = x[8*(7-b)+:8];
    end
    return y;
  endfunction

endpackage

`default_nettype wire
