// Job sequencer of the framing unit: job headers, key requests, passes and squeeze commands.
//
// Function: one job state machine per lane. Lane 0 runs whole-core jobs (any mode, HMAC in an
// inner and an outer pass, the key request of OP_MAC and of keyed session parts, hce_pad_key)
// and lane-0 jobs of pairs; lane 1 runs lane-1 jobs. Each lane has a header register
// (job_ready_o is the empty flag of the register of the offered header's lane), checks and
// configuration (hce_pad_dec), a core command per pass (hce_pad_core_cmd: two lanes that reach
// the command state together share one command with lanes = 11) and one sqz_cmd_t per job lane
// and pass once the pass's final words have left the lane (hce_pad_sqz_cmd). A paired lane-0
// header waits PairWaitCycles for its partner when lane 1 is free. With LaneJobs a lane starts
// its next job while the other lane's job runs (the core joins it to the running pass);
// without, a job or a pair starts only when both lanes are free. A whole-core job waits for
// lane 1 to be free. A lane that fails before its pass runs one empty pass, output suppressed.
// abort_i[l] ends lane l's job and its held header (no further word, ST_ABORTED); qabort_i[q]
// ends only queue q's jobs (running or held) whose squeeze command is not yet offered.
// Latency: job header to core_cmd_t valid 3 cycles (5 plus the key store for OP_MAC); a lone
// paired lane-0 header waits PairWaitCycles more for a partner while lane 1 is free.
// Handshakes: job_*, key_req_*, core_cmd_* and sqz_* valid/ready, all from registers (an
// abort withdraws core_cmd_valid_o or changes its lanes); key_rsp_valid_i taken when high.

`default_nettype none

module hce_pad_seq
  import hce_pad_pkg::*;
#(
    parameter int unsigned PairWaitCycles = 3,                    // lane-1 header wait, cycles
    parameter int unsigned NumQueues      = hce_pkg::MAX_QUEUES,  // queue aborts taken
    parameter bit          LaneJobs       = 1'b0                  // a lane starts beside a job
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
    input  wire logic              [NumQueues-1:0] qabort_i,          // end queue q's jobs
    // Core command
    output logic                                   core_cmd_valid_o,
    input  wire logic                              core_cmd_ready_i,
    output hce_pkg::core_cmd_t                     core_cmd_o,
    output logic                   [          1:0] cmd_sent_o,        // lane's words may leave
    output logic                   [          1:0] lanes_o,           // lanes running a job
    output logic                   [          1:0] aborted_o,         // lanes' jobs aborted
    // Squeeze commands
    output logic                                   sqz_valid_o,
    input  wire logic                              sqz_ready_i,
    output hce_pkg::sqz_cmd_t                      sqz_o,
    // Lanes
    output logic                   [          1:0] job_start_o,       // pulse per lane
    output logic                   [          1:0] pass_start_o,      // pulse per lane
    output logic                   [          1:0] job_run_o,         // lane owns its stream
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

  // Lane states.
  typedef enum logic [3:0] {
    LS_IDLE = 4'd0,  // waiting for a job header
    LS_PAIR = 4'd1,  // lane 0: paired header, waiting for lane 1's header
    LS_DEC  = 4'd2,  // checks and pass configuration registered
    LS_KREQ = 4'd3,  // lane 0: key request out
    LS_KRSP = 4'd4,  // lane 0: waiting for the key response
    LS_PASS = 4'd5,  // pass start
    LS_CMD  = 4'd6,  // core command out
    LS_RUN  = 4'd7,  // the lane sends the pass's blocks
    LS_SQZ  = 4'd8,  // squeeze command out
    LS_END  = 4'd9   // waiting for the stream's last beat (lane 0: and the inner digest)
  } ln_state_e;

  localparam int unsigned WAIT_W = $clog2(PairWaitCycles + 1);
  // Lane status that cuts a pass ended by a queue abort. The lane treats ST_ABORTED as its own
  // abort (no cut), so the cut uses a status the framing unit never sets otherwise; the squeeze
  // command of such a lane reports ST_ABORTED instead (sq_qcut_q).
  localparam hce_pkg::status_e QAB_CUT_STATUS = hce_pkg::ST_BAD_FIELD;

  if (PairWaitCycles < 1) begin : gen_wait_check
    $error("hce_pad_seq: PairWaitCycles must be at least 1");
  end
  if (NumQueues < 1 || NumQueues > hce_pkg::MAX_QUEUES) begin : gen_queues_check
    $error("hce_pad_seq: NumQueues must be 1 to %0d, got %0d", hce_pkg::MAX_QUEUES, NumQueues);
  end

  // Queue aborts, one bit per queue index of a job header (queues above NumQueues never abort).
  logic [hce_pkg::MAX_QUEUES-1:0] qab_any;

  assign qab_any = hce_pkg::MAX_QUEUES'(qabort_i);

  // Lane state machines and job registers
  ln_state_e          [NLANES-1:0] sq_state_q;
  ln_state_e          [NLANES-1:0] sq_state_d;
  hce_pkg::eng_job_t  [NLANES-1:0] sq_job_q;  // job header of each lane
  logic               [NLANES-1:0] sq_busy;  // the lane runs a job (past its header)
  logic               [NLANES-1:0] sq_on;  // the lane runs a job or waits for a partner
  logic               [NLANES-1:0] sq_abort_q;  // abort seen during the lane's job
  logic               [NLANES-1:0] sq_abort_d;
  logic                            sq_whole_q;  // lane 0 runs a whole-core job
  logic                            sq_whole_d;
  logic               [WAIT_W-1:0] sq_wait_q;  // cycles left for lane 1's header
  logic               [WAIT_W-1:0] sq_wait_d;
  logic                            sq_outer_q;  // lane 0: HMAC outer pass
  logic                            sq_outer_d;
  logic                            sq_zero_q;  // lane 0: key zeroized during this MAC job
  logic                            sq_zero_d;
  logic                            sq_fbp_q;  // lane 0: inner digest owed
  logic                            sq_fbp_d;

  // Header registers, one per lane (lane 0's also holds whole-core headers). A header passes
  // straight through when its register is empty and its lane takes it in the cycle it arrives.
  logic                            port_lane;  // lane of the header on the port
  logic               [NLANES-1:0] hd_valid_q;
  logic               [NLANES-1:0] hd_valid_d;
  hce_pkg::eng_job_t  [NLANES-1:0] hd_q;
  logic               [NLANES-1:0] hd_abort_q;  // its lane was aborted while it was held
  logic               [NLANES-1:0] hd_abort_d;
  logic               [NLANES-1:0] hd_qab_q;  // its queue was aborted while it was held
  logic               [NLANES-1:0] hd_qab_d;
  logic               [NLANES-1:0] hd_load;  // the port's header enters the register
  logic                            hd_older0_q;  // both held: lane 0's header came first
  logic                            hd_older0_d;
  logic               [NLANES-1:0] hdr_valid;  // a header is offered to the lane
  hce_pkg::eng_job_t  [NLANES-1:0] hdr;
  logic               [NLANES-1:0] hdr_abort;  // an abort applies to the offered header
  logic               [NLANES-1:0] hdr_qab;  // a queue abort applies to the offered header
  logic               [NLANES-1:0] hdr_take;  // the lane takes its offered header
  logic                            hdr0_whole;  // lane 0's offered header is a whole-core job
  logic                            hdr0_first;  // lane 0's offered header came before lane 1's

  // Queue aborts per lane
  logic               [NLANES-1:0] sq_qab_q;  // the lane's job's queue was aborted
  logic               [NLANES-1:0] sq_qab_d;
  logic               [NLANES-1:0] sq_qab_now;  // queue abort of the lane's job, now or before
  logic               [NLANES-1:0] sq_qab_win;  // the lane's squeeze command is not offered yet
  logic               [NLANES-1:0] sq_qab_hit;  // cut the lane with QAB_CUT_STATUS now
  logic               [NLANES-1:0] sq_qcut_q;  // the lane's status came from a queue abort
  logic               [NLANES-1:0] sq_qcut_d;

  // Checks and configuration
  hce_pkg::status_e   [NLANES-1:0] sq_dec_st;  // checks of each lane's header
  logic               [NLANES-1:0] sq_dec_nop;  // OP_NOP: no output, status OK
  // HMAC runs in lane 0 only: lane 1's decode of it is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [NLANES-1:0] sq_dec_hmac;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_cfg_t          [NLANES-1:0] sq_dec_cfg;  // the lanes' pass configuration
  hce_pkg::core_alg_e [NLANES-1:0] sq_dec_alg;
  hce_pkg::core_alg_e [NLANES-1:0] sq_alg_q;
  logic               [NLANES-1:0] sq_nop_q;
  logic               [NLANES-1:0] sq_cfg_en;

  logic                            sq_mac;  // lane 0 runs an OP_MAC job or a keyed session part
  logic                            sq_active;  // lane 0: between the checks and its last command
  logic                            sq_key_use;  // the key is still to be absorbed

  // Core and squeeze command ports
  logic               [NLANES-1:0] cmd_lanes;  // lanes of the offered command
  logic                            cmd_fire;
  logic                            sqz_sel;  // lane of the offered squeeze command
  logic                            sqz_hold_q;  // a squeeze command is offered and not taken
  logic                            sqz_lane_q;  // its lane
  logic               [NLANES-1:0] sqz_wait;  // lanes in LS_SQZ
  logic               [NLANES-1:0] sqz_fire;  // per lane: its squeeze command is taken
  logic                            sq_sqz_fb;  // lane 0's squeeze command feeds its digest back
  logic                            sq_fb_issue;  // the inner pass's squeeze command is taken


  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      sq_busy[l] = (sq_state_q[l] != LS_IDLE) && (sq_state_q[l] != LS_PAIR);
      sq_on[l]   = (sq_state_q[l] != LS_IDLE);
    end
  end

  // Session control of lane 0's whole-core job, taken with a header that comes straight from
  // the port (the session control offers its headers only to an idle framing unit). A pass with
  // fewer bytes than a block has no core command and no squeeze command (sq_nocore), aborted or
  // not: its lane goes from its pass to LS_END, and the session control, which decides the
  // part's end once the framing unit is idle, sends its status.
  sess_cfg_t sq_sess_q;
  logic      sq_nocore;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sess_reg
    if (!rst_ni) begin
      sq_sess_q <= '0;
    end else if (hdr_take[0] && (sq_state_q[0] == LS_IDLE)) begin
      sq_sess_q <= (hd_valid_q[0] || hdr[0].paired) ? '0 : sess_i;
    end
  end

  assign sq_nocore = sq_sess_q.nocore && (sq_dec_st[0] == hce_pkg::ST_OK);
  // A keyed session part requests its key (or a HOLD) as an OP_MAC job does.
  assign sq_mac = sq_whole_q && ((sq_job_q[0].opcode == hce_pkg::OP_MAC) || sq_sess_q.key);
  // Lane 0 runs a session part that passed its checks (its first pass's command starts where
  // the restore left the core).
  logic sq_sess_ok;

  assign sq_sess_ok = sq_whole_q && (sq_dec_st[0] == hce_pkg::ST_OK);
  // Lane 0's status for that end, as its squeeze command would report it (a queue abort's cut
  // placeholder is ST_ABORTED); both registers hold it until the lane's next header.
  assign sess_status_o = sq_qcut_q[0] ? hce_pkg::ST_ABORTED : status_i[0];
  assign sq_active = sq_busy[0] && (sq_state_q[0] != LS_END);

  // ---------------------------------------------------------------------------------------------
  // Header registers. The order of two held headers matters only between a whole-core header
  // (lane 0) and a lane-1 header: the older one starts first.
  // ---------------------------------------------------------------------------------------------
  assign port_lane = job_i.paired && job_i.lane;
  assign job_ready_o = !hd_valid_q[port_lane];

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      hdr_valid[l] = hd_valid_q[l] || (job_valid_i && (port_lane == l[0]));
      hdr[l]       = hd_valid_q[l] ? hd_q[l] : job_i;
      hdr_abort[l] = abort_i[l] || (hd_valid_q[l] && hd_abort_q[l]);
      hdr_qab[l]   = qab_any[hdr[l].id.queue] || (hd_valid_q[l] && hd_qab_q[l]);
      hd_load[l]   = job_valid_i && (port_lane == l[0]) && !hd_valid_q[l] && !hdr_take[l];
    end
  end

  assign hdr0_whole = hdr_valid[0] && !hdr[0].paired;
  assign hdr0_first = hd_valid_q[0] && (!hd_valid_q[1] || hd_older0_q);

  always_comb begin
    hd_valid_d = hd_valid_q;
    hd_abort_d = hd_abort_q;
    hd_qab_d   = hd_qab_q;
    for (int unsigned l = 0; l < NLANES; l++) begin
      if (hd_load[l]) begin
        hd_valid_d[l] = 1'b1;
        hd_abort_d[l] = 1'b0;
        hd_qab_d[l]   = 1'b0;
      end else if (hdr_take[l]) begin
        hd_valid_d[l] = 1'b0;
      end
      // A held header whose lane or queue is aborted becomes an aborted job when it starts.
      if (hd_valid_d[l]) begin
        hd_abort_d[l] = hd_abort_d[l] || abort_i[l];
        hd_qab_d[l]   = hd_qab_d[l] || qab_any[hdr[l].id.queue];
      end
    end
  end

  always_comb begin
    hd_older0_d = hd_older0_q;
    if (hd_load[1]) begin
      hd_older0_d = hd_valid_q[0] && !hdr_take[0];
    end else if (hd_load[0]) begin
      hd_older0_d = 1'b0;
    end
  end

  // Header takes. Lane 0: a whole-core header once lane 1 is free (and no older lane-1 header
  // waits); a paired header at once with LaneJobs or while lane 1 is free, else after lane 1.
  // Lane 1: its partner while lane 0 waits for it; otherwise with LaneJobs while lane 0 runs no
  // whole-core job and no older whole-core header waits, or once lane 0 is free.
  always_comb begin
    hdr_take = '0;
    if ((sq_state_q[0] == LS_IDLE) && hdr_valid[0]) begin
      if (!hdr[0].paired) begin
        hdr_take[0] = !sq_on[1] && !(hdr_valid[1] && !hdr0_first);
      end else begin
        hdr_take[0] = LaneJobs || !sq_on[1];
      end
    end
    if ((sq_state_q[1] == LS_IDLE) && hdr_valid[1]) begin
      if (sq_state_q[0] == LS_PAIR) begin
        hdr_take[1] = 1'b1;
      end else if (LaneJobs) begin
        hdr_take[1] = !sq_whole_q && !(hdr0_whole && hdr0_first) && !(hdr_take[0] && hdr0_whole);
      end else begin
        hdr_take[1] = !sq_on[0] && !hdr_take[0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Header checks and pass configuration, one lane each. The configuration goes to the lanes
  // straight from the decoder: its inputs (the job and session registers, loaded when the lane
  // takes its header, and sq_outer_q, set when the inner pass's feedback command is taken) are
  // stable from the lane's first pass start to its job's end, so a register of the decoder's
  // output would only repeat them. The lanes read the configuration from their pass start on
  // (a job start, LS_DEC, only clears them), and the core command reads the block size in
  // LS_CMD.
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_dec
    hce_pad_dec u_dec (
        .job_i   (sq_job_q[l]),
        .dual_i  (sq_job_q[l].paired),
        .outer_i ((l == 0) && sq_outer_q),
        .sess_i  ((l == 0) ? sq_sess_q : '0),
        .status_o(sq_dec_st[l]),
        .nop_o   (sq_dec_nop[l]),
        .hmac_o  (sq_dec_hmac[l]),
        .alg_o   (sq_dec_alg[l]),
        .cfg_o   (sq_dec_cfg[l])
    );
  end : gen_dec

  // The key is in use from its request to the last word of the last pass.
  assign sq_key_use = (sq_state_q[0] >= LS_KREQ) && (sq_state_q[0] <= LS_SQZ);
  assign sq_sqz_fb    = sq_dec_hmac[0] && sq_mac && !sq_outer_q && !sq_abort_q[0] &&
                        (status_i[0] == hce_pkg::ST_OK);
  assign sq_fb_issue = sqz_fire[0] && sq_sqz_fb;

  // ---------------------------------------------------------------------------------------------
  // Lane state machines. After an abort a lane skips the key request (unless already out), the
  // core command and the pass, and goes to its squeeze command.
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NLANES; l++) begin : gen_fsm
    always_comb begin
      sq_state_d[l] = sq_state_q[l];
      unique case (sq_state_q[l])
        // Waiting for a header: a paired lane-0 header waits for its partner while lane 1 is
        // free; a lane-1 header taken while lane 0 waits starts with it.
        LS_IDLE: begin
          if (hdr_take[l]) begin
            sq_state_d[l] = (!LaneJobs && (l == 0) && hdr[0].paired && !hdr[0].lane &&
                             !sq_on[1]) ? LS_PAIR : LS_DEC;
          end
        end
        // Lane 0's partner: lane 1 takes its header, or the wait ends, another lane-0 header
        // comes first or lane 0 is aborted (lane 0 then starts alone).
        LS_PAIR: begin
          if (hdr_take[1] || (sq_wait_q == '0) || sq_abort_q[l] || hd_valid_q[0]) begin
            sq_state_d[l] = LS_DEC;
          end
        end
        // Checks registered: a healthy MAC job fetches its key.
        LS_DEC: begin
          if ((l == 0) && sq_mac && (sq_dec_st[0] == hce_pkg::ST_OK) && !sq_abort_q[0] &&
              !abort_i[0] && !sq_qab_now[0]) begin
            sq_state_d[l] = LS_KREQ;
          end else begin
            sq_state_d[l] = LS_PASS;
          end
        end
        // A key request once out is held until taken and its response awaited, even after an
        // abort: the key port is not flushed by the abort.
        LS_KREQ: begin
          if (key_req_ready_i) begin
            sq_state_d[l] = LS_KRSP;
          end
        end
        LS_KRSP: begin
          if (key_rsp_valid_i) begin
            sq_state_d[l] = LS_PASS;
          end
        end
        // Pass start, core command, the lane running. A session part with no core pass sends
        // its bytes to the save buffer in LS_RUN (an aborted one drains its stream there).
        LS_PASS: begin
          if ((l == 0) && sq_nocore) begin
            sq_state_d[l] = LS_RUN;
          end else begin
            sq_state_d[l] = sq_abort_q[l] ? LS_SQZ : LS_CMD;
          end
        end
        LS_CMD: begin
          if (sq_abort_q[l]) begin
            sq_state_d[l] = LS_SQZ;
          end else if (cmd_fire && cmd_lanes[l]) begin
            sq_state_d[l] = LS_RUN;
          end
        end
        // An aborted lane ends its pass at once (pass_done_i).
        LS_RUN: begin
          if (sq_abort_q[l] || pass_done_i[l]) begin
            sq_state_d[l] = ((l == 0) && sq_nocore) ? LS_END : LS_SQZ;
          end
        end
        // Squeeze command; the HMAC inner pass goes on to the outer pass.
        LS_SQZ: begin
          if (sqz_fire[l]) begin
            sq_state_d[l] = ((l == 0) && sq_sqz_fb) ? LS_PASS : LS_END;
          end
        end
        // Stream drained up to last, inner digest taken or dropped.
        LS_END: begin
          if (strm_last_i[l] && !((l == 0) && sq_fbp_q)) begin
            sq_state_d[l] = LS_IDLE;
          end
        end
        default: begin
          sq_state_d[l] = LS_IDLE;
        end
      endcase
    end
  end : gen_fsm

  // Job headers into the lanes' registers.
  always_comb begin
    sq_whole_d = sq_whole_q;
    if (hdr_take[0]) begin
      sq_whole_d = !hdr[0].paired;
    end else if (sq_state_q[0] == LS_IDLE) begin
      sq_whole_d = 1'b0;
    end
  end

  // Wait for the partner of a paired lane-0 header.
  always_comb begin
    sq_wait_d = sq_wait_q;
    if (sq_state_q[0] != LS_PAIR) begin
      sq_wait_d = WAIT_W'(PairWaitCycles);
    end else if (sq_wait_q != '0) begin
      sq_wait_d = sq_wait_q - 1'b1;
    end
  end

  // Pass number of lane 0: the outer pass follows the inner pass's feedback command.
  always_comb begin
    sq_outer_d = sq_outer_q;
    if (sq_state_q[0] == LS_IDLE) begin
      sq_outer_d = 1'b0;
    end else if (sq_fb_issue) begin
      sq_outer_d = 1'b1;
    end
  end

  // Abort of a lane's job between its header and its end, including an abort of its lane
  // while the header was held, and a session part that the session control hands over as
  // aborted (an abort during its restore, decoded as ST_ABORTED): that part ends exactly as an
  // aborted held header does, with no key request, no core command and no block, so that the
  // core is never left waiting for the block of a pass no lane feeds.
  logic sq_sess_abort;

  assign sq_sess_abort = (sq_state_q[0] == LS_DEC) && (sq_dec_st[0] == hce_pkg::ST_ABORTED);

  always_comb begin
    sq_abort_d    = sq_abort_q | (abort_i & sq_on);
    sq_abort_d[0] = sq_abort_d[0] || sq_sess_abort;
    for (int unsigned l = 0; l < NLANES; l++) begin
      if (sq_state_q[l] == LS_IDLE) begin
        sq_abort_d[l] = hdr_take[l] && hdr_abort[l];
      end
    end
  end

  // Zeroization of the key while the job still uses it.
  always_comb begin
    sq_zero_d = sq_zero_q;
    if (key_zeroize_i && sq_mac && sq_key_use) begin
      sq_zero_d = 1'b1;
    end else if (sq_state_q[0] == LS_IDLE) begin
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

  // Core function and OP_NOP registers: loaded for the first pass and again for the HMAC outer
  // pass (neither depends on the pass).
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      sq_cfg_en[l] = (sq_state_q[l] == LS_DEC) || ((l == 0) && sq_fb_issue);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Queue abort of a lane's job, from its header (also while held) to the job's end. It cuts
  // the lane only while the lane's squeeze command is not yet offered and the lane has no
  // other error or abort; a later one leaves the job alone.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      sq_qab_now[l] = sq_on[l] && (sq_qab_q[l] || qab_any[sq_job_q[l].id.queue]);
    end
  end

  always_comb begin
    sq_qab_d = sq_qab_q | sq_qab_now;
    for (int unsigned l = 0; l < NLANES; l++) begin
      if (sq_state_q[l] == LS_IDLE) begin
        sq_qab_d[l] = hdr_take[l] && hdr_qab[l];
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      unique case (sq_state_q[l])
        LS_DEC, LS_KREQ, LS_KRSP, LS_PASS, LS_CMD, LS_RUN: sq_qab_win[l] = 1'b1;
        // An offered squeeze command is never changed.
        LS_SQZ: sq_qab_win[l] = !(sqz_hold_q && (sqz_lane_q == l[0])) && (sqz_sel != l[0]);
        default: sq_qab_win[l] = 1'b0;
      endcase
      // In LS_DEC the lane's status is reset by job_start; the checks' errors come first.
      if (sq_state_q[l] == LS_DEC) begin
        sq_qab_hit[l] = sq_qab_now[l] && (sq_dec_st[l] == hce_pkg::ST_OK) && !sq_abort_q[l];
      end else begin
        sq_qab_hit[l] = sq_qab_now[l] && sq_qab_win[l] && !sq_qcut_q[l] && !sq_abort_q[l] &&
                        (status_i[l] == hce_pkg::ST_OK);
      end
    end
  end

  // The lane took the cut status: its squeeze command, or the lane status that the session
  // control takes for a part with no core pass, reports ST_ABORTED. Kept, as the lane status
  // is, until the lane takes its next header.
  always_comb begin
    sq_qcut_d = sq_qcut_q;
    for (int unsigned l = 0; l < NLANES; l++) begin
      if (err_set_o[l] && (err_code_o[l] == QAB_CUT_STATUS) && sq_qab_hit[l]) begin
        sq_qcut_d[l] = 1'b1;
      end
      if ((sq_state_q[l] == LS_IDLE) && hdr_take[l]) begin
        sq_qcut_d[l] = 1'b0;
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Key request and key register of lane 0 (hce_pad_key): cleared on zeroize, on abort and at
  // the job's end.
  // ---------------------------------------------------------------------------------------------
  hce_pad_key u_key (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(sq_job_q[0]),
      .sess_i(sq_sess_q),
      .kreq_i(sq_state_q[0] == LS_KREQ),
      .krsp_i(sq_state_q[0] == LS_KRSP),
      .clr_i          (key_zeroize_i || abort_i[0] || sq_zero_q || sq_abort_q[0] ||
                       (sq_state_q[0] == LS_IDLE)),
      .key_req_valid_o(key_req_valid_o),
      .key_req_o(key_req_o),
      .key_rsp_valid_i(key_rsp_valid_i),
      .key_rsp_i(key_rsp_i),
      .key_o(key_o),
      .key_len_o(key_len_o),
      .khdr_o(khdr_o),
      .khdr_cnt_o(khdr_cnt_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Core command of the lanes in LS_CMD (hce_pad_core_cmd)
  // ---------------------------------------------------------------------------------------------
  logic [NLANES-1:0] cmd_state;  // lanes in LS_CMD
  logic [NLANES-1:0] cmd_dec;  // lanes that have just taken their header
  logic [NLANES-1:0][BLKW_W-1:0] cmd_blk_words;

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      cmd_state[l]     = (sq_state_q[l] == LS_CMD);
      cmd_dec[l]       = (sq_state_q[l] == LS_DEC) || (sq_state_q[l] == LS_PASS);
      cmd_blk_words[l] = sq_dec_cfg[l].frm.blk_words;
    end
  end

  hce_pad_core_cmd #(
      .LaneJobs(LaneJobs)
  ) u_core_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_i           (cmd_state),
      .dec_i           (cmd_dec),
      .abort_i         (sq_abort_q),
      .whole_i         (sq_whole_q),
      .alg_i           (sq_alg_q),
      .blk_words_i     (cmd_blk_words),
      .sess_ok_i       (sq_sess_ok),
      .outer_i         (sq_outer_q),
      .sess_i          (sq_sess_q),
      .core_cmd_valid_o(core_cmd_valid_o),
      .core_cmd_ready_i(core_cmd_ready_i),
      .core_cmd_o      (core_cmd_o),
      .lanes_o         (cmd_lanes),
      .fire_o          (cmd_fire)
  );

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      cmd_sent_o[l] = (sq_state_q[l] == LS_RUN) && !sq_abort_q[l];
    end
  end
  assign lanes_o   = sq_busy;
  assign aborted_o = sq_abort_q;

  // ---------------------------------------------------------------------------------------------
  // Lane controls. An aborted job has no pass: its lane gets no pass start. A job whose header
  // is taken in its abort's cycle is not killed in the lane (the lane had no job yet), and its
  // lane status is its check's error where the check failed (a failed restore is
  // ST_CTX_INVALID), not ST_ABORTED; a pass started there would send its pad block to an
  // output buffer that no core command ever opens, and the lane would never be idle again.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      job_start_o[l]  = (sq_state_q[l] == LS_DEC);
      pass_start_o[l] = (sq_state_q[l] == LS_PASS) && !sq_abort_q[l];
    end
  end
  assign job_run_o = sq_busy;
  assign cfg_o = sq_dec_cfg;
  assign fb_pending_o = sq_fbp_q;
  assign idle_o = (sq_state_q[0] == LS_IDLE) && (sq_state_q[1] == LS_IDLE) && (hd_valid_q == '0);

  // Errors into the lanes (each lane keeps the first; the abort reaches the lanes directly).
  // A zeroization is applied from the next pass start or block on, never to a squeeze command
  // already offered.
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      err_set_o[l]  = 1'b0;
      err_code_o[l] = hce_pkg::ST_OK;
      if (sq_state_q[l] == LS_DEC) begin
        err_set_o[l] = (sq_dec_st[l] != hce_pkg::ST_OK) || sq_abort_q[l] || sq_qab_hit[l];
        if (sq_dec_st[l] != hce_pkg::ST_OK) begin
          err_code_o[l] = sq_dec_st[l];
        end else if (sq_abort_q[l]) begin
          err_code_o[l] = hce_pkg::ST_ABORTED;
        end else begin
          err_code_o[l] = QAB_CUT_STATUS;
        end
      end else if ((l == 0) && (sq_state_q[0] == LS_KRSP) && key_rsp_valid_i &&
                   (key_rsp_i.status != hce_pkg::ST_OK)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = key_rsp_i.status;
      end else if ((l == 0) && sess_ecc_i && sq_active) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_ECC_CTX;
      end else if ((l == 0) && sq_zero_q && sq_active && (sq_state_q[0] != LS_SQZ)) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = hce_pkg::ST_KEY_ZEROIZED;
      end else if (sq_qab_hit[l]) begin
        err_set_o[l]  = 1'b1;
        err_code_o[l] = QAB_CUT_STATUS;
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Squeeze command of a lane in LS_SQZ (hce_pad_sqz_cmd), built from registers: lane 0 first
  // when both wait; an offered command keeps its lane until taken.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      sqz_wait[l] = (sq_state_q[l] == LS_SQZ);
    end
  end

  hce_pad_sqz_cmd u_sqz_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wait_i     (sqz_wait),
      .job_i      (sq_job_q),
      .alg_i      (sq_alg_q),
      .status_i   (status_i),
      .nop_i      (sq_nop_q),
      .abort_i    (sq_abort_q),
      .qcut_i     (sq_qcut_q),
      .feedback_i (sq_sqz_fb),
      .sess_i     (sq_sess_q),
      .sqz_valid_o(sqz_valid_o),
      .sqz_ready_i(sqz_ready_i),
      .sqz_o      (sqz_o),
      .sel_o      (sqz_sel),
      .hold_o     (sqz_hold_q),
      .hold_lane_o(sqz_lane_q),
      .fire_o     (sqz_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_state_q  <= '{default: LS_IDLE};
      sq_whole_q  <= 1'b0;
      sq_wait_q   <= '0;
      sq_outer_q  <= 1'b0;
      sq_abort_q  <= '0;
      sq_zero_q   <= 1'b0;
      sq_fbp_q    <= 1'b0;
      sq_qab_q    <= '0;
      sq_qcut_q   <= '0;
      hd_valid_q  <= '0;
      hd_abort_q  <= '0;
      hd_qab_q    <= '0;
      hd_older0_q <= 1'b0;
    end else begin
      sq_state_q  <= sq_state_d;
      sq_whole_q  <= sq_whole_d;
      sq_wait_q   <= sq_wait_d;
      sq_outer_q  <= sq_outer_d;
      sq_abort_q  <= sq_abort_d;
      sq_zero_q   <= sq_zero_d;
      sq_fbp_q    <= sq_fbp_d;
      sq_qab_q    <= sq_qab_d;
      sq_qcut_q   <= sq_qcut_d;
      hd_valid_q  <= hd_valid_d;
      hd_abort_q  <= hd_abort_d;
      hd_qab_q    <= hd_qab_d;
      hd_older0_q <= hd_older0_d;
    end
  end

  for (genvar l = 0; l < NLANES; l++) begin : gen_lane_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hd_q[l] <= '0;
      end else if (hd_load[l]) begin
        hd_q[l] <= job_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_job_q[l] <= '0;
      end else if (hdr_take[l]) begin
        sq_job_q[l] <= hdr[l];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_alg_q[l] <= hce_pkg::CALG_SHA256;
        sq_nop_q[l] <= 1'b0;
      end else if (sq_cfg_en[l]) begin
        sq_alg_q[l] <= sq_dec_alg[l];
        sq_nop_q[l] <= sq_dec_nop[l];
      end
    end
  end : gen_lane_reg


endmodule

`default_nettype wire
