// Key request and key register of the framing unit's lane 0 (OP_MAC jobs, keyed session parts).
//
// Function: offers the key request of lane 0's job (slot, mode, job identity; a session part's
// kind and load count) while kreq_i, loads the key of a good response taken while krsp_i (the
// bytes above its length cleared, the length clamped to the slot size) with the SEG_KHDR bytes
// of KMAC (left_encode(rate) || left_encode(8 key bytes), the start of bytepad(encode_string(K),
// rate), NIST SP 800-185 section 4.3.1), and clears all of it on clr_i (zeroization, abort, the
// job's end): the key is secret and kept only while the job needs it.
// Latency: the key is in the register in the cycle after its response.
// Handshakes: key_req valid/ready (valid from the sequencer's state register); the response
// is taken when valid.

`default_nettype none

module hce_pad_key
  import hce_pad_pkg::*;
(
    input  wire logic                              clk_i,            // eclk
    input  wire logic                              rst_ni,           // eclk reset, active low
    input  wire hce_pkg::eng_job_t                 job_i,            // lane 0's job header
    input  wire sess_cfg_t                         sess_i,           // its session control
    input  wire logic                              kreq_i,           // lane 0 asks for its key
    input  wire logic                              krsp_i,           // lane 0 waits for it
    input  wire logic                              clr_i,            // clear the key
    // Key store
    output logic                                   key_req_valid_o,
    output hce_pkg::key_req_t                      key_req_o,
    input  wire logic                              key_rsp_valid_i,
    input  wire hce_pkg::key_rsp_t                 key_rsp_i,
    // Key to the lanes
    output logic                   [    KEY_W-1:0] key_o,            // zero above key_len_o
    output logic                   [KEY_LEN_W-1:0] key_len_o,
    output logic                   [   KHDR_W-1:0] khdr_o,           // SEG_KHDR bytes
    output logic                   [    CNT_W-1:0] khdr_cnt_o
);

  localparam int unsigned KEY_BYTES = KEY_W / 8;
  localparam logic [KEY_LEN_W-1:0] KEY_LEN_MAX = KEY_LEN_W'(KEY_BYTES);

  logic   [    KEY_W-1:0] key_q;
  logic   [    KEY_W-1:0] key_d;
  logic   [KEY_LEN_W-1:0] klen_q;
  logic   [KEY_LEN_W-1:0] klen_d;
  logic   [   KHDR_W-1:0] khdr_q;
  logic   [   KHDR_W-1:0] khdr_d;
  logic   [    CNT_W-1:0] khdr_cnt_q;
  logic   [    CNT_W-1:0] khdr_cnt_d;
  logic                   key_load;  // good key response
  logic   [    KEY_W-1:0] key_rsp;  // response key, bytes above its length zero
  logic   [KEY_LEN_W-1:0] klen_rsp;  // response length, at most KEY_BYTES
  logic                   key_en;
  enc24_t                 le_klen;  // left_encode(8 key bytes)

  // The key response's lane field is routing for the key store only.
  logic                   unused_key_rsp_lane;
  assign unused_key_rsp_lane = key_rsp_i.lane;

  assign key_load = krsp_i && key_rsp_valid_i && (key_rsp_i.status == hce_pkg::ST_OK);
  assign key_en = key_load || clr_i;
  // The response's key, its length clamped to the slot size and the bytes above it cleared.
  assign klen_rsp = (key_rsp_i.len > KEY_LEN_MAX) ? KEY_LEN_MAX : key_rsp_i.len;
  always_comb begin
    for (int unsigned b = 0; b < KEY_BYTES; b++) begin
      key_rsp[8*b+:8] = (KEY_LEN_W'(b) < klen_rsp) ? key_rsp_i.key[8*b+:8] : 8'h00;
    end
  end

  assign key_d = clr_i ? '0 : key_rsp;
  assign klen_d = clr_i ? '0 : klen_rsp;
  assign le_klen = left_encode24({14'h0, klen_d, 3'b000});

  // left_encode(rate) || left_encode(8 key bytes). The key is at most 64 bytes: its
  // left_encode has at most 3 bytes.
  assign khdr_d = {le_klen.bytes[23:0], hce_pkg::mode_block_bytes(job_i.mode), LE_ONE_BYTE};
  assign khdr_cnt_d = le_klen.cnt + CNT_LE_RATE;

  assign key_req_valid_o = kreq_i;
  always_comb begin
    key_req_o      = '0;
    key_req_o.slot = job_i.key_slot;
    key_req_o.mode = job_i.mode;
    key_req_o.lane = 1'b0;
    // The job's identity: its queue for the policy, and the key store's match of the job's
    // release (its final squeeze command) and end (its status). Every OP_MAC job, a keyed
    // OP_INIT and an HMAC OP_FINAL fetch; the other parts of a keyed session send a HOLD. A part
    // after its OP_INIT is bound to the load count of its session.
    key_req_o.id   = job_i.id;
    key_req_o.kind = sess_i.key_hold ? hce_pkg::KEY_USE_HOLD : hce_pkg::KEY_USE_FETCH;
    key_req_o.sess = sess_i.key_sess;
    key_req_o.gen  = sess_i.key_gen;
  end

  // The key is secret: it is reset, and cleared as soon as the job no longer needs it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q      <= '0;
      klen_q     <= '0;
      khdr_q     <= '0;
      khdr_cnt_q <= '0;
    end else if (key_en) begin
      key_q      <= key_d;
      klen_q     <= klen_d;
      khdr_q     <= khdr_d;
      khdr_cnt_q <= khdr_cnt_d;
    end
  end

  assign key_o      = key_q;
  assign key_len_o  = klen_q;
  assign khdr_o     = khdr_q;
  assign khdr_cnt_o = khdr_cnt_q;

  // Header fields the key request does not carry.
  logic unused_job;

  assign unused_job = ^{job_i, sess_i};

endmodule

`default_nettype wire
