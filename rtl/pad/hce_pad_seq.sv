// Job sequencer of the framing unit: job headers, checks, key requests, passes, squeeze commands.
//
// Function: takes one job header (two for a dual-lane pair, lane 0 first), checks opcode, mode
// and output length, requests the key of an OP_MAC job and waits for the response, then runs
// the passes: one core_cmd_t per pass, the lanes' segment sequences (pass_start_o), and one
// sqz_cmd_t per lane when the pass's final words have left. HMAC runs an inner pass (digest fed
// back) and an outer pass; every other job runs one pass. A job lane that fails before its
// first pass still runs one pass of the empty message with its output suppressed, so every job
// lane has at least one complete pass and exactly one squeeze command without feedback (the one
// that carries its status). abort_i and key_zeroize_i end the running job lanes through the
// lanes' error path. The job ends when its streams are consumed up to last and no inner digest
// is owed.
// Latency: job header to core_cmd_t valid 3 cycles (5 plus the key store for OP_MAC).
// Handshakes: job_*, key_req_*, core_cmd_* and sqz_* valid/ready (all outputs from registers
// or from the state register); key_rsp_valid_i is taken in the cycle it is high.

`default_nettype none

module hce_pad_seq
  import hce_pad_pkg::*;
(
  input  wire logic                            clk_i,             // eclk
  input  wire logic                            rst_ni,            // eclk reset, active low
  // Job headers
  input  wire logic                            job_valid_i,
  output logic                                 job_ready_o,
  input  wire hce_pkg::eng_job_t               job_i,
  // Key store
  output logic                                 key_req_valid_o,
  input  wire logic                            key_req_ready_i,
  output hce_pkg::key_req_t                    key_req_o,
  input  wire logic                            key_rsp_valid_i,
  input  wire hce_pkg::key_rsp_t               key_rsp_i,
  input  wire logic                            key_zeroize_i,     // end the MAC job
  input  wire logic                            abort_i,           // end the running job
  // Core command
  output logic                                 core_cmd_valid_o,
  input  wire logic                            core_cmd_ready_i,
  output hce_pkg::core_cmd_t                   core_cmd_o,
  output logic                                 cmd_sent_o,        // block words may leave
  output logic                                 dual_o,            // the pass runs both lanes
  // Squeeze commands (into the command FIFO)
  output logic                                 sqz_valid_o,
  input  wire logic                            sqz_ready_i,
  output hce_pkg::sqz_cmd_t                    sqz_o,
  // Lanes
  output logic                                 job_start_o,       // pulse to both lanes
  output logic                                 pass_start_o,      // pulse to both lanes
  output lane_cfg_t [1:0]                      cfg_o,
  output logic [1:0]                           err_set_o,
  output hce_pkg::status_e [1:0]               err_code_o,
  output logic [hce_pkg::KEY_W-1:0]            key_o,             // zero above key_len_o
  output logic [hce_pkg::KEY_LEN_W-1:0]        key_len_o,
  output logic [39:0]                          khdr_o,
  output logic [CNT_W-1:0]                     khdr_cnt_o,
  output logic                                 fb_pending_o,      // an inner digest is owed
  input  wire logic                            fb_last_i,         // its last beat was taken
  input  wire hce_pkg::status_e [1:0]          status_i,
  input  wire logic [1:0]                      pass_done_i,
  input  wire logic [1:0]                      strm_last_i,
  output logic                                 idle_o
);

  // Sequencer states.
  typedef enum logic [3:0] {
    SQ_IDLE = 4'd0,  // waiting for a job header
    SQ_JOB1 = 4'd1,  // waiting for lane 1's header of a pair
    SQ_DEC  = 4'd2,  // checks and pass configuration
    SQ_KREQ = 4'd3,  // key request out
    SQ_KRSP = 4'd4,  // waiting for the key response
    SQ_PASS = 4'd5,  // pass start
    SQ_CMD  = 4'd6,  // core command out
    SQ_RUN  = 4'd7,  // lanes sending the pass's blocks
    SQ_SQZ0 = 4'd8,  // squeeze command of lane 0
    SQ_SQZ1 = 4'd9,  // squeeze command of lane 1 (dual)
    SQ_END  = 4'd10  // waiting for the streams' last beats and the inner digest
  } sq_state_e;

  localparam int unsigned KEY_BYTES = hce_pkg::KEY_W / 8;

  sq_state_e                   sq_state_q;
  sq_state_e                   sq_state_d;
  hce_pkg::eng_job_t [1:0]     sq_job_q;         // job headers, lane 0 and lane 1
  logic [1:0]                  sq_job_en;
  logic                        sq_dual_q;        // the job is a dual-lane pair
  logic                        sq_dual_d;
  logic                        sq_outer_q;       // HMAC outer pass
  logic                        sq_outer_d;
  logic                        sq_dec_outer;     // configuration being built is the outer pass
  logic                        sq_abort_q;       // abort seen during this job
  logic                        sq_abort_d;
  logic                        sq_zero_q;        // key zeroized during this MAC job
  logic                        sq_zero_d;
  logic                        sq_fbp_q;         // inner digest owed
  logic                        sq_fbp_d;
  logic                        sq_job_fire;

  hce_pkg::status_e [1:0]      sq_dec_st;        // checks of each lane's header
  logic [1:0]                  sq_dec_nop;       // OP_NOP: no output, status OK
  lane_cfg_t [1:0]             sq_dec_cfg;
  hce_pkg::core_alg_e [1:0]    sq_dec_alg;
  lane_cfg_t [1:0]             sq_cfg_q;
  hce_pkg::core_alg_e [1:0]    sq_alg_q;
  logic [1:0]                  sq_nop_q;
  logic                        sq_cfg_en;

  logic [hce_pkg::KEY_W-1:0]   sq_key_q;
  logic [hce_pkg::KEY_W-1:0]   sq_key_d;
  logic [hce_pkg::KEY_LEN_W-1:0] sq_klen_q;
  logic [hce_pkg::KEY_LEN_W-1:0] sq_klen_d;
  logic [39:0]                 sq_khdr_q;
  logic [39:0]                 sq_khdr_d;
  logic [CNT_W-1:0]            sq_khdr_cnt_q;
  logic [CNT_W-1:0]            sq_khdr_cnt_d;
  logic                        sq_key_en;
  logic                        sq_mac;           // lane 0 runs an OP_MAC job
  logic                        sq_hmac;          // lane 0 runs HMAC
  logic                        sq_active;        // a job is between its checks and its end
  logic                        sq_lane_sel;      // lane of the squeeze command
  logic                        sq_sqz_fb;        // the squeeze command feeds its digest back

  assign sq_job_fire = job_valid_i && job_ready_o;
  assign job_ready_o = (sq_state_q == SQ_IDLE) || (sq_state_q == SQ_JOB1);
  assign sq_mac      = (sq_job_q[0].opcode == hce_pkg::OP_MAC) && !sq_dual_q;
  assign sq_hmac     = sq_mac && hce_pkg::mode_is_sha2(sq_job_q[0].mode);
  assign sq_active   = (sq_state_q != SQ_IDLE) && (sq_state_q != SQ_JOB1) &&
                       (sq_state_q != SQ_END);
  assign idle_o      = (sq_state_q == SQ_IDLE);
  // The outer pass's configuration is loaded when the inner pass's squeeze command leaves.
  assign sq_dec_outer = sq_outer_q || (sq_state_q == SQ_SQZ0);

  // ---------------------------------------------------------------------------------------------
  // Header checks and pass configuration, one lane each
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < 2; l++) begin : gen_dec
    hce_pkg::eng_job_t   dj;
    hce_pkg::mode_e      dm;
    logic                d_sha2;
    logic                d_kmac;
    logic                d_hmac;
    logic                d_cust;
    logic [7:0]          d_rate;
    logic [7:0]          d_dig;
    logic [hce_pkg::LEN_W-1:0] d_out;
    logic [35:0]         d_le_n;
    logic [35:0]         d_le_s;
    logic [51:0]         d_re_l;
    logic [39:0]         d_l_bits;

    assign dj       = sq_job_q[l];
    assign dm       = dj.mode;
    assign d_sha2   = hce_pkg::mode_is_sha2(dm);
    assign d_kmac   = hce_pkg::mode_is_kmac(dm);
    assign d_hmac   = (dj.opcode == hce_pkg::OP_MAC) && d_sha2;
    assign d_rate   = hce_pkg::mode_block_bytes(dm);
    assign d_dig    = hce_pkg::mode_digest_bytes(dm);
    assign d_out    = (dj.out_len == '0) ? hce_pkg::LEN_W'(d_dig) : dj.out_len;
    // cSHAKE with N and S both empty is SHAKE (NIST SP 800-185 section 3.3).
    assign d_cust   = hce_pkg::mode_has_cust(dm) &&
                      (d_kmac || (dj.n_len != '0) || (dj.s_len != '0));
    assign d_le_n   = left_encode24({5'b0, dj.n_len, 3'b000});
    assign d_le_s   = left_encode24({5'b0, dj.s_len, 3'b000});
    // L = 0 for KMACXOF (NIST SP 800-185 section 4.3.1).
    assign d_l_bits = hce_pkg::mode_is_xof(dm) ? '0 : {5'b0, d_out, 3'b000};
    assign d_re_l   = right_encode40(d_l_bits);

    // Checks: opcode, then mode for the opcode, then output length of a fixed-output mode.
    always_comb begin
      sq_dec_st[l]  = hce_pkg::ST_OK;
      sq_dec_nop[l] = 1'b0;
      unique case (dj.opcode)
        hce_pkg::OP_NOP: begin
          sq_dec_nop[l] = 1'b1;
        end
        hce_pkg::OP_HASH: begin
          if (!hce_pkg::mode_is_valid(dm) || d_kmac ||
              (sq_dual_q && !hce_pkg::mode_is_sha256_family(dm))) begin
            sq_dec_st[l] = hce_pkg::ST_BAD_MODE;
          end
        end
        hce_pkg::OP_MAC: begin
          if (!(d_sha2 || d_kmac) || sq_dual_q) begin
            sq_dec_st[l] = hce_pkg::ST_BAD_MODE;
          end
        end
        default: begin
          sq_dec_st[l] = hce_pkg::ST_BAD_OPCODE;
        end
      endcase
      if ((sq_dec_st[l] == hce_pkg::ST_OK) && !sq_dec_nop[l] && !hce_pkg::mode_is_xof(dm) &&
          (dj.out_len > hce_pkg::LEN_W'(d_dig))) begin
        sq_dec_st[l] = hce_pkg::ST_BAD_LENGTH;
      end
    end

    // Pass configuration. A lane with nothing to do (error, OP_NOP) runs the empty message
    // with SHA-256 framing: one block.
    always_comb begin
      lane_cfg_t c;
      c           = '0;
      c.sha2      = 1'b1;
      c.blk_words = BLKW_W'(8);
      c.pad_byte  = PADB_SHA2;
      c.hkey_pad  = HMAC_IPAD;
      c.hdr       = {16'h0, d_le_n[31:0], d_rate, 8'h01};
      c.hdr_cnt   = d_le_n[35:32] + CNT_W'(2);
      c.hdr2      = d_le_s[31:0];
      c.hdr2_cnt  = d_le_s[35:32];
      c.renc      = d_re_l[47:0];
      c.renc_cnt  = d_re_l[51:48];
      c.n_len     = dj.n_len;
      c.s_len     = dj.s_len;
      c.msg_len   = dj.msg_len;
      sq_dec_alg[l] = hce_pkg::CALG_SHA256;
      if ((sq_dec_st[l] == hce_pkg::ST_OK) && !sq_dec_nop[l]) begin
        sq_dec_alg[l] = hce_pkg::mode_core_alg(dm);
        c.sha2        = d_sha2;
        c.len128      = d_sha2 && !hce_pkg::mode_is_sha256_family(dm);
        c.blk_words   = BLKW_W'(d_rate >> 3);
        if (d_sha2) begin
          c.pad_byte = PADB_SHA2;
        end else if (d_cust) begin
          c.pad_byte = PADB_CSHAKE;
        end else if (hce_pkg::mode_is_xof(dm)) begin
          c.pad_byte = PADB_SHAKE;
        end else begin
          c.pad_byte = PADB_SHA3;
        end
        c.hkey     = d_hmac;
        c.hkey_pad = sq_dec_outer ? HMAC_OPAD : HMAC_IPAD;
        c.cust     = d_cust;
        c.n_strm   = !(d_kmac && (dj.n_len == '0));
        c.kmac     = d_kmac;
        c.msg      = !(d_hmac && sq_dec_outer);
        c.fb       = d_hmac && sq_dec_outer;
        if (d_kmac && (dj.n_len == '0)) begin
          // left_encode(rate) || left_encode(32) || "KMAC"
          c.hdr     = {KMAC_NAME, 8'h20, 8'h01, d_rate, 8'h01};
          c.hdr_cnt = CNT_W'(8);
        end
      end
      sq_dec_cfg[l] = c;
    end
  end : gen_dec

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    sq_state_d = sq_state_q;
    unique case (sq_state_q)
      SQ_IDLE: begin
        if (sq_job_fire) begin
          sq_state_d = job_i.paired ? SQ_JOB1 : SQ_DEC;
        end
      end
      SQ_JOB1: begin
        if (sq_job_fire) begin
          sq_state_d = SQ_DEC;
        end
      end
      SQ_DEC: begin
        sq_state_d = (sq_mac && (sq_dec_st[0] == hce_pkg::ST_OK) && !sq_abort_q) ? SQ_KREQ :
                     SQ_PASS;
      end
      SQ_KREQ: begin
        if (key_req_ready_i) begin
          sq_state_d = SQ_KRSP;
        end
      end
      SQ_KRSP: begin
        if (key_rsp_valid_i) begin
          sq_state_d = SQ_PASS;
        end
      end
      SQ_PASS: begin
        sq_state_d = SQ_CMD;
      end
      SQ_CMD: begin
        if (core_cmd_ready_i) begin
          sq_state_d = SQ_RUN;
        end
      end
      SQ_RUN: begin
        if (pass_done_i[0] && (pass_done_i[1] || !sq_dual_q)) begin
          sq_state_d = SQ_SQZ0;
        end
      end
      SQ_SQZ0: begin
        if (sqz_ready_i) begin
          if (sq_dual_q) begin
            sq_state_d = SQ_SQZ1;
          end else if (sq_sqz_fb) begin
            sq_state_d = SQ_PASS;
          end else begin
            sq_state_d = SQ_END;
          end
        end
      end
      SQ_SQZ1: begin
        if (sqz_ready_i) begin
          sq_state_d = SQ_END;
        end
      end
      SQ_END: begin
        if (strm_last_i[0] && (strm_last_i[1] || !sq_dual_q) && !sq_fbp_q) begin
          sq_state_d = SQ_IDLE;
        end
      end
      default: begin
        sq_state_d = SQ_IDLE;
      end
    endcase
  end

  // Job headers: lane 0's first, lane 1's for a pair.
  always_comb begin
    sq_job_en = '0;
    sq_dual_d = sq_dual_q;
    if (sq_job_fire && (sq_state_q == SQ_IDLE)) begin
      sq_job_en[0] = 1'b1;
      sq_dual_d    = job_i.paired;
    end
    if (sq_job_fire && (sq_state_q == SQ_JOB1)) begin
      sq_job_en[1] = 1'b1;
    end
  end

  // Pass number, abort and zeroize flags of the running job.
  always_comb begin
    sq_outer_d = sq_outer_q;
    sq_abort_d = sq_abort_q;
    sq_zero_d  = sq_zero_q;
    if (sq_state_q == SQ_IDLE) begin
      sq_outer_d = 1'b0;
      sq_abort_d = 1'b0;
      sq_zero_d  = 1'b0;
    end
    if ((sq_state_q == SQ_SQZ0) && sqz_ready_i && sq_sqz_fb) begin
      sq_outer_d = 1'b1;
    end
    if (abort_i && ((sq_state_q != SQ_IDLE) || sq_job_fire)) begin
      sq_abort_d = 1'b1;
    end
    if (key_zeroize_i && sq_mac && (sq_state_q >= SQ_KREQ) && (sq_state_q <= SQ_SQZ0)) begin
      sq_zero_d = 1'b1;
    end
  end

  // Configuration registers: loaded for the first pass and again for the HMAC outer pass.
  assign sq_cfg_en = (sq_state_q == SQ_DEC) || ((sq_state_q == SQ_SQZ0) && sqz_ready_i && sq_sqz_fb);

  // Inner digest owed: from its squeeze command until its last beat.
  always_comb begin
    sq_fbp_d = sq_fbp_q;
    if (fb_last_i) begin
      sq_fbp_d = 1'b0;
    end
    if ((sq_state_q == SQ_SQZ0) && sqz_ready_i && sq_sqz_fb) begin
      sq_fbp_d = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Key register: loaded from the response with the bytes above its length cleared, cleared on
  // zeroize, on abort and at the job's end.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [35:0] le_k;
    sq_key_d      = sq_key_q;
    sq_klen_d     = sq_klen_q;
    sq_khdr_d     = sq_khdr_q;
    sq_khdr_cnt_d = sq_khdr_cnt_q;
    sq_key_en     = 1'b0;
    le_k          = left_encode24({14'h0, key_rsp_i.len, 3'b000});
    if ((sq_state_q == SQ_KRSP) && key_rsp_valid_i && (key_rsp_i.status == hce_pkg::ST_OK)) begin
      sq_key_en = 1'b1;
      for (int unsigned b = 0; b < KEY_BYTES; b++) begin
        sq_key_d[8*b+:8] = (hce_pkg::KEY_LEN_W'(b) < key_rsp_i.len) ? key_rsp_i.key[8*b+:8] :
                           8'h00;
      end
      sq_klen_d     = (key_rsp_i.len > hce_pkg::KEY_LEN_W'(KEY_BYTES)) ?
                      hce_pkg::KEY_LEN_W'(KEY_BYTES) : key_rsp_i.len;
      // left_encode(rate) || left_encode(8 key bytes) of bytepad(encode_string(K), rate)
      sq_khdr_d     = {le_k[23:0], hce_pkg::mode_block_bytes(sq_job_q[0].mode), 8'h01};
      sq_khdr_cnt_d = le_k[35:32] + CNT_W'(2);
    end
    if (key_zeroize_i || abort_i || sq_zero_q || sq_abort_q ||
        ((sq_state_q == SQ_END) && (sq_state_d == SQ_IDLE))) begin
      sq_key_en = 1'b1;
      sq_key_d  = '0;
      sq_klen_d = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign key_req_valid_o = (sq_state_q == SQ_KREQ);
  always_comb begin
    key_req_o      = '0;
    key_req_o.slot = sq_job_q[0].key_slot;
    key_req_o.mode = sq_job_q[0].mode;
    key_req_o.lane = 1'b0;
  end

  assign core_cmd_valid_o = (sq_state_q == SQ_CMD);
  always_comb begin
    core_cmd_o            = '0;
    core_cmd_o.alg        = sq_alg_q[0];
    core_cmd_o.alg_hi     = sq_dual_q ? sq_alg_q[1] : sq_alg_q[0];
    core_cmd_o.dual       = sq_dual_q;
    core_cmd_o.rate_lanes = hce_pkg::LANE_IDX_W'(sq_cfg_q[0].blk_words);
    core_cmd_o.init       = hce_pkg::CINIT_IV;
  end
  assign cmd_sent_o = (sq_state_q == SQ_RUN);
  assign dual_o     = sq_dual_q;

  assign job_start_o  = (sq_state_q == SQ_DEC);
  assign pass_start_o = (sq_state_q == SQ_PASS);
  assign cfg_o        = sq_cfg_q;
  assign key_o        = sq_key_q;
  assign key_len_o    = sq_klen_q;
  assign khdr_o       = sq_khdr_q;
  assign khdr_cnt_o   = sq_khdr_cnt_q;
  assign fb_pending_o = sq_fbp_q;

  // Errors into the lanes (each lane keeps the first).
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      err_set_o[l]  = 1'b0;
      err_code_o[l] = hce_pkg::ST_OK;
      if ((sq_state_q == SQ_DEC) && (sq_dec_st[l] != hce_pkg::ST_OK)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = sq_dec_st[l];
      end else if (sq_abort_q && sq_active) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_ABORTED;
      end else if ((l == 0) && (sq_state_q == SQ_KRSP) && key_rsp_valid_i &&
                   (key_rsp_i.status != hce_pkg::ST_OK)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = key_rsp_i.status;
      end else if ((l == 0) && sq_zero_q && sq_active) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_KEY_ZEROIZED;
      end
    end
  end

  // Squeeze command of the lane in SQ_SQZ0 / SQ_SQZ1.
  assign sq_lane_sel = (sq_state_q == SQ_SQZ1);
  assign sq_sqz_fb   = sq_hmac && !sq_outer_q && (status_i[0] == hce_pkg::ST_OK);
  assign sqz_valid_o = (sq_state_q == SQ_SQZ0) || (sq_state_q == SQ_SQZ1);
  always_comb begin
    hce_pkg::eng_job_t sj;
    hce_pkg::status_e  ss;
    logic [7:0]        dig;
    sj                = sq_job_q[sq_lane_sel];
    ss                = status_i[sq_lane_sel];
    dig               = hce_pkg::mode_digest_bytes(sj.mode);
    sqz_o             = '0;
    sqz_o.alg         = sq_alg_q[sq_lane_sel];
    sqz_o.lane        = sq_lane_sel;
    sqz_o.feedback    = sq_sqz_fb && !sq_lane_sel;
    sqz_o.suppress    = (ss != hce_pkg::ST_OK) || sq_nop_q[sq_lane_sel];
    sqz_o.id          = sj.id;
    sqz_o.core        = sj.core;
    sqz_o.status      = ss;
    if (sqz_o.suppress) begin
      sqz_o.out_len = '0;
    end else if (sqz_o.feedback || (sj.out_len == '0)) begin
      sqz_o.out_len = hce_pkg::LEN_W'(dig);
    end else begin
      sqz_o.out_len = sj.out_len;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_state_q <= SQ_IDLE;
      sq_dual_q  <= 1'b0;
      sq_outer_q <= 1'b0;
      sq_abort_q <= 1'b0;
      sq_zero_q  <= 1'b0;
      sq_fbp_q   <= 1'b0;
    end else begin
      sq_state_q <= sq_state_d;
      sq_dual_q  <= sq_dual_d;
      sq_outer_q <= sq_outer_d;
      sq_abort_q <= sq_abort_d;
      sq_zero_q  <= sq_zero_d;
      sq_fbp_q   <= sq_fbp_d;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : gen_job_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_job_q[l] <= '0;
      end else if (sq_job_en[l]) begin
        sq_job_q[l] <= job_i;
      end
    end
  end : gen_job_reg

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_cfg_q <= '0;
      sq_alg_q <= {hce_pkg::CALG_SHA256, hce_pkg::CALG_SHA256};
      sq_nop_q <= '0;
    end else if (sq_cfg_en) begin
      sq_cfg_q <= sq_dec_cfg;
      sq_alg_q <= sq_dec_alg;
      sq_nop_q <= sq_dec_nop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_key_q      <= '0;
      sq_klen_q     <= '0;
      sq_khdr_q     <= '0;
      sq_khdr_cnt_q <= '0;
    end else if (sq_key_en) begin
      sq_key_q      <= sq_key_d;
      sq_klen_q     <= sq_klen_d;
      sq_khdr_q     <= sq_khdr_d;
      sq_khdr_cnt_q <= sq_khdr_cnt_d;
    end
  end

endmodule

`default_nettype wire
