// Job header decoder of one framing lane: checks and the pass configuration.
//
// Function: checks the opcode, the mode for the opcode (dual-lane pairs take SHA-224/256 only,
// OP_MAC never pairs) and the output length of a fixed-output mode or HMAC (KMAC and the XOFs
// take any length, NIST SP 800-185 section 4.3), and builds the lane's pass configuration:
// block size, padding byte, length field, the enabled segments and the header bytes of
// cSHAKE and KMAC (left_encode, right_encode). outer_i selects the HMAC outer pass (opad key
// block and the fed-back inner digest instead of the message). A lane with nothing to do (a
// failed check, OP_NOP) gets the empty message with SHA-256 framing: one block. A part of
// a multi-part session (sess_i) takes its message length, padding and length base from it.
// Latency: combinational; its configuration drives the lane straight from the sequencer's job
// and session registers.
// Handshakes: none.

`default_nettype none

module hce_pad_dec
  import hce_pad_pkg::*;
(
    input  wire hce_pkg::eng_job_t job_i,     // job header of this lane
    input  wire logic              dual_i,    // the header belongs to a dual-lane pair
    input  wire logic              outer_i,   // configuration of the HMAC outer pass
    input  wire sess_cfg_t         sess_i,    // session control of a multi-part part
    output hce_pkg::status_e       status_o,  // first failed check, ST_OK if none
    output logic                   nop_o,     // OP_NOP: no output, status OK
    output logic                   hmac_o,    // OP_MAC with a SHA-2 mode
    output hce_pkg::core_alg_e     alg_o,     // core function of the pass
    output lane_cfg_t              cfg_o      // pass configuration
);

  // Fields of the header that the framing unit does not use: routing, context and key slot.
  /* verilator lint_off UNUSEDSIGNAL */
  hce_pkg::eng_job_t             dec_job;
  /* verilator lint_on UNUSEDSIGNAL */

  hce_pkg::mode_e                dec_mode;
  logic                          dec_sha2;
  logic                          dec_kmac;
  logic                          dec_xof;
  logic                          dec_cust;
  logic                          dec_sqz;  // OP_SQUEEZE pass of a session
  logic                          dec_cont;  // a session part after its OP_INIT
  logic                          dec_cust_pad;  // cSHAKE padding byte
  logic                          dec_work;  // checks passed and not OP_NOP
  logic              [      7:0] dec_rate;  // block or rate bytes
  logic              [      7:0] dec_dig;  // digest bytes
  logic              [LEN_W-1:0] dec_dig_len;
  logic              [LEN_W-1:0] dec_out_len;  // output bytes, 0 replaced by the digest size
  logic              [     39:0] dec_l_bits;  // L of KMAC in bits
  enc24_t                        dec_le_n;
  enc24_t                        dec_le_s;
  enc40_t                        dec_re_l;
  hce_pkg::status_e              dec_op_st;  // opcode and mode checks
  logic                          dec_len_bad;  // output length check

  assign dec_job = job_i;
  // An OP_SQUEEZE pass absorbs nothing: no prefix, no key, no padding, its empty stream only.
  assign dec_sqz = sess_i.sess && sess_i.sqz;
  // The later parts of a session (UPDATE, FINAL, SQUEEZE) carry no N or S: the prefix was
  // absorbed at OP_INIT, and a FINAL's padding byte follows the session's (sess_i.cust).
  assign dec_cont = sess_i.sess && (dec_job.opcode != hce_pkg::OP_INIT);
  assign dec_cust_pad = dec_cont ? sess_i.cust : dec_cust;
  assign dec_mode = dec_job.mode;
  assign dec_sha2 = hce_pkg::mode_is_sha2(dec_mode);
  assign dec_kmac = hce_pkg::mode_is_kmac(dec_mode);
  assign dec_xof = hce_pkg::mode_is_xof(dec_mode);
  assign dec_rate = hce_pkg::mode_block_bytes(dec_mode);
  assign dec_dig = hce_pkg::mode_digest_bytes(dec_mode);
  assign dec_dig_len = LEN_W'(dec_dig);
  assign dec_out_len = (dec_job.out_len == '0) ? dec_dig_len : dec_job.out_len;
  // HMAC: an OP_MAC job, or the inner pass of an HMAC session's OP_INIT (key block and message)
  // or OP_FINAL (the rest of the message, then the outer pass, as for OP_MAC).
  logic dec_hmac_mac;  // OP_MAC with a SHA-2 mode
  logic dec_hmac_init;  // OP_INIT of an HMAC session

  assign dec_hmac_mac = (dec_job.opcode == hce_pkg::OP_MAC) && dec_sha2;
  assign dec_hmac_init = sess_i.sess && sess_i.hmac && dec_sha2 &&
      (dec_job.opcode == hce_pkg::OP_INIT);
  assign hmac_o = dec_hmac_mac ||
      (sess_i.sess && sess_i.hmac && dec_sha2 && (dec_job.opcode == hce_pkg::OP_FINAL));
  // cSHAKE with N and S both empty is SHAKE (NIST SP 800-185 section 3.3).
  assign dec_cust = hce_pkg::mode_has_cust(
      dec_mode
  ) && (dec_kmac || (dec_job.n_len != '0) || (dec_job.s_len != '0));

  // ---------------------------------------------------------------------------------------------
  // Checks: opcode, then mode for the opcode, then the output length
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    dec_op_st = hce_pkg::ST_OK;
    nop_o     = 1'b0;
    unique case (dec_job.opcode)
      // An OP_NOP is also how the session control runs an OP_CLEAR: one handed over as aborted
      // (before its clear was asked for) ends with that status, not as a clear that ran.
      hce_pkg::OP_NOP: begin
        nop_o = 1'b1;
        if (sess_i.sess) begin
          dec_op_st = sess_i.err;
        end
      end
      hce_pkg::OP_HASH: begin
        if (!hce_pkg::mode_is_valid(
                dec_mode
            ) || dec_kmac || (dual_i && !hce_pkg::mode_is_sha256_family(
                dec_mode
            ))) begin
          dec_op_st = hce_pkg::ST_BAD_MODE;
        end
      end
      hce_pkg::OP_MAC: begin
        if (!(dec_sha2 || dec_kmac) || dual_i) begin
          dec_op_st = hce_pkg::ST_BAD_MODE;
        end
      end
      // Multi-part parts, from the session control only (it restored the slot first): every
      // mode, the keyed ones included; OP_SQUEEZE of any XOF session (its pass has no block);
      // a failed restore gives its status here.
      hce_pkg::OP_INIT, hce_pkg::OP_UPDATE, hce_pkg::OP_FINAL: begin
        if (!sess_i.sess) begin
          dec_op_st = hce_pkg::ST_BAD_OPCODE;
        end else if (sess_i.err != hce_pkg::ST_OK) begin
          dec_op_st = sess_i.err;
        end else if (!hce_pkg::mode_is_valid(dec_mode) || dual_i) begin
          dec_op_st = hce_pkg::ST_BAD_MODE;
        end
      end
      hce_pkg::OP_SQUEEZE: begin
        if (!sess_i.sess) begin
          dec_op_st = hce_pkg::ST_BAD_OPCODE;
        end else if (sess_i.err != hce_pkg::ST_OK) begin
          dec_op_st = sess_i.err;
        end else if (!dec_xof || dual_i) begin
          dec_op_st = hce_pkg::ST_BAD_MODE;
        end
      end
      default: begin
        dec_op_st = hce_pkg::ST_BAD_OPCODE;
      end
    endcase
  end

  // Fixed-output modes and HMAC truncate to at most the digest; KMAC and the XOFs take any L.
  assign dec_len_bad = !dec_xof && !dec_kmac && (dec_job.out_len > dec_dig_len);

  always_comb begin
    status_o = dec_op_st;
    if ((dec_op_st == hce_pkg::ST_OK) && !nop_o && dec_len_bad) begin
      status_o = hce_pkg::ST_BAD_LENGTH;
    end
  end

  assign dec_work   = (status_o == hce_pkg::ST_OK) && !nop_o;
  assign alg_o      = dec_work ? hce_pkg::mode_core_alg(dec_mode) : hce_pkg::CALG_SHA256;

  // ---------------------------------------------------------------------------------------------
  // Header bytes of cSHAKE and KMAC (NIST SP 800-185 sections 2.3.1, 3.3 and 4.3.1)
  // ---------------------------------------------------------------------------------------------
  assign dec_le_n   = left_encode24({5'b0, dec_job.n_len, 3'b000});
  assign dec_le_s   = left_encode24({5'b0, dec_job.s_len, 3'b000});
  // L = 0 for KMACXOF (NIST SP 800-185 section 4.3.1).
  assign dec_l_bits = dec_xof ? '0 : {5'b0, dec_out_len, 3'b000};
  assign dec_re_l   = right_encode40(dec_l_bits);

  // ---------------------------------------------------------------------------------------------
  // Framing: block size, padding byte, length field
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cfg_o.frm.sha2      = !dec_work || dec_sha2;
    cfg_o.frm.len128    = dec_work && dec_sha2 && !hce_pkg::mode_is_sha256_family(dec_mode);
    cfg_o.frm.blk_words = dec_work ? BLKW_W'(dec_rate >> 3) : BLKW_SHA256;
    cfg_o.frm.nopad     = dec_work && sess_i.sess && sess_i.nopad;
    // The HMAC outer pass hashes from the IV: its length counts its own bytes only.
    cfg_o.frm.len_base  = (dec_work && sess_i.sess && !outer_i) ? sess_i.len_base : '0;
    if (!dec_work || dec_sha2) begin
      cfg_o.frm.pad_byte = PADB_SHA2;
    end else if (dec_cust_pad) begin
      cfg_o.frm.pad_byte = PADB_CSHAKE;
    end else if (dec_xof) begin
      cfg_o.frm.pad_byte = PADB_SHAKE;
    end else begin
      cfg_o.frm.pad_byte = PADB_SHA3;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Segments and their header bytes
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cfg_o.hkey     = dec_work && (dec_hmac_mac || dec_hmac_init || (hmac_o && outer_i));
    cfg_o.hkey_pad = outer_i ? HMAC_OPAD : HMAC_IPAD;
    cfg_o.cust     = dec_work && dec_cust && !dec_cont;
    cfg_o.n_strm   = !(dec_kmac && (dec_job.n_len == '0));
    // The key block of KMAC is absorbed by OP_MAC and OP_INIT, right_encode(L) by OP_MAC and
    // OP_FINAL (a session's OP_UPDATE and OP_SQUEEZE have neither).
    cfg_o.kmac     = dec_work && dec_kmac && !dec_cont;
    cfg_o.renc_en  = dec_work && dec_kmac && !dec_sqz && !(sess_i.sess && sess_i.nopad);
    cfg_o.msg      = dec_work && !(hmac_o && outer_i);
    cfg_o.fb       = dec_work && hmac_o && outer_i;
    cfg_o.n_len    = dec_job.n_len;
    cfg_o.s_len    = dec_job.s_len;
    cfg_o.msg_len  = (dec_work && sess_i.sess) ? sess_i.msg_len : dec_job.msg_len;
    cfg_o.hdr2     = dec_le_s.bytes;
    cfg_o.hdr2_cnt = dec_le_s.cnt;
    cfg_o.renc     = dec_re_l.bytes;
    cfg_o.renc_cnt = dec_re_l.cnt;
  end

  // SEG_HDR: left_encode(rate) || left_encode(8 n_len); KMAC with N not on the stream adds
  // left_encode(32) || "KMAC".
  always_comb begin
    if (dec_kmac && (dec_job.n_len == '0)) begin
      cfg_o.hdr     = {KMAC_NAME, LE_KMAC_NAME_LEN, dec_rate, LE_ONE_BYTE};
      cfg_o.hdr_cnt = CNT_KMAC;
    end else begin
      cfg_o.hdr     = {16'h0, dec_le_n.bytes, dec_rate, LE_ONE_BYTE};
      cfg_o.hdr_cnt = dec_le_n.cnt + CNT_LE_RATE;
    end
  end

  // The core pass's start and the no-pass case are the sequencer's.
  logic unused_sess;

  assign unused_sess = ^{sess_i.nocore, sess_i.init, sess_i.sqz_off, sess_i.key,
                         sess_i.key_hold, sess_i.key_sess, sess_i.key_gen};

endmodule

`default_nettype wire
