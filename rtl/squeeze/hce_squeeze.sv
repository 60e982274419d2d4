// Squeeze and output unit of one engine.
//
// Function: pairs each output request (hce_pkg::sqz_cmd_t; one queue per job lane, in that
// lane's pass order) with the final state of its pass, captured in the core_sqz handshake cycle
// into hce_squeeze_cap (SHA-2 chaining words, per 32-bit half for each SHA-224/256 lane, or the
// Keccak rate lanes), so the core may start its next pass or permute again at once
// (core_sqz_more_o, a register). A SHA-224/256 request goes once its lane's half is captured;
// any other (lane 0) request once the lane-1 requests queued before it have gone. Bytes leave
// as packed beats (8 bytes each but a request's last) on the output or feedback stream, SHA-2
// big-endian, Keccak little-endian, truncated to out_len; a Keccak request starts at byte start
// of its first capture (OP_SQUEEZE; at the rate, that capture is permuted again; bytes left at
// a block end are carried into the next block's first beat) and reports its end offset
// (sts_pos_o) with its eng_sts_t, one per lane after its last beat (none for feedback).
// suppress = 1 sends only the status; no_state = 1 takes no state. A parity error sends no
// bytes, ST_STATE_PARITY. abort_i[l] ends job lane l's requests with ST_ABORTED and zeroizes
// its capture halves. A job that the key store's zeroize notice names before its first output
// beat (key_release_o) sends nothing and ends with ST_KEY_ZEROIZED.
// Latency: first beat two cycles after the capture (a SHA-224/256 request becomes current in
// its capture cycle, another one cycle before it may capture). Handshakes: valid/ready.

`default_nettype none

module hce_squeeze #(
    parameter int unsigned CoreIndex = 0,  // reported in eng_sts_t.core
    parameter int unsigned CmdDepth  = 4   // output requests held
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Output requests from the framing unit
    input wire logic pad_sqz_cmd_valid_i,
    output logic pad_sqz_cmd_ready_o,
    input wire hce_pkg::sqz_cmd_t pad_sqz_cmd_i,
    // Final state of a pass from the core
    // (one valid/ready per job lane: SHA-224/256 half l is lane l's, any other state lane 0's)
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_valid_i,  // lane l's state presented
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_ready_o,  // ... captured this cycle
    output logic core_sqz_more_o,  // with ready of lane 0: permute again
    input wire logic core_sqz_w32_i,  // SHA-224/256: half l is job lane l's
    input wire logic core_sqz_keccak_i,  // state is Keccak lanes
    input wire logic [hce_pkg::LANE_IDX_W-1:0] core_sqz_rate_i,  // Keccak rate in lanes
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_err_i,  // parity error, per lane
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] core_sqz_state_i,
    // Capture register parity (group CAPTURE): pending injection from the core's injector,
    // its flips applied, and the first failing word of a request whose output it ends
    input wire hce_core_pkg::par_arm_t core_sqz_inj_i,
    output logic [1:0] sqz_core_inj_hit_o,  // {word1, word0} flip applied
    output logic sqz_par_err_valid_o,  // pulse
    output hce_pkg::core_par_err_t sqz_par_err_o,
    // Output stream (digest, tag or XOF bytes)
    output logic out_valid_o,
    input wire logic out_ready_i,
    output hce_pkg::ebeat_t out_o,
    // Digest feedback to the framing unit
    output logic sqz_pad_fb_valid_o,
    input wire logic sqz_pad_fb_ready_i,
    output hce_pkg::ebeat_t sqz_pad_fb_o,
    // Completion status
    output logic sts_valid_o,
    input wire logic sts_ready_i,
    output hce_pkg::eng_sts_t sts_o,
    output hce_pkg::sqz_pos_t sts_pos_o,  // Keccak: end offset, 1 to the rate
    // Control
    input wire logic [hce_core_pkg::JOB_LANES-1:0] abort_i,  // end job lane l's requests
    output logic idle_o,  // nothing held
    // Key store: the zeroize notice of the job key_zero_id_i (a level until that job is
    // released), and the release point, the first output beat of a job's request (pulse)
    input wire logic key_zero_i,
    input wire hce_pkg::job_id_t key_zero_id_i,
    output logic key_release_o,
    output hce_pkg::job_id_t key_release_id_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  localparam int unsigned NL = JOB_LANES;
  localparam int unsigned CAP_N = MAX_RATE_LANES;
  localparam int unsigned IDX_W = $clog2(CAP_N);
  localparam int unsigned LEVEL_W = $clog2(CmdDepth + 1);

  if (CmdDepth < 2) begin : gen_depth_check
    $error("hce_squeeze: CmdDepth must be at least 2");
  end
  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_squeeze: CoreIndex must be below hce_pkg::MAX_CORES");
  end

  typedef enum logic [2:0] {
    S_IDLE,   // no current request
    S_WAIT,   // waiting for the captured state of the current request
    S_OUT,    // sending beats
    S_CLOSE,  // abort: closing the open output stream
    S_STS     // sending the status
  } sqz_state_e;

  sqz_state_e state_q;
  sqz_state_e state_d;

  // Request queues, one per job lane. A lane-0 request carries the count of lane-1 requests
  // queued before it (stamp), so that a request that is not SHA-224/256 goes only after them.
  localparam int unsigned STAMP_W = LEVEL_W + 1;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    sqz_cmd_t           cmd;
  } sqz_entry_t;

  logic [NL-1:0] fifo_wr_ready;
  logic [NL-1:0] fifo_rd_valid;
  logic [NL-1:0] fifo_pop;
  logic [NL-1:0] fifo_push;
  sqz_entry_t [NL-1:0] fifo_entry;
  sqz_entry_t [NL-1:0] fifo_out;
  sqz_cmd_t [NL-1:0] fifo_head;
  logic [NL-1:0][LEVEL_W-1:0] fifo_level;
  logic [STAMP_W-1:0] lane1_push_q;  // lane-1 requests queued, modulo 2^STAMP_W
  logic [STAMP_W-1:0] lane1_pop_q;  // lane-1 requests taken out
  logic [NL-1:0] head_w32;  // the head request is SHA-224/256
  logic [NL-1:0] head_go;  // the head request may become current
  logic sel_lane;  // lane whose head becomes current
  sqz_cmd_t sel_head;

  // Current request (its core field is not used: the status reports CoreIndex)
  /* verilator lint_off UNUSEDSIGNAL */
  sqz_cmd_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NL-1:0] cur_own;  // capture halves the current request reads
  logic cur_w32;
  logic [LEN_W-1:0] rem_q;  // bytes still to send
  logic [LEN_W-1:0] cap_rem_q;  // Keccak: bytes not yet covered by a capture
  logic [LEN_W-1:0] sent_q;  // bytes sent
  logic [IDX_W-1:0] beat_idx_q;  // SHA-2: capture entry (SHA-512) or pair of entries
  logic first_q;  // no capture used yet for this request
  logic [SQZ_POS_W-1:0] pos_q;  // Keccak: bytes of the present rate block passed or sent
  logic [SQZ_POS_W-1:0] blk_left;  // Keccak: bytes of the captured rate block still to send
  logic [LEN_W-1:0] cap_cover;  // Keccak: bytes that the capture in this cycle gives
  logic cry_q;  // Keccak: the last bytes of the previous rate block wait in the carry word
  logic cry_take;  // they are moved there now, in place of a short beat
  logic cry_clr;  // the carry word is no longer needed
  logic cry_bad;  // the carry word fails its parity
  logic own_err;  // a parity error in the words the current request reads
  logic skip_blk;  // the first capture holds no byte of the request: permute again
  logic err_q;  // parity error seen for this request
  logic [NL-1:0] par_pend_q;  // per job lane: a feedback pass had a parity error
  logic more_q;  // the next capture must be permuted again
  logic more_d;
  logic more_ok_q;  // more_q reflects the current request
  logic aborted_q;  // the current request was aborted
  logic abort_act;  // an abort of the current request is in progress
  logic abort_any;  // an abort of either lane in this cycle
  logic abort_cur;  // this cycle's abort ends the current request
  logic stream_open_q;  // beats sent without the last one
  logic [NL-1:0][LEVEL_W-1:0] abort_cnt_q;  // queued requests that still end as aborted
  logic [NL-1:0] head_aborted;  // the lane's head ends as aborted

  // Capture register (hce_squeeze_cap)
  logic [NL-1:0] cap_full_q;
  logic [NL-1:0] cap_err_q;  // a parity error with the state or in the capture register
  logic cap_w32_q;  // the captured state is SHA-224/256: half l is job lane l's
  logic [NL-1:0] cap_kill;  // halves whose job lane is aborted in this cycle
  logic [LANE_IDX_W-1:0] cap_rate_q;
  logic cap_fire;
  logic [NL-1:0] cap_set;  // halves written by this capture
  logic [NL-1:0] cap_clr;  // halves released by the output side
  logic [LEN_W-1:0] rate_bytes;
  logic [LEN_W-1:0] eff_rem;  // Keccak bytes still wanted at this capture
  logic kec_take_ok;  // a Keccak capture may happen now
  logic [NL-1:0] cap_zero;  // abort: zeroize these capture halves
  logic [NL-1:0] zero_pend_q;  // abort: zeroize these halves after the offered beat
  logic [NL-1:0] zero_wait;  // halves read by the beat on offer

  // Beat in progress
  logic beat_valid;
  logic beat_fire;
  logic beat_ready;
  ebeat_t beat;
  logic [LANE_W-1:0] beat_data;
  logic [EKEEP_CNT_W-1:0] beat_keep;
  logic beat_last;
  logic block_end;  // Keccak: last lane of the captured rate
  logic data_ready;  // the owned halves are captured
  logic discard;  // send nothing for this request
  logic close_fire;
  logic sts_fire;
  logic start_cur;  // a request becomes current

  // Key store zeroization (see its section below)
  logic kz_lvl_q;  // notice, registered
  job_id_t kz_id_q;
  logic kz_head;  // the notice names the request that becomes current
  logic kz_set;  // the notice names the current request, before its first capture
  logic kz_q;  // the current request ends as zeroized
  logic [NL-1:0] kz_clear;  // its capture halves are discarded this cycle

  // ---------------------------------------------------------------------------------------
  // Request queues. No request enters or leaves in an abort cycle.
  // ---------------------------------------------------------------------------------------
  assign abort_any = abort_i != '0;
  assign pad_sqz_cmd_ready_o = fifo_wr_ready[pad_sqz_cmd_i.lane] && !abort_any;

  for (genvar l = 0; l < NL; l++) begin : gen_queue
    assign fifo_push[l]        = pad_sqz_cmd_valid_i && (pad_sqz_cmd_i.lane == l[0]) && !abort_any;
    assign fifo_entry[l].cmd   = pad_sqz_cmd_i;
    assign fifo_entry[l].stamp = lane1_push_q;
    assign fifo_head[l]        = fifo_out[l].cmd;

    hce_fifo_sync #(
        .Width($bits(sqz_entry_t)),
        .Depth(CmdDepth)
    ) u_cmd_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(fifo_push[l]),
        .wr_ready_o(fifo_wr_ready[l]),
        .wr_data_i (fifo_entry[l]),
        .rd_valid_o(fifo_rd_valid[l]),
        .rd_ready_i(fifo_pop[l]),
        .rd_data_o (fifo_out[l]),
        .level_o   (fifo_level[l])
    );

    assign head_w32[l] = (fifo_head[l].alg == CALG_SHA224) || (fifo_head[l].alg == CALG_SHA256);
    assign head_aborted[l] = fifo_head[l].no_state || (abort_cnt_q[l] != '0);
    assign fifo_pop[l] = start_cur && (sel_lane == l[0]);
  end : gen_queue

  // The stamp of a lane-1 entry is not used.
  logic [STAMP_W-1:0] unused_stamp1;
  assign unused_stamp1 = fifo_out[1].stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane1_push_q <= '0;
      lane1_pop_q  <= '0;
    end else begin
      if (fifo_push[1] && fifo_wr_ready[1]) begin
        lane1_push_q <= lane1_push_q + 1'b1;
      end
      if (fifo_pop[1]) begin
        lane1_pop_q <= lane1_pop_q + 1'b1;
      end
    end
  end

  // A head goes when it ends as aborted (no state to take); a SHA-224/256 head once its lane's
  // half is captured (or in its capture cycle), so that one lane's request never waits behind
  // the other lane's; any other head (lane 0 only) once the lane-1 requests queued before it
  // have gone, as their states come first from the core. Lane 0 first when both may go.
  always_comb begin
    for (int unsigned l = 0; l < NL; l++) begin
      if (head_aborted[l]) begin
        head_go[l] = fifo_rd_valid[l];
      end else if (head_w32[l]) begin
        head_go[l] = fifo_rd_valid[l] && (cap_full_q[l] || cap_set[l]);
      end else begin
        head_go[l] = fifo_rd_valid[l] && (l == 0) && (lane1_pop_q == fifo_out[0].stamp);
      end
    end
  end

  assign sel_lane  = !head_go[0];
  assign sel_head  = fifo_head[sel_lane];
  assign start_cur = (state_q == S_IDLE) && (head_go != '0) && !abort_any;

  // ---------------------------------------------------------------------------------------
  // Digest sizes (FIPS 180-4, section 1; FIPS 202, section 6.1: d = c / 2 = 100 - 4 x rate
  // lanes bytes)
  // ---------------------------------------------------------------------------------------
  localparam logic [LEN_W-1:0] BYTES_224 = 28;
  localparam logic [LEN_W-1:0] BYTES_256 = 32;
  localparam logic [LEN_W-1:0] BYTES_384 = 48;
  localparam logic [LEN_W-1:0] BYTES_512 = 64;
  localparam logic [LEN_W-1:0] KECCAK_WIDTH = 200;  // Keccak-f[1600] state bytes
  localparam logic [LEN_W-1:0] BEAT_BYTES = EBEAT_BYTES;

  function automatic logic [LEN_W-1:0] sha2_digest_bytes(core_alg_e alg);
    unique case (alg)
      CALG_SHA224, CALG_SHA512_224: return BYTES_224;
      CALG_SHA256, CALG_SHA512_256: return BYTES_256;
      CALG_SHA384:                  return BYTES_384;
      default:                      return BYTES_512;
    endcase
  endfunction

  // Bytes of a SHA-2 request: out_len, 0 meaning the digest, never more than the digest.
  function automatic logic [LEN_W-1:0] sha2_out_bytes(core_alg_e alg, logic [LEN_W-1:0] len);
    logic [LEN_W-1:0] digest;
    digest = sha2_digest_bytes(alg);
    return ((len == '0) || (len > digest)) ? digest : len;
  endfunction

  assign cur_w32 = (cur_q.alg == CALG_SHA224) || (cur_q.alg == CALG_SHA256);
  assign cur_own = cur_w32 ? {cur_q.lane, !cur_q.lane} : '1;

  // ---------------------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------------------
  // A Keccak state is taken only for the current Keccak request waiting for it, into an empty
  // register; a SHA-2 digest whenever its halves are free (a lane of a dual pair may end
  // before the lane whose request comes first). Each SHA-224/256 lane's state is its own
  // offer, taken whenever its half is free, so that one lane's capture never waits for the
  // other lane's output; any other state is lane 0's and fills both halves.
  logic sqz_half;  // the offers are per 32-bit half (SHA-224/256)
  logic cap_ok;  // no abort or zeroization blocks a capture in this cycle

  assign rate_bytes = LEN_W'({core_sqz_rate_i, 3'b000});
  assign kec_take_ok = (state_q == S_WAIT) && (cur_q.alg == CALG_KECCAK) &&
                       (cap_full_q == '0) && !aborted_q && more_ok_q && !kz_set;
  assign sqz_half = core_sqz_w32_i && !core_sqz_keccak_i;
  assign cap_ok = !abort_any && (zero_pend_q == '0);
  always_comb begin
    core_sqz_ready_o = '0;
    if (!cap_ok) begin
      core_sqz_ready_o = '0;
    end else if (sqz_half) begin
      core_sqz_ready_o = ~cap_full_q;
    end else if (core_sqz_keccak_i) begin
      core_sqz_ready_o[0] = kec_take_ok;
    end else begin
      core_sqz_ready_o[0] = (cap_full_q == '0);
    end
  end
  assign cap_set = sqz_half ? (core_sqz_valid_i & core_sqz_ready_o) :
                   {NL{core_sqz_valid_i[0] && core_sqz_ready_o[0]}};
  assign cap_fire = cap_set != '0;

  // Bytes still wanted: out_len 0 of a Keccak request is the SHA-3 digest, c/2 bits; XOF
  // requests carry their length.
  always_comb begin
    eff_rem = cap_rem_q;
    if (first_q) begin
      eff_rem = (cur_q.out_len == '0) ? (KECCAK_WIDTH - rate_bytes) >> 1 : cur_q.out_len;
    end
  end

  // The permutation request is a register, computed from this unit's request state and the
  // pass's rate, so that no path runs from the core's parity check or capture handshake
  // through this unit back into the core's sequencer. Its inputs change at a new request
  // (more_ok_q blocks that request's capture for one cycle), at a capture (the next capture
  // is a block of beats later) and with the core's rate at a pass command (a block earlier).
  // A capture gives the bytes of the rate block from the request's start offset on for the
  // first capture, from byte 0 for the later ones. The offset is a register that changes only
  // at a new request and at a capture (not with the beats), as the rule above requires.
  logic [SQZ_POS_W-1:0] cov_pos_q;  // first byte of the next capture that the request takes

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_pos_q <= '0;
    end else if (start_cur) begin
      cov_pos_q <= (sel_head.alg == CALG_KECCAK) ? sel_head.start : '0;
    end else if (cap_fire && core_sqz_keccak_i) begin
      cov_pos_q <= '0;
    end
  end

  assign cap_cover = (rate_bytes > LEN_W'(cov_pos_q)) ? rate_bytes - LEN_W'(cov_pos_q) : '0;
  assign more_d = (cur_q.alg == CALG_KECCAK) && !cur_q.suppress && (eff_rem > cap_cover) &&
                  !kz_set && !kz_q;
  assign core_sqz_more_o = more_q && core_sqz_keccak_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      more_q    <= 1'b0;
      more_ok_q <= 1'b0;
    end else begin
      more_q    <= more_d;
      more_ok_q <= !start_cur;
    end
  end

  // Capture register, its parity and its beat read (hce_squeeze_cap).
  logic [NL-1:0] cap_perr_q;  // the core reported a parity error with the state
  logic [NL-1:0] cap_bad_lane;  // halves with a failing captured word
  logic [  15:0] cap_bad_addr;  // first failing word of the current request (bit 5: upper)

  hce_squeeze_cap u_cap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cap_fire_i (cap_fire),
      .cap_set_i  (cap_set),
      .keccak_i   (core_sqz_keccak_i),
      .w32_i      (core_sqz_w32_i),
      .rate_i     (core_sqz_rate_i),
      .perr_i     (core_sqz_err_i),
      .state_i    (core_sqz_state_i),
      .inj_i      (core_sqz_inj_i),
      .inj_hit_o  (sqz_core_inj_hit_o),
      .clr_i      (cap_clr),
      .zero_i     (cap_zero),
      .full_o     (cap_full_q),
      .perr_o     (cap_perr_q),
      .err_o      (cap_err_q),
      .w32_o      (cap_w32_q),
      .rate_o     (cap_rate_q),
      .own_i      (cur_own),
      .bad_lane_o (cap_bad_lane),
      .bad_addr_o (cap_bad_addr),
      .rd_keccak_i(cur_q.alg == CALG_KECCAK),
      .rd_w32_i   (cur_w32),
      .rd_lane_i  (cur_q.lane),
      .rd_idx_i   (beat_idx_q),
      .rd_pos_i   (pos_q),
      .rd_cry_i   (cry_q),
      .rd_data_o  (beat_data),
      .cry_take_i (cry_take),
      .cry_clr_i  (cry_clr),
      .cry_bad_o  (cry_bad)
  );

  // A failing captured word of the request's halves, or a failing carry word, ends it as a
  // parity error with the state does (no bytes, ST_STATE_PARITY) and is reported once, before
  // its first beat (of the block). The carry word came from the last rate word.
  logic cap_own_bad;  // a captured word of the request's halves fails its parity
  logic cry_err;  // the carry word in use fails its parity

  assign cap_own_bad = (cap_bad_lane & cur_own) != '0;
  assign cry_err = cry_q && cry_bad;
  assign own_err = ((cap_err_q & cur_own) != '0) || cry_err;
  assign sqz_par_err_valid_o = (state_q == S_WAIT) && data_ready && (cap_own_bad || cry_err) &&
                               ((cap_perr_q & cur_own) == '0);
  always_comb begin
    sqz_par_err_o       = '0;
    sqz_par_err_o.group = 3'(PAR_GRP_CAPTURE);
    sqz_par_err_o.lanes = cur_w32 ? cur_own : 2'b01;
    sqz_par_err_o.addr  = cap_own_bad ? cap_bad_addr : 16'(cap_rate_q - 1'b1);
  end

  // ---------------------------------------------------------------------------------------
  // Output sequencing
  // ---------------------------------------------------------------------------------------
  assign data_ready = (cap_full_q & cur_own) == cur_own;
  // A feedback request with a parity error still sends its beats (poisoned) so that the
  // framing unit's pass completes; the job's status request then reports the error.
  assign discard    = cur_q.suppress || (par_pend_q[cur_q.lane] && !cur_q.feedback) ||
                      (own_err && !cur_q.feedback) || kz_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (start_cur) begin
          state_d = head_aborted[sel_lane] ? S_STS : S_WAIT;
        end
      end
      S_WAIT: begin
        if (abort_act) begin
          state_d = (stream_open_q && !cur_q.feedback) ? S_CLOSE : S_STS;
        end else if (data_ready && discard) begin
          state_d = (stream_open_q && !cur_q.feedback) ? S_CLOSE : S_STS;
        end else if (data_ready && !skip_blk) begin
          state_d = S_OUT;
        end
      end
      S_OUT: begin
        if (cry_take) begin
          state_d = S_WAIT;
        end else if (beat_fire && beat_last) begin
          state_d = S_STS;
        end else if (beat_fire && abort_act) begin
          state_d = cur_q.feedback ? S_STS : S_CLOSE;
        end else if (beat_fire && block_end) begin
          state_d = S_WAIT;
        end
      end
      S_CLOSE: begin
        if (close_fire) begin
          state_d = S_STS;
        end
      end
      S_STS: begin
        if (cur_q.feedback || sts_fire) begin
          state_d = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  // Halves released: after the last beat, at the end of a Keccak block, or when discarded.
  always_comb begin
    cap_clr = '0;
    if ((state_q == S_OUT) && (cry_take || (beat_fire && (beat_last || block_end)))) begin
      cap_clr = cur_own;
    end else if ((state_q == S_WAIT) && data_ready && (discard || skip_blk)) begin
      cap_clr = cur_own;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Beat formatting
  // ---------------------------------------------------------------------------------------
  // Beats are packed: each carries 8 bytes but the request's last. A Keccak block end where
  // fewer than 8 bytes are left (a start offset that is not a multiple of 8) and more bytes
  // are wanted sends no beat: its cycle (cry_take) moves the last rate word into the carry
  // word and releases the block; the next block's first beat is those bytes followed by the
  // first bytes of the new block (position below 8, read with the carry word as its low
  // word), and the position is then the same byte offset of the new block. Rates are whole
  // words, so every block of the request has the same byte offset.
  logic [LEN_W-1:0] beat_room;  // bytes this beat may carry

  logic [SQZ_POS_W-1:0] cap_bytes;  // rate bytes of the captured state

  // A start past the rate (never written by a commit) counts as the rate: no byte there.
  assign cap_bytes = SQZ_POS_W'({cap_rate_q, 3'b000});
  assign blk_left = (cap_bytes > pos_q) ? cap_bytes - pos_q : '0;
  assign block_end = (cur_q.alg == CALG_KECCAK) && !cry_q && (blk_left <= SQZ_POS_W'(EBEAT_BYTES));
  assign beat_room = block_end ? LEN_W'(blk_left) : BEAT_BYTES;
  assign beat_last = (rem_q <= beat_room);
  assign beat_keep = beat_last ? EKEEP_CNT_W'(rem_q) : EKEEP_CNT_W'(beat_room);
  assign cry_take  = (state_q == S_OUT) && block_end && !beat_last &&
                     (blk_left != SQZ_POS_W'(EBEAT_BYTES));
  // The first capture of a request that starts at the end of a rate block holds none of its
  // bytes: it is released, and the permutation asked for with it gives the first bytes.
  assign skip_blk = (cur_q.alg == CALG_KECCAK) && (blk_left == '0);

  always_comb begin
    beat        = '0;
    beat.lane   = cur_q.lane;
    beat.poison = err_q;
    if (state_q == S_CLOSE) begin
      beat.keep = EKEEP_CNT_W'(1);
      beat.last = 1'b1;
    end else begin
      beat.data = beat_data;
      beat.keep = beat_keep;
      beat.last = beat_last;
    end
  end

  assign beat_valid         = ((state_q == S_OUT) && !cry_take) || (state_q == S_CLOSE);
  assign beat_ready         = cur_q.feedback ? sqz_pad_fb_ready_i : out_ready_i;
  assign beat_fire          = (state_q == S_OUT) && beat_valid && beat_ready;
  assign close_fire         = (state_q == S_CLOSE) && out_ready_i;

  assign out_valid_o        = beat_valid && !cur_q.feedback;
  assign out_o              = beat;
  assign sqz_pad_fb_valid_o = (state_q == S_OUT) && !cry_take && cur_q.feedback;
  assign sqz_pad_fb_o       = beat;

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------
  always_comb begin
    sts_o           = '0;
    sts_o.core      = CORE_W'(CoreIndex);
    sts_o.id        = cur_q.id;
    sts_o.lane      = cur_q.lane;
    sts_o.out_bytes = sent_q;
    if (aborted_q) begin
      sts_o.status = ST_ABORTED;
    end else if (err_q || par_pend_q[cur_q.lane]) begin
      sts_o.status = ST_STATE_PARITY;
    end else if (kz_q) begin
      sts_o.status = ST_KEY_ZEROIZED;
    end else begin
      sts_o.status = cur_q.status;
    end
  end

  assign sts_valid_o = (state_q == S_STS) && !cur_q.feedback;
  assign sts_pos_o   = pos_q;
  assign sts_fire    = sts_valid_o && sts_ready_i;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
    end else if (start_cur) begin
      cur_q <= sel_head;
    end
  end

  // Byte counters of the current request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q      <= '0;
      cap_rem_q  <= '0;
      sent_q     <= '0;
      beat_idx_q <= '0;
      first_q    <= 1'b0;
      pos_q      <= '0;
    end else if (start_cur) begin
      pos_q      <= (sel_head.alg == CALG_KECCAK) ? sel_head.start : '0;
      rem_q      <= sha2_out_bytes(sel_head.alg, sel_head.out_len);
      cap_rem_q  <= '0;
      sent_q     <= '0;
      beat_idx_q <= '0;
      first_q    <= 1'b1;
    end else begin
      // Keccak position: the last beat leaves it at the end offset (1 to the rate); a full
      // beat at a block end before the last beat, or a skipped first capture, starts the next
      // block at 0; a carry keeps the byte offset, and the beat that sends the carried bytes
      // (8 of them past the position) advances it by its bytes of the new block only.
      if (cry_take) begin
        pos_q <= SQZ_POS_W'(pos_q[2:0]);
      end else if (beat_fire) begin
        pos_q <= (block_end && !beat_last) ? '0 :
                 pos_q + SQZ_POS_W'(beat_keep) - (cry_q ? SQZ_POS_W'(EBEAT_BYTES) : '0);
      end else if ((state_q == S_WAIT) && data_ready && skip_blk && !discard) begin
        pos_q <= '0;
      end
      if (cap_fire && core_sqz_keccak_i) begin
        cap_rem_q <= (eff_rem > cap_cover) ? eff_rem - cap_cover : '0;
        if (first_q) begin
          rem_q <= eff_rem;
        end
      end
      if (beat_fire) begin
        rem_q      <= rem_q - LEN_W'(beat_keep);
        sent_q     <= sent_q + LEN_W'(beat_keep);
        beat_idx_q <= beat_idx_q + 1'b1;
      end
      if ((state_q == S_WAIT) && data_ready && !skip_blk) begin
        first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else if (start_cur) begin
      err_q <= 1'b0;
    end else if ((state_q == S_WAIT) && data_ready && own_err) begin
      err_q <= 1'b1;
    end
  end

  // A parity error of a feedback pass is held per job lane until that lane's status leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_pend_q <= '0;
    end else if (sts_fire) begin
      par_pend_q[cur_q.lane] <= 1'b0;
    end else if ((state_q == S_WAIT) && data_ready && cur_q.feedback && own_err) begin
      par_pend_q[cur_q.lane] <= 1'b1;
    end
  end

  // Carry: set in place of a short beat at a block end, cleared by the beat that sends the
  // carried bytes or when the request ends without it (status, close or discard).
  assign cry_clr = cry_q && (beat_fire || (state_q == S_STS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cry_q <= 1'b0;
    end else if (start_cur || cry_clr) begin
      cry_q <= 1'b0;
    end else if (cry_take) begin
      cry_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
    end else if (start_cur) begin
      stream_open_q <= 1'b0;
    end else if (beat_fire) begin
      stream_open_q <= !beat_last;
    end else if (close_fire) begin
      stream_open_q <= 1'b0;
    end
  end

  // Abort of lane l: the current request, if it is lane l's, and every queued one of lane l end
  // as aborted. A status already offered (S_STS) is sent as it is; the current request's abort
  // lasts until its status is taken.
  assign abort_cur = abort_i[cur_q.lane] && (state_q != S_IDLE) && (state_q != S_STS);
  assign abort_act = aborted_q || abort_cur;

  // Capture halves of an aborted lane are zeroized at once, or, while a beat read from them is
  // offered, as soon as the output leaves S_OUT. The reset leaves every half pending, so the
  // capture register, which has no reset of its own, is cleared in the first cycle after it.
  assign cap_kill  = cap_w32_q ? abort_i : {NL{abort_i[0]}};
  assign zero_wait = (state_q == S_OUT) ? cur_own : '0;
  assign cap_zero  = (cap_kill | zero_pend_q | kz_clear) & ~zero_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_pend_q <= '1;
    end else begin
      zero_pend_q <= (cap_kill | zero_pend_q) & zero_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (start_cur) begin
      aborted_q <= head_aborted[sel_lane];
    end else if (abort_cur) begin
      aborted_q <= 1'b1;
    end else if ((state_q == S_STS) && (cur_q.feedback || sts_fire)) begin
      aborted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_cnt_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NL; l++) begin
        if (abort_i[l]) begin
          abort_cnt_q[l] <= fifo_level[l];
        end else if (fifo_pop[l] && (abort_cnt_q[l] != '0)) begin
          abort_cnt_q[l] <= abort_cnt_q[l] - 1'b1;
        end
      end
    end
  end

  assign idle_o = (state_q == S_IDLE) && (fifo_rd_valid == '0) && (cap_full_q == '0) &&
                  (abort_cnt_q == '0) && !aborted_q && (zero_pend_q == '0);

  // ---------------------------------------------------------------------------------------
  // Key store zeroization. A job's request that the key store's notice names (registered,
  // so that no path runs from the key store into the core's capture handshake) ends with
  // ST_KEY_ZEROIZED and sends nothing if the notice comes before its first output beat: when
  // it becomes current, or while it waits for its first capture (a Keccak capture is held
  // back in the cycle the notice is taken, so that no re-permutation is asked for it). Its
  // capture halves are cleared with the discard. A request whose state is captured as the
  // notice arrives is released instead: the notice loses that race and the job sends its
  // whole output. The release point is the transition to the first beat.
  // ---------------------------------------------------------------------------------------

  assign kz_head  = kz_lvl_q && (kz_id_q == sel_head.id) && !sel_head.feedback &&
                    !sel_head.suppress && (sel_head.status == ST_OK) && !head_aborted[sel_lane];
  assign kz_set   = kz_lvl_q && (kz_id_q == cur_q.id) && (state_q == S_WAIT) && first_q &&
                    !cur_q.feedback && !cur_q.suppress && (cur_q.status == ST_OK) &&
                    !abort_act && !data_ready && !kz_q;
  // The halves of a job that the notice ends here, or that the framing unit cut short for a
  // zeroization (its request suppressed with ST_KEY_ZEROIZED), are cleared as they are discarded.
  assign kz_clear = ((kz_q || (cur_q.status == ST_KEY_ZEROIZED)) && (state_q == S_WAIT) &&
                     data_ready) ? cur_own : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kz_lvl_q <= 1'b0;
      kz_id_q  <= '0;
      kz_q     <= 1'b0;
    end else begin
      kz_lvl_q <= key_zero_i;
      kz_id_q  <= key_zero_id_i;
      if (start_cur) begin
        kz_q <= kz_head;
      end else if (kz_set) begin
        kz_q <= 1'b1;
      end
    end
  end

  assign key_release_o = (state_q == S_WAIT) && (state_d == S_OUT) && first_q && !cur_q.feedback;
  assign key_release_id_o = cur_q.id;

endmodule

`default_nettype wire
