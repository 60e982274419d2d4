// Job sequencer of the framing unit: job headers, key requests, passes and squeeze commands.
//
// Function: starts one job at a time: a whole-core header (lane 0), a lone paired header (its
// lane only) or a dual-lane pair (a paired lane-0 header and the paired lane-1 header right
// after it, within PairWaitCycles). The next header waits in a one-entry register while a job
// runs (job_ready_o is its empty flag). hce_pad_dec checks and configures each lane, an OP_MAC
// job requests its key, then per pass one core_cmd_t (lanes = the job lanes not aborted), the
// lanes' segment sequences (pass_start_o) and one sqz_cmd_t per job lane once the pass's final
// words have left the lanes. HMAC runs an inner pass (digest fed back) and an outer pass; other
// jobs one pass. A lane that fails before its pass runs one empty pass, output suppressed.
// key_zeroize_i ends a MAC job through the lanes' error path. abort_i[l] ends lane l's job and
// a held header of lane l: no further word, a squeeze command with ST_ABORTED (not paired with
// a pass), the stream consumed up to last; the other lane of a pair goes on.
// Latency: job header to core_cmd_t valid 3 cycles (5 plus the key store for OP_MAC); a lone
// paired lane-0 header waits PairWaitCycles more for a partner.
// Handshakes: job_*, key_req_*, core_cmd_* and sqz_* valid/ready, all from registers; an abort
// withdraws core_cmd_valid_o or changes its lanes (the core blocks it in the abort cycle);
// key_rsp_valid_i is taken in the cycle it is high.

`default_nettype none

module hce_pad_seq
  import hce_pad_pkg::*;
#(
    parameter int unsigned PairWaitCycles = 3  // cycles a paired lane-0 header waits for lane 1
) (
    input  wire logic                              clk_i,             // eclk
    input  wire logic                              rst_ni,            // eclk reset, active low
    // Job headers
    input  wire logic                              job_valid_i,
    output logic                                   job_ready_o,
    input  wire hce_pkg::eng_job_t                 job_i,
    // Key store
    output logic                                   key_req_valid_o,
    input  wire logic                              key_req_ready_i,
    output hce_pkg::key_req_t                      key_req_o,
    input  wire logic                              key_rsp_valid_i,
    input  wire hce_pkg::key_rsp_t                 key_rsp_i,
    input  wire logic                              key_zeroize_i,     // end the MAC job
    input  wire logic              [          1:0] abort_i,           // end lane l's job
    // Core command
    output logic                                   core_cmd_valid_o,
    input  wire logic                              core_cmd_ready_i,
    output hce_pkg::core_cmd_t                     core_cmd_o,
    output logic                                   cmd_sent_o,        // block words may leave
    output logic                   [          1:0] lanes_o,           // job lanes of the job
    output logic                   [          1:0] aborted_o,         // job lanes aborted
    // Squeeze commands
    output logic                                   sqz_valid_o,
    input  wire logic                              sqz_ready_i,
    output hce_pkg::sqz_cmd_t                      sqz_o,
    // Lanes
    output logic                                   job_start_o,       // pulse to both lanes
    output logic                                   pass_start_o,      // pulse to both lanes
    output logic                                   job_run_o,         // the lanes own their streams
    output lane_cfg_t              [          1:0] cfg_o,
    output logic                   [          1:0] err_set_o,         // end the lane, err_code_o
    output hce_pkg::status_e       [          1:0] err_code_o,
    output logic                   [    KEY_W-1:0] key_o,             // zero above key_len_o
    output logic                   [KEY_LEN_W-1:0] key_len_o,
    output logic                   [   KHDR_W-1:0] khdr_o,            // SEG_KHDR bytes
    output logic                   [    CNT_W-1:0] khdr_cnt_o,
    output logic                                   fb_pending_o,      // an inner digest is owed
    input  wire logic                              fb_last_i,         // its last beat was taken
    input  wire hce_pkg::status_e  [          1:0] status_i,          // lane status
    input  wire logic              [          1:0] pass_done_i,       // lane sent its final word
    input  wire logic              [          1:0] strm_last_i,       // lane stream consumed
    output logic                                   idle_o,
    // Session control (hce_pad_sess): with a header it offers while the framing unit is idle
    input  wire sess_cfg_t                         sess_i,
    input  wire logic                              sess_ecc_i,        // end lane 0: ST_ECC_CTX
    output hce_pkg::status_e                       sess_status_o      // lane 0 status
);

  localparam int unsigned NLANES = 2;
  localparam int unsigned KEY_BYTES = KEY_W / 8;
  localparam logic [KEY_LEN_W-1:0] KEY_LEN_MAX = KEY_LEN_W'(KEY_BYTES);

  // Sequencer states.
  typedef enum logic [3:0] {
    SQ_IDLE = 4'd0,  // waiting for a job header
    SQ_JOB1 = 4'd1,  // paired lane-0 header: waiting for lane 1's header
    SQ_DEC  = 4'd2,  // checks and pass configuration registered
    SQ_KREQ = 4'd3,  // key request out
    SQ_KRSP = 4'd4,  // waiting for the key response
    SQ_PASS = 4'd5,  // pass start
    SQ_CMD  = 4'd6,  // core command out
    SQ_RUN  = 4'd7,  // lanes sending the pass's blocks
    SQ_SQZ0 = 4'd8,  // squeeze command of lane 0
    SQ_SQZ1 = 4'd9,  // squeeze command of lane 1 (dual)
    SQ_END  = 4'd10  // waiting for the streams' last beats and the inner digest
  } sq_state_e;

  localparam int unsigned WAIT_W = $clog2(PairWaitCycles + 1);

  if (PairWaitCycles < 1) begin : gen_wait_check
    $error("hce_pad_seq: PairWaitCycles must be at least 1");
  end

  sq_state_e                          sq_state_q;
  sq_state_e                          sq_state_d;
  sq_state_e                          sq_sqz_first;  // first squeeze state of the job
  hce_pkg::eng_job_t  [          1:0] sq_job_q;  // job headers, lane 0 and lane 1
  logic               [          1:0] sq_job_en;
  logic               [          1:0] sq_lanes_q;  // job lanes of the job
  logic               [          1:0] sq_lanes_d;
  logic               [          1:0] sq_alive;  // job lanes not aborted
  logic                               sq_all_aborted;  // every job lane aborted
  logic               [   WAIT_W-1:0] sq_wait_q;  // cycles left for lane 1's header
  logic               [   WAIT_W-1:0] sq_wait_d;
  logic                               sq_outer_q;  // HMAC outer pass
  logic                               sq_outer_d;
  logic               [          1:0] sq_abort_q;  // per job lane: abort seen during this job
  logic               [          1:0] sq_abort_d;

  // Header register: the next header, held while a job runs; a header passes straight through
  // when the register is empty and the sequencer takes it in the cycle it arrives.
  logic                               hd_valid_q;
  logic                               hd_valid_d;
  hce_pkg::eng_job_t                  hd_q;
  logic               [          1:0] hd_abort_q;  // its lane was aborted while it was held
  logic               [          1:0] hd_abort_d;
  logic                               hdr_valid;  // a header is offered to the sequencer
  hce_pkg::eng_job_t                  hdr;
  logic               [          1:0] hdr_abort;  // aborts that apply to the offered header
  logic               [          1:0] hdr_lane_bit;  // its job lane
  logic                               hdr_partner;  // it is lane 1 of a pair
  logic                               hdr_take;  // the sequencer takes it
  logic                               hd_load;  // the port's header enters the register
  logic                               sq_zero_q;  // key zeroized during this MAC job
  logic                               sq_zero_d;
  logic                               sq_fbp_q;  // inner digest owed
  logic                               sq_fbp_d;

  hce_pkg::status_e   [          1:0] sq_dec_st;  // checks of each lane's header
  logic               [          1:0] sq_dec_nop;  // OP_NOP: no output, status OK
  // HMAC runs in lane 0 only: lane 1's decode of it is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [          1:0] sq_dec_hmac;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_cfg_t          [          1:0] sq_dec_cfg;
  hce_pkg::core_alg_e [          1:0] sq_dec_alg;
  logic                               sq_dec_outer;  // configuration being built is the outer pass
  lane_cfg_t          [          1:0] sq_cfg_q;
  hce_pkg::core_alg_e [          1:0] sq_alg_q;
  logic               [          1:0] sq_nop_q;
  logic                               sq_cfg_en;

  logic               [    KEY_W-1:0] sq_key_q;
  logic               [    KEY_W-1:0] sq_key_d;
  logic               [KEY_LEN_W-1:0] sq_klen_q;
  logic               [KEY_LEN_W-1:0] sq_klen_d;
  logic               [   KHDR_W-1:0] sq_khdr_q;
  logic               [   KHDR_W-1:0] sq_khdr_d;
  logic               [    CNT_W-1:0] sq_khdr_cnt_q;
  logic               [    CNT_W-1:0] sq_khdr_cnt_d;
  logic                               sq_key_load;  // good key response
  logic                               sq_key_clr;  // zeroize, abort or job end
  logic               [    KEY_W-1:0] sq_key_rsp;  // response key, bytes above its length zero
  logic               [KEY_LEN_W-1:0] sq_klen_rsp;  // response length, at most KEY_BYTES
  logic                               sq_key_en;
  enc24_t                             sq_le_klen;  // left_encode(8 key bytes)

  logic                               sq_mac;  // lane 0 runs an OP_MAC job
  logic                               sq_active;  // between the checks and the last command
  logic                               sq_key_use;  // the key is still to be absorbed
  logic                               sq_sqz_fire;
  logic                               sq_sqz_fb;  // the squeeze command feeds its digest back
  logic                               sq_fb_issue;  // the inner pass's command is taken
  logic                               sq_lane_sel;  // lane of the squeeze command

  // The key response's lane field is routing for the key store only.
  logic                               unused_key_rsp_lane;
  assign unused_key_rsp_lane = key_rsp_i.lane;

  // Session control of the running job, taken with a header that comes straight from the port
  // (the session control offers its headers only to an idle framing unit). A pass with fewer
  // bytes than a block has no core command and no squeeze command (sq_nocore).
  sess_cfg_t sq_sess_q;
  logic      sq_nocore;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sess_reg
    if (!rst_ni) begin
      sq_sess_q <= '0;
    end else if (hdr_take && (sq_state_q == SQ_IDLE)) begin
      sq_sess_q <= hd_valid_q ? '0 : sess_i;
    end
  end

  assign sq_nocore = sq_sess_q.nocore && (sq_dec_st[0] == hce_pkg::ST_OK);
  assign sess_status_o = status_i[0];

  assign sq_sqz_fire = sqz_valid_o && sqz_ready_i;
  assign sq_mac = (sq_job_q[0].opcode == hce_pkg::OP_MAC) && (sq_lanes_q == 2'b01);
  assign sq_active = (sq_state_q != SQ_IDLE) && (sq_state_q != SQ_JOB1) && (sq_state_q != SQ_END);
  assign sq_alive = sq_lanes_q & ~sq_abort_q;
  assign sq_all_aborted = (sq_alive == '0);

  // ---------------------------------------------------------------------------------------------
  // Header register
  // ---------------------------------------------------------------------------------------------
  assign job_ready_o = !hd_valid_q;
  assign hdr_valid = hd_valid_q || job_valid_i;
  assign hdr = hd_valid_q ? hd_q : job_i;
  assign hdr_lane_bit = (hdr.paired && hdr.lane) ? 2'b10 : 2'b01;
  assign hdr_abort = abort_i | (hd_valid_q ? hd_abort_q : 2'b00);
  assign hdr_partner = hdr_valid && hdr.paired && hdr.lane;
  assign hdr_take     = hdr_valid && ((sq_state_q == SQ_IDLE) ||
                                      ((sq_state_q == SQ_JOB1) && hdr_partner));
  assign hd_load = job_valid_i && job_ready_o && !hdr_take;

  always_comb begin
    hd_valid_d = hd_valid_q;
    hd_abort_d = hd_abort_q;
    if (hd_load) begin
      hd_valid_d = 1'b1;
      hd_abort_d = '0;
    end else if (hdr_take) begin
      hd_valid_d = 1'b0;
    end
    // A held header whose lane is aborted becomes an aborted job when it starts.
    if (hd_valid_d) begin
      hd_abort_d = hd_abort_d | (abort_i & hdr_lane_bit);
    end
  end
  // The key is in use from its request to the last word of the last pass.
  assign sq_key_use = (sq_state_q >= SQ_KREQ) && (sq_state_q <= SQ_SQZ0);
  // The outer pass's configuration is loaded when the inner pass's squeeze command leaves.
  assign sq_dec_outer = sq_outer_q || (sq_state_q == SQ_SQZ0);
  assign sq_sqz_fb    = sq_dec_hmac[0] && sq_mac && !sq_outer_q && !sq_abort_q[0] &&
                        (status_i[0] == hce_pkg::ST_OK);
  assign sq_fb_issue = (sq_state_q == SQ_SQZ0) && sq_sqz_fire && sq_sqz_fb;

  // ---------------------------------------------------------------------------------------------
  // Header checks and pass configuration, one lane each
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_dec
    hce_pad_dec u_dec (
        .job_i   (sq_job_q[l]),
        .dual_i  (sq_job_q[l].paired),
        .outer_i (sq_dec_outer),
        .sess_i  (sq_sess_q),
        .status_o(sq_dec_st[l]),
        .nop_o   (sq_dec_nop[l]),
        .hmac_o  (sq_dec_hmac[l]),
        .alg_o   (sq_dec_alg[l]),
        .cfg_o   (sq_dec_cfg[l])
    );
  end : gen_dec

  // ---------------------------------------------------------------------------------------------
  // State machine. After an abort the job skips the key request (unless already out), the core
  // command and the pass, and goes to its squeeze commands.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    sq_state_d = sq_state_q;
    unique case (sq_state_q)
      // Waiting for a job header: a paired lane-0 header waits for its partner.
      SQ_IDLE: begin
        if (hdr_take) begin
          sq_state_d = (hdr.paired && !hdr.lane) ? SQ_JOB1 : SQ_DEC;
        end
      end
      // Lane 1's header of the pair, or lane 0 alone when another header comes first, the
      // wait ends or lane 0 is aborted.
      SQ_JOB1: begin
        if (hdr_take || (hdr_valid && !hdr_partner) || (sq_wait_q == '0) || sq_abort_q[0]) begin
          sq_state_d = SQ_DEC;
        end
      end
      // Checks registered: a healthy MAC job fetches its key.
      SQ_DEC: begin
        if (sq_mac && (sq_dec_st[0] == hce_pkg::ST_OK) && !sq_abort_q[0] && !abort_i[0]) begin
          sq_state_d = SQ_KREQ;
        end else begin
          sq_state_d = SQ_PASS;
        end
      end
      // A key request once out is held until taken and its response awaited, even after an
      // abort: the key port is not flushed by the abort.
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
      // Pass start, core command, lanes running.
      SQ_PASS: begin
        sq_state_d = sq_all_aborted ? sq_sqz_first : (sq_nocore ? SQ_RUN : SQ_CMD);
      end
      SQ_CMD: begin
        if (sq_all_aborted) begin
          sq_state_d = sq_sqz_first;
        end else if (core_cmd_ready_i && core_cmd_valid_o) begin
          sq_state_d = SQ_RUN;
        end
      end
      // An aborted lane ends its pass at once (pass_done_i).
      SQ_RUN: begin
        if (sq_all_aborted || ((pass_done_i | ~sq_lanes_q) == 2'b11)) begin
          sq_state_d = (sq_nocore && !sq_all_aborted) ? SQ_END : sq_sqz_first;
        end
      end
      // Squeeze commands: lane 0, lane 1 of a pair; the HMAC inner pass goes on to the outer.
      SQ_SQZ0: begin
        if (sq_sqz_fire) begin
          if (sq_lanes_q[1]) begin
            sq_state_d = SQ_SQZ1;
          end else if (sq_sqz_fb) begin
            sq_state_d = SQ_PASS;
          end else begin
            sq_state_d = SQ_END;
          end
        end
      end
      SQ_SQZ1: begin
        if (sq_sqz_fire) begin
          sq_state_d = SQ_END;
        end
      end
      // Streams drained up to last, inner digest taken or dropped.
      SQ_END: begin
        if (((strm_last_i | ~sq_lanes_q) == 2'b11) && !sq_fbp_q) begin
          sq_state_d = SQ_IDLE;
        end
      end
      default: begin
        sq_state_d = SQ_IDLE;
      end
    endcase
  end

  // First squeeze state of the job: lane 0's, or lane 1's for a lone lane-1 job.
  assign sq_sqz_first = sq_lanes_q[0] ? SQ_SQZ0 : SQ_SQZ1;

  // Job headers: a header into its lane's register, the partner into lane 1's.
  always_comb begin
    sq_job_en  = '0;
    sq_lanes_d = sq_lanes_q;
    if (hdr_take && (sq_state_q == SQ_IDLE)) begin
      sq_job_en  = hdr_lane_bit;
      sq_lanes_d = hdr_lane_bit;
    end else if (hdr_take) begin
      sq_job_en  = 2'b10;
      sq_lanes_d = 2'b11;
    end
  end

  // Wait for the partner of a paired lane-0 header.
  always_comb begin
    sq_wait_d = sq_wait_q;
    if (sq_state_q == SQ_IDLE) begin
      sq_wait_d = WAIT_W'(PairWaitCycles);
    end else if ((sq_state_q == SQ_JOB1) && (sq_wait_q != '0)) begin
      sq_wait_d = sq_wait_q - 1'b1;
    end
  end

  // Pass number: the outer pass follows the inner pass's feedback command.
  always_comb begin
    sq_outer_d = sq_outer_q;
    if (sq_state_q == SQ_IDLE) begin
      sq_outer_d = 1'b0;
    end else if (sq_fb_issue) begin
      sq_outer_d = 1'b1;
    end
  end

  // Abort of a job lane between its header and the job's end, including an abort of its lane
  // while the header was held.
  always_comb begin
    sq_abort_d = sq_abort_q | (abort_i & sq_lanes_q);
    if (sq_state_q == SQ_IDLE) begin
      sq_abort_d = '0;
    end
    if (hdr_take) begin
      sq_abort_d = sq_abort_d | (hdr_abort & hdr_lane_bit);
    end
  end

  // Zeroization of the key while the job still uses it.
  always_comb begin
    sq_zero_d = sq_zero_q;
    if (key_zeroize_i && sq_mac && sq_key_use) begin
      sq_zero_d = 1'b1;
    end else if (sq_state_q == SQ_IDLE) begin
      sq_zero_d = 1'b0;
    end
  end

  // Inner digest owed: from its squeeze command until its last beat; an abort drops it (the
  // squeeze unit ends an aborted feedback request without a last beat).
  always_comb begin
    sq_fbp_d = sq_fbp_q;
    if (abort_i[0] || fb_last_i) begin
      sq_fbp_d = 1'b0;
    end else if (sq_fb_issue) begin
      sq_fbp_d = 1'b1;
    end
  end

  // Configuration registers: loaded for the first pass and again for the HMAC outer pass.
  assign sq_cfg_en = (sq_state_q == SQ_DEC) || sq_fb_issue;

  // ---------------------------------------------------------------------------------------------
  // Key register: loaded from a good response with the bytes above its length cleared; cleared
  // on zeroize, on abort and at the job's end.
  // ---------------------------------------------------------------------------------------------
  assign sq_key_load = (sq_state_q == SQ_KRSP) && key_rsp_valid_i &&
                       (key_rsp_i.status == hce_pkg::ST_OK);
  assign sq_key_clr  = key_zeroize_i || abort_i[0] || sq_zero_q || sq_abort_q[0] ||
                       (sq_state_q == SQ_IDLE);
  assign sq_key_en = sq_key_load || sq_key_clr;
  // The response's key, its length clamped to the slot size and the bytes above it cleared.
  assign sq_klen_rsp = (key_rsp_i.len > KEY_LEN_MAX) ? KEY_LEN_MAX : key_rsp_i.len;
  always_comb begin
    for (int unsigned b = 0; b < KEY_BYTES; b++) begin
      sq_key_rsp[8*b+:8] = (KEY_LEN_W'(b) < sq_klen_rsp) ? key_rsp_i.key[8*b+:8] : 8'h00;
    end
  end

  assign sq_key_d = sq_key_clr ? '0 : sq_key_rsp;
  assign sq_klen_d = sq_key_clr ? '0 : sq_klen_rsp;
  assign sq_le_klen = left_encode24({14'h0, sq_klen_d, 3'b000});

  // left_encode(rate) || left_encode(8 key bytes), the start of bytepad(encode_string(K), rate).
  // The key is at most 64 bytes: its left_encode has at most 3 bytes.
  assign sq_khdr_d = {
    sq_le_klen.bytes[23:0], hce_pkg::mode_block_bytes(sq_job_q[0].mode), LE_ONE_BYTE
  };
  assign sq_khdr_cnt_d = sq_le_klen.cnt + CNT_LE_RATE;

  // ---------------------------------------------------------------------------------------------
  // Key request and core command
  // ---------------------------------------------------------------------------------------------
  assign key_req_valid_o = (sq_state_q == SQ_KREQ);
  always_comb begin
    key_req_o      = '0;
    key_req_o.slot = sq_job_q[0].key_slot;
    key_req_o.mode = sq_job_q[0].mode;
    key_req_o.lane = 1'b0;
  end

  // The command names the job lanes still alive; a lane aborted while it is offered is dropped
  // from it in the next cycle (the core takes no command in an abort cycle).
  assign core_cmd_valid_o = (sq_state_q == SQ_CMD) && !sq_all_aborted;
  always_comb begin
    core_cmd_o            = '0;
    core_cmd_o.alg        = sq_alive[0] ? sq_alg_q[0] : sq_alg_q[1];
    core_cmd_o.alg_hi     = sq_alive[1] ? sq_alg_q[1] : sq_alg_q[0];
    core_cmd_o.lanes      = sq_alive;
    core_cmd_o.rate_lanes = sq_cfg_q[0].frm.blk_words;
    // A session part starts where its restore left the core; a failed one from the IV.
    core_cmd_o.init       = (sq_dec_st[0] == hce_pkg::ST_OK) ? sq_sess_q.init : hce_pkg::CINIT_IV;
  end
  assign cmd_sent_o   = (sq_state_q == SQ_RUN) && !sq_all_aborted;
  assign lanes_o      = sq_lanes_q;
  assign aborted_o    = sq_abort_q;

  // ---------------------------------------------------------------------------------------------
  // Lane controls
  // ---------------------------------------------------------------------------------------------
  assign job_start_o  = (sq_state_q == SQ_DEC);
  assign pass_start_o = (sq_state_q == SQ_PASS);
  assign job_run_o    = (sq_state_q != SQ_IDLE) && (sq_state_q != SQ_JOB1);
  assign cfg_o        = sq_cfg_q;
  assign key_o        = sq_key_q;
  assign key_len_o    = sq_klen_q;
  assign khdr_o       = sq_khdr_q;
  assign khdr_cnt_o   = sq_khdr_cnt_q;
  assign fb_pending_o = sq_fbp_q;
  assign idle_o       = (sq_state_q == SQ_IDLE) && !hd_valid_q;

  // Errors into the lanes (each lane keeps the first; the abort reaches the lanes directly).
  // A zeroization is applied from the next pass start or block on, never to a squeeze command
  // already offered.
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      err_set_o[l]  = 1'b0;
      err_code_o[l] = hce_pkg::ST_OK;
      if (sq_state_q == SQ_DEC) begin
        err_set_o[l]  = (sq_dec_st[l] != hce_pkg::ST_OK) || sq_abort_q[l];
        err_code_o[l] = (sq_dec_st[l] != hce_pkg::ST_OK) ? sq_dec_st[l] : hce_pkg::ST_ABORTED;
      end else if ((l == 0) && (sq_state_q == SQ_KRSP) && key_rsp_valid_i &&
                   (key_rsp_i.status != hce_pkg::ST_OK)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = key_rsp_i.status;
      end else if ((l == 0) && sess_ecc_i && sq_active) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_ECC_CTX;
      end else if ((l == 0) && sq_zero_q && sq_active && (sq_state_q != SQ_SQZ0) &&
                   (sq_state_q != SQ_SQZ1)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_KEY_ZEROIZED;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Squeeze command of the lane in SQ_SQZ0 / SQ_SQZ1, built from registers
  // ---------------------------------------------------------------------------------------------
  assign sq_lane_sel = (sq_state_q == SQ_SQZ1);
  assign sqz_valid_o = (sq_state_q == SQ_SQZ0) || (sq_state_q == SQ_SQZ1);

  always_comb begin
    // Routing and length fields of the header; the rest is used by the decoder.
    /* verilator lint_off UNUSEDSIGNAL */
    hce_pkg::eng_job_t sj;
    /* verilator lint_on UNUSEDSIGNAL */
    hce_pkg::status_e  ss;
    sj             = sq_job_q[sq_lane_sel];
    ss             = status_i[sq_lane_sel];
    sqz_o          = '0;
    sqz_o.alg      = sq_alg_q[sq_lane_sel];
    sqz_o.lane     = sq_lane_sel;
    sqz_o.feedback = sq_sqz_fb && !sq_lane_sel;
    sqz_o.suppress = (ss != hce_pkg::ST_OK) || sq_nop_q[sq_lane_sel] || sq_sess_q.nopad;
    sqz_o.id       = sj.id;
    sqz_o.core     = sj.core;
    sqz_o.status   = ss;
    if (sqz_o.suppress) begin
      sqz_o.out_len = '0;
    end else if (sqz_o.feedback || (sj.out_len == '0)) begin
      sqz_o.out_len = LEN_W'(hce_pkg::mode_digest_bytes(sj.mode));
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
      sq_lanes_q <= 2'b01;
      sq_wait_q  <= '0;
      sq_outer_q <= 1'b0;
      sq_abort_q <= '0;
      sq_zero_q  <= 1'b0;
      sq_fbp_q   <= 1'b0;
      hd_valid_q <= 1'b0;
      hd_abort_q <= '0;
    end else begin
      sq_state_q <= sq_state_d;
      sq_lanes_q <= sq_lanes_d;
      sq_wait_q  <= sq_wait_d;
      sq_outer_q <= sq_outer_d;
      sq_abort_q <= sq_abort_d;
      sq_zero_q  <= sq_zero_d;
      sq_fbp_q   <= sq_fbp_d;
      hd_valid_q <= hd_valid_d;
      hd_abort_q <= hd_abort_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_q <= '0;
    end else if (hd_load) begin
      hd_q <= job_i;
    end
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_job_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_job_q[l] <= '0;
      end else if (sq_job_en[l]) begin
        sq_job_q[l] <= hdr;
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

  // The key is secret: it is reset, and cleared as soon as the job no longer needs it.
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
