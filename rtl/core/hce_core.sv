// Unified SHA-2/Keccak hash core: sequencer, pass configuration, lane join, ROM and datapath.
// Function: runs hash passes (hce_pkg::core_cmd_t) back to back; the next command waits in a
// second configuration register, its initial value (IV, one-cycle midstate, restore words) in
// the second chaining register set (hce_core_set). SHA-2: one round per cycle, a block costs
// its rounds plus one cycle; SHA-224/256 run in the 32-bit halves, one job lane each: a lane
// ends at its own final block (offered alone while the other lane goes on) and a waiting
// one-lane pass joins the running pass at a block start. A SHA-2 pass starts from the set in
// the last update cycle of the previous pass of the same word size; a Keccak pass of the same
// rate in the previous capture cycle. Other changes start after the capture. Register parity
// on the bank, chaining, block buffer, precompute and constant registers, with injection.
// Latency: back to back, SHA-256 65 cycles a pass or block, SHA-512 81, Keccak 24, while the
// block buffer keeps up; a pass on an idle core 2 cycles more.
// Handshakes: pad_core_cmd, pad_core_word (a word of lane l taken while core_pad_word_rdy_o[l],
// a register set a cycle ahead from the buffer's room), blk_core, mid_core, ctx_core
// valid/ready; core_sqz valid/ready per job lane, core_sqz_more_i asking for one more
// permutation, whose round 0 runs in the handshake cycle. abort_i[l] ends job lane l in the
// running, offered and waiting passes (a whole-core pass is lane 0's): its half of the buffer
// empties at once, its half of the bank, chaining and precompute registers is zeroized a cycle
// later; zeroize_i does so for both lanes and the waiting set. Words of an ended lane drop
// until its next command.

`default_nettype none

module hce_core (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Pass commands from the framing unit
    input wire logic pad_core_cmd_valid_i,
    output logic pad_core_cmd_ready_o,
    input wire hce_pkg::core_cmd_t pad_core_cmd_i,
    // Padded block words from the framing unit
    input wire logic pad_core_word_valid_i,
    output logic pad_core_word_ready_o,
    input wire hce_pkg::blk_word_t pad_core_word_i,
    output logic [hce_core_pkg::JOB_LANES-1:0] core_pad_word_rdy_o,  // lane l's word taken (reg)
    // Final state of a pass to the squeeze unit, one valid/ready per job lane (SHA-224/256:
    // half l is lane l's; any other state is lane 0's)
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_valid_o,  // lane l's state presented
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_ready_i,  // ... captured this cycle
    input wire logic core_sqz_more_i,  // with ready of lane 0: permute again
    output logic core_sqz_w32_o,  // SHA-224/256: half l is job lane l's
    output logic core_sqz_keccak_o,  // state is Keccak lanes
    output logic [hce_pkg::LANE_IDX_W-1:0] core_sqz_rate_o,  // Keccak rate in lanes
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_err_o,  // parity error, per job lane
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] core_sqz_state_o,
    // Midstate load in one cycle (chain and tree sequencer): SHA-2 chaining words H0..H7
    input wire logic mid_core_valid_i,
    output logic mid_core_ready_o,
    input wire hce_pkg::core_mid_t mid_core_i,
    // Block load in one cycle (chain and tree sequencer): a whole padded block
    input wire logic blk_core_valid_i,
    output logic blk_core_ready_o,
    input wire hce_pkg::core_blk_t blk_core_i,
    // Context restore: SHA-2 chaining words or Keccak lanes
    input wire logic ctx_core_valid_i,
    output logic ctx_core_ready_o,
    input wire hce_core_pkg::core_state_word_t ctx_core_word_i,
    // Context save: read one word of the state left by the last pass while idle
    input wire logic [hce_pkg::LANE_IDX_W-1:0] ctx_core_rd_idx_i,
    output logic [hce_pkg::LANE_W-1:0] core_ctx_rd_data_o,
    output logic core_ctx_rd_ok_o,  // idle, state stable
    // Control
    input wire logic [hce_core_pkg::JOB_LANES-1:0] abort_i,  // end job lane l, zeroize it
    input wire logic zeroize_i,  // zeroize (ends any pass)
    output logic idle_o,  // no pass, buffer empty
    // RAS: state bank lane parity
    input wire logic ras_inj_valid_i,  // flip one lane's parity
    input wire logic [hce_pkg::LANE_IDX_W-1:0] ras_inj_lane_i,
    output logic ras_parity_err_o,  // pulse: a check failed
    // RAS: register parity of the bank, chaining, block buffer, precompute and constant groups
    input wire hce_pkg::par_inj_t ras_core_par_inj_i,  // injection command, level while armed
    output logic core_ras_par_done_o,  // pulse: the command was applied
    output hce_core_pkg::par_arm_t core_sqz_inj_o,  // pending flips of the capture group
    input wire logic [1:0] sqz_core_inj_hit_i,  // ... applied by the squeeze unit
    output logic core_ras_par_err_valid_o,  // pulse: first failing word of a pass and lane
    output hce_pkg::core_par_err_t core_ras_par_err_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  localparam logic [LANES-1:0] SHA2_LANE_MASK = LANES'((1 << SHA2_LANES) - 1);

  // Sequencer (hce_core_seq)
  core_seq_e state_q;
  logic [JOB_LANES-1:0] lane_act_q;  // job lanes still running
  logic [RND_W-1:0] rnd_q;  // round index
  logic [RND_W-1:0] rnd_last;  // last SHA-2 round
  logic [JOB_LANES-1:0] fin_lanes;  // lanes whose final block is in the bank
  logic [JOB_LANES-1:0] cont;  // lanes of the running pass that go on after this block
  logic fin_any;  // a lane's final block is the current block
  logic blk_rdy;  // every running lane has a complete block
  logic nxt_rdy;  // the waiting pass's first block is complete
  logic wr_w32;  // word format of the block being collected
  logic [JOB_LANES-1:0] wr_lanes;  // lanes whose words the buffer takes
  logic wr_w32_d;  // ... in the next cycle
  logic [JOB_LANES-1:0] wr_lanes_d;
  logic [LANE_IDX_W-1:0] wr_blk_words;  // entries of a 64-bit block in that format
  logic [JOB_LANES-1:0] buf_take;  // blocks taken this cycle
  logic ovl_sha_go;  // the datapath starts the waiting SHA-2 pass in this cycle
  logic ovl_sha;  // ... and the sequencer promotes it (not in an abort cycle)
  logic ovl_kec;  // the waiting Keccak pass starts in this capture cycle
  logic to_init;  // the waiting pass starts through ST_INIT
  logic promote;  // the waiting pass becomes the running pass
  dp_ctl_t ctl;
  // Pass configuration and second set control (hce_core_pass)
  logic nxt_valid_q;
  core_cmd_t nxt_q;
  logic nxt_keccak;
  logic nxt_w32;
  logic [JOB_LANES-1:0] nxt_halves;  // halves of the waiting pass
  logic nxt_set_rdy;  // the waiting pass's initial value is in the set
  logic nxt_valid_d;  // the waiting pass in the next cycle
  logic [JOB_LANES-1:0] nxt_lanes_d;
  logic nxt_w32_d;
  core_alg_e alg_q;
  core_alg_e alg_hi_q;
  logic [JOB_LANES-1:0] lanes_q;  // job lanes of the pass
  logic [LANE_IDX_W-1:0] rate_q;
  core_init_e init_q;
  logic noblk_q;  // the running pass takes no block
  logic keccak_q;
  logic w32_q;
  logic w32_d;  // word size of the running pass in the next cycle
  logic [W32_COPIES-1:0] w32_rep_q;  // copies of w32_q, one per datapath group
  logic [JOB_LANES-1:0] pass_err_q;  // a parity check failed during this pass, per job lane
  logic [JOB_LANES-1:0] flush_q;  // after an abort: drop the lane's words until its command
  logic [JOB_LANES-1:0] flush_d;
  logic zero_q;  // zeroize the bank and chaining registers in this cycle (zeroization)
  logic [JOB_LANES-1:0] zero_half_q;  // zeroize these halves in this cycle (lane abort)
  logic [JOB_LANES-1:0] set_zero_q;  // clear these halves of the set in this cycle
  logic [JOB_LANES-1:0] set_tgt_halves;  // halves of the pass the set serves
  logic [JOB_LANES-1:0] set_fill_iv;  // halves taking the IV table's words
  logic [JOB_LANES-1:0] set_fill_mid;  // ... the midstate
  logic [JOB_LANES-1:0] set_fill_wr;  // ... one restore word
  logic kec_ld;  // a Keccak restore takes context words into the bank
  logic ld_set_rdy;  // ST_LOAD: the running pass's value is in the second set
  // Lane join and offer control (hce_core_join)
  logic sqz_fire;
  logic [JOB_LANES-1:0] sqz_lanes;  // halves offered
  logic [JOB_LANES-1:0] sqz_taken;  // halves captured in this cycle
  logic pres_fire;  // capture in ST_PRESENT
  logic sqz_repeat;  // the captured Keccak state is permuted again for more output
  logic off_valid_q;
  logic [JOB_LANES-1:0] off_set_q;  // offered halves whose state is in the second set
  logic [JOB_LANES-1:0] off_set_d;
  logic [JOB_LANES-1:0] iv_pend_q;  // halves owed an initial value from the set
  logic bnd_go;  // ST_SHA_UPD: the going-on lanes start their next block (registers only)
  logic bnd_take;  // ... and the sequencer takes it
  logic off_set;  // a finished lane's state is offered while the pass goes on
  logic jn;  // ... and the sequencer takes it (not in an abort cycle)
  logic start_drop;  // the datapath's block start of this cycle is discarded
  logic [JOB_LANES-1:0] set_swap;  // halves moving an offered state into the set
  logic [JOB_LANES-1:0] set_half;  // halves that start from the set in this block start
  logic [JOB_LANES-1:0] load_half;  // halves loaded by a block start
  logic [JOB_LANES-1:0] iv_half;  // chaining halves loaded in this cycle
  logic iv_from_set;

  // Events
  logic cmd_fire;
  logic cmd_to_cur;  // the command starts a pass on the idle core at once
  logic abort_any;
  logic [JOB_LANES-1:0] own_kill;  // aborted halves: lane l's in SHA-224/256, else both
  logic [JOB_LANES-1:0] live_after;  // lanes of the pass that survive this cycle's abort
  logic kill;  // abort of every lane of the running pass, or zeroize: the pass ends
  logic kill_half;  // abort of one lane while the other goes on
  logic [JOB_LANES-1:0] buf_clear;  // halves of the buffer emptied this cycle
  logic [JOB_LANES-1:0] lane_drop;  // words of lane l are taken and dropped (ended lane)
  logic word_drop;  // the offered word belongs to an ended lane
  logic [JOB_LANES-1:0] blk_lanes;  // lanes of the offered block in the buffer's lane terms
  logic blk_drop;  // the offered block belongs to an ended lane
  logic st_fire;  // Keccak restore word accepted
  core_state_word_t st_word;
  // Constant stream
  logic [LANE_W-1:0] const_q;  // constant of the next use (K one round ahead, RC)
  logic const_adv;  // the present constant is used: the stream moves on
  logic const_prime;  // a pass starts through ST_INIT: the stream restarts
  logic prime_keccak;  // function of that pass
  logic prime_w32;
  // Bank parity injection
  logic inj_pend_q;  // parity injection waiting for a round cycle
  logic [LANE_IDX_W-1:0] inj_lane_q;
  logic inj_apply;

  dp_cfg_t cfg;
  logic [JOB_LANES-1:0] buf_full;
  logic [JOB_LANES-1:0] buf_final;
  logic buf_empty;
  logic buf_blk_ready;
  // Register parity
  par_arm_t [PAR_GROUPS-1:0] par_arm;  // pending injections per group
  logic [PAR_GROUPS-1:0] par_hit0;  // flips applied this cycle
  logic [PAR_GROUPS-1:0] par_hit1;
  logic [1:0] bank_hit;
  logic [1:0] chain_hit;
  logic [1:0] blk_hit;
  logic [1:0] pre_hit;
  logic [1:0] const_hit;
  logic bank_apply;
  logic [LANES-1:0] bank_flip;
  logic inj_hold;  // no register parity flip is applied in this cycle
  par_arm_t chain_arm;  // pending flips of the chaining, precompute and constant groups
  par_arm_t pre_arm;
  par_arm_t const_arm;
  logic [JOB_LANES-1:0] pre_inj_half;  // halves whose lanes use the precompute written now
  logic [JOB_LANES-1:0] const_inj_half;  // ... the constant written now
  logic [LANES-1:0] lane_bad;
  logic [CHAIN_WORDS-1:0][JOB_LANES-1:0] chain_bad;
  logic [JOB_LANES-1:0] offer_bad;  // halves of the offered state with a bad word
  logic [MAX_RATE_LANES-1:0][JOB_LANES-1:0] blk_bad;
  logic [1:0][JOB_LANES-1:0] pre_bad;
  logic [JOB_LANES-1:0] const_bad;
  logic err_valid_q;
  logic [JOB_LANES-1:0] reg_err_q;  // job lanes a registered check ends
  logic [JOB_LANES-1:0] chain_err;  // job lanes a chaining check of this cycle ends
  logic [MAX_RATE_LANES-1:0][LANE_W-1:0] buf_words;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] iv_words;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] set_words;
  logic [LANES-1:0] flip;
  logic [LANES-1:0] chk_en;
  logic par_err;
  logic [LANES-1:0][LANE_W-1:0] bank;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] chain;
  logic [JOB_LANES-1:0] dp_zero_half;  // halves of the bank, chaining and precompute cleared

  // ---------------------------------------------------------------------------------------
  // Aborts. An abort names job lanes; the state of a whole-core pass belongs to lane 0. The
  // running pass ends when the abort leaves none of its lanes.
  // ---------------------------------------------------------------------------------------
  assign abort_any = abort_i != '0;
  assign own_kill = w32_q ? abort_i : {JOB_LANES{abort_i[0]}};
  assign live_after = lane_act_q & ~own_kill;
  assign kill = zeroize_i || (((own_kill & lane_act_q) != '0) && (live_after == '0));
  assign kill_half = !kill && ((own_kill & lane_act_q) != '0);

  // ---------------------------------------------------------------------------------------
  // Pass commands: into the running pass on an idle core, else into the waiting pass.
  // ---------------------------------------------------------------------------------------
  assign pad_core_cmd_ready_o = !nxt_valid_q && !abort_any && !zeroize_i && !zero_q &&
                                (zero_half_q == '0);
  assign cmd_fire = pad_core_cmd_valid_i && pad_core_cmd_ready_o;
  assign cmd_to_cur = cmd_fire && (state_q == ST_IDLE) && !off_valid_q;

  // ---------------------------------------------------------------------------------------
  // Block words and block loads: dropped for an ended lane (abort to its next command).
  // ---------------------------------------------------------------------------------------
  assign buf_clear = zeroize_i ? '1 : (wr_w32 ? abort_i : {JOB_LANES{abort_i[0]}});
  // Per lane: the framing unit offers a word of lane l only while core_pad_word_rdy_o[l] is
  // high, so each lane's words flow into its half of the buffer whatever the other half holds.
  // The readies are the buffer's registers (room decided a cycle ahead, or a lane whose words
  // drop), so the framing unit's word valid and word choice depend on registers only; a word
  // offered with its lane's ready is taken, and dropped if this cycle's abort or zeroization
  // (or an earlier abort) ends its lane.
  assign lane_drop = flush_q | abort_i | {JOB_LANES{zeroize_i}};
  assign word_drop = lane_drop[pad_core_word_i.lane];
  assign pad_core_word_ready_o = core_pad_word_rdy_o[pad_core_word_i.lane];
  assign blk_lanes = wr_w32 ? blk_core_i.lanes : 2'b01;
  assign blk_drop = ((blk_lanes & (flush_q | abort_i)) != '0) || zeroize_i;
  assign blk_core_ready_o = buf_blk_ready || blk_drop;
  // The midstate's lane field repeats the pass's lanes (hce_core_chk checks it); the halves
  // written are those of the pass the set serves.
  logic unused_mid_lanes;
  assign unused_mid_lanes = ^mid_core_i.lanes;
  // The waiting pass's noblk is read from hce_core_pass's copy at its promotion.
  logic unused_nxt_noblk;
  assign unused_nxt_noblk = nxt_q.noblk;

  assign st_word = ctx_core_word_i;
  assign st_fire = ctx_core_valid_i && ctx_core_ready_o && kec_ld;

  // ---------------------------------------------------------------------------------------
  // Control: sequencer, pass configuration and second set control, lane join and offer
  // ---------------------------------------------------------------------------------------
  hce_core_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_lanes_i  (pad_core_cmd_i.lanes),
      .cmd_to_cur_i (cmd_to_cur),
      .nxt_valid_i  (nxt_valid_q),
      .nxt_lanes_i  (nxt_q.lanes),
      .nxt_init_i   (nxt_q.init),
      .nxt_rate_i   (nxt_q.rate_lanes),
      .nxt_keccak_i (nxt_keccak),
      .nxt_w32_i    (nxt_w32),
      .nxt_set_rdy_i(nxt_set_rdy),
      .nxt_valid_d_i(nxt_valid_d),
      .nxt_lanes_d_i(nxt_lanes_d),
      .nxt_w32_d_i  (nxt_w32_d),
      .init_i       (init_q),
      .noblk_i      (noblk_q),
      .keccak_i     (keccak_q),
      .w32_i        (w32_q),
      .w32_d_i      (w32_d),
      .rate_i       (rate_q),
      .ld_set_rdy_i (ld_set_rdy),
      .st_fire_i    (st_fire),
      .st_last_i    (st_word.last),
      .abort_any_i  (abort_any),
      .zeroize_i    (zeroize_i),
      .kill_i       (kill),
      .kill_half_i  (kill_half),
      .live_after_i (live_after),
      .zero_i       (zero_q),
      .zero_half_i  (zero_half_q),
      .buf_full_i   (buf_full),
      .buf_final_i  (buf_final),
      .off_valid_i  (off_valid_q),
      .iv_pend_i    (iv_pend_q),
      .iv_half_i    (iv_half),
      .pres_fire_i  (pres_fire),
      .sqz_fire_i   (sqz_fire),
      .sqz_taken_i  (sqz_taken),
      .sqz_more_i   (core_sqz_more_i),
      .sqz_repeat_i (sqz_repeat),
      .bnd_go_i     (bnd_go),
      .bnd_take_i   (bnd_take),
      .off_set_i    (off_set),
      .jn_i         (jn),
      .state_o      (state_q),
      .lane_act_o   (lane_act_q),
      .rnd_o        (rnd_q),
      .rnd_last_o   (rnd_last),
      .fin_lanes_o  (fin_lanes),
      .cont_o       (cont),
      .fin_any_o    (fin_any),
      .blk_rdy_o    (blk_rdy),
      .nxt_rdy_o    (nxt_rdy),
      .wr_w32_o     (wr_w32),
      .wr_lanes_o   (wr_lanes),
      .wr_w32_d_o   (wr_w32_d),
      .wr_lanes_d_o (wr_lanes_d),
      .wr_words_o   (wr_blk_words),
      .buf_take_o   (buf_take),
      .ovl_sha_go_o (ovl_sha_go),
      .ovl_sha_o    (ovl_sha),
      .ovl_kec_o    (ovl_kec),
      .to_init_o    (to_init),
      .promote_o    (promote),
      .ctl_o        (ctl)
  );

  hce_core_pass u_pass (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_i           (pad_core_cmd_i),
      .cmd_fire_i      (cmd_fire),
      .cmd_to_cur_i    (cmd_to_cur),
      .state_i         (state_q),
      .promote_i       (promote),
      .jn_i            (jn),
      .kill_i          (kill),
      .lane_act_i      (lane_act_q),
      .abort_i         (abort_i),
      .abort_any_i     (abort_any),
      .own_kill_i      (own_kill),
      .zeroize_i       (zeroize_i),
      .off_valid_i     (off_valid_q),
      .off_set_i       (off_set_q),
      .off_set_d_i     (off_set_d),
      .iv_pend_i       (iv_pend_q),
      .set_swap_i      (set_swap),
      .iv_half_i       (iv_half),
      .iv_from_set_i   (iv_from_set),
      .iv_load_i       (ctl.iv_load),
      .par_err_i       (par_err),
      .reg_err_i       (reg_err_q),
      .mid_valid_i     (mid_core_valid_i),
      .mid_ready_o     (mid_core_ready_o),
      .ctx_valid_i     (ctx_core_valid_i),
      .ctx_ready_o     (ctx_core_ready_o),
      .ctx_last_i      (ctx_core_word_i.last),
      .nxt_valid_o     (nxt_valid_q),
      .nxt_o           (nxt_q),
      .nxt_keccak_o    (nxt_keccak),
      .nxt_w32_o       (nxt_w32),
      .nxt_halves_o    (nxt_halves),
      .nxt_set_rdy_o   (nxt_set_rdy),
      .nxt_valid_d_o   (nxt_valid_d),
      .nxt_lanes_d_o   (nxt_lanes_d),
      .nxt_w32_d_o     (nxt_w32_d),
      .alg_o           (alg_q),
      .alg_hi_o        (alg_hi_q),
      .lanes_o         (lanes_q),
      .rate_o          (rate_q),
      .init_o          (init_q),
      .noblk_o         (noblk_q),
      .keccak_o        (keccak_q),
      .w32_o           (w32_q),
      .w32_d_o         (w32_d),
      .w32_rep_o       (w32_rep_q),
      .pass_err_o      (pass_err_q),
      .flush_o         (flush_q),
      .flush_d_o       (flush_d),
      .zero_o          (zero_q),
      .zero_half_o     (zero_half_q),
      .set_zero_o      (set_zero_q),
      .set_tgt_halves_o(set_tgt_halves),
      .set_fill_iv_o   (set_fill_iv),
      .set_fill_mid_o  (set_fill_mid),
      .set_fill_wr_o   (set_fill_wr),
      .kec_ld_o        (kec_ld),
      .ld_set_rdy_o    (ld_set_rdy)
  );

  hce_core_join u_join (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (state_q),
      .keccak_i         (keccak_q),
      .w32_i            (w32_q),
      .rate_i           (rate_q),
      .lane_act_i       (lane_act_q),
      .cont_i           (cont),
      .fin_lanes_i      (fin_lanes),
      .fin_any_i        (fin_any),
      .blk_rdy_i        (blk_rdy),
      .sha_start_i      (ctl.sha_start),
      .iv_load_i        (ctl.iv_load),
      .ovl_sha_go_i     (ovl_sha_go),
      .ovl_sha_i        (ovl_sha),
      .nxt_valid_i      (nxt_valid_q),
      .nxt_lanes_i      (nxt_q.lanes),
      .nxt_init_i       (nxt_q.init),
      .nxt_w32_i        (nxt_w32),
      .nxt_halves_i     (nxt_halves),
      .nxt_set_rdy_i    (nxt_set_rdy),
      .nxt_rdy_i        (nxt_rdy),
      .set_tgt_halves_i (set_tgt_halves),
      .abort_any_i      (abort_any),
      .zeroize_i        (zeroize_i),
      .kill_i           (kill),
      .own_kill_i       (own_kill),
      .pass_err_i       (pass_err_q),
      .par_err_i        (par_err),
      .reg_err_i        (reg_err_q),
      .chain_err_i      (chain_err),
      .offer_bad_i      (offer_bad),
      .bank_i           (bank),
      .chain_i          (chain),
      .set_i            (set_words),
      .core_sqz_valid_o (core_sqz_valid_o),
      .core_sqz_ready_i (core_sqz_ready_i),
      .core_sqz_more_i  (core_sqz_more_i),
      .sqz_lanes_o      (sqz_lanes),
      .core_sqz_w32_o   (core_sqz_w32_o),
      .core_sqz_keccak_o(core_sqz_keccak_o),
      .core_sqz_rate_o  (core_sqz_rate_o),
      .core_sqz_err_o   (core_sqz_err_o),
      .core_sqz_state_o (core_sqz_state_o),
      .sqz_fire_o       (sqz_fire),
      .sqz_taken_o      (sqz_taken),
      .pres_fire_o      (pres_fire),
      .sqz_repeat_o     (sqz_repeat),
      .off_valid_o      (off_valid_q),
      .off_set_o        (off_set_q),
      .off_set_d_o      (off_set_d),
      .iv_pend_o        (iv_pend_q),
      .bnd_go_o         (bnd_go),
      .bnd_take_o       (bnd_take),
      .off_set_ev_o     (off_set),
      .jn_o             (jn),
      .start_drop_o     (start_drop),
      .set_swap_o       (set_swap),
      .set_half_o       (set_half),
      .load_half_o      (load_half),
      .iv_half_o        (iv_half),
      .iv_from_set_o    (iv_from_set)
  );

  // ---------------------------------------------------------------------------------------
  // Constant stream (see hce_core_const): a constant is used at each SHA-2 block start and in
  // each round but the last, and in each Keccak round; a pass started through ST_INIT primes
  // the stream for its function. Overlapped starts keep the function (the same word size or
  // rate), so the stream has wrapped to K(0) or RC(0) by then. Initial values: those of the
  // waiting pass for an overlapped start.
  // ---------------------------------------------------------------------------------------
  assign const_adv = ctl.kec_round || (ctl.sha_start && !start_drop) ||
                     (ctl.sha_round && (rnd_q != rnd_last));
  assign const_prime = cmd_to_cur || to_init;
  assign prime_keccak = cmd_to_cur ? (pad_core_cmd_i.alg == CALG_KECCAK) : nxt_keccak;
  assign prime_w32 = cmd_to_cur ? ((pad_core_cmd_i.alg == CALG_SHA224) ||
                                   (pad_core_cmd_i.alg == CALG_SHA256)) : nxt_w32;

  hce_core_const u_const (
      .clk_i         (clk_i),
      .prime_i       (const_prime),
      .prime_keccak_i(prime_keccak),
      .prime_w32_i   (prime_w32),
      .adv_i         (const_adv),
      .keccak_i      (keccak_q),
      .w32_i         (w32_q),
      .const_o       (const_q),
      .inj_i         (const_arm),
      .inj_half_i    (const_inj_half),
      .inj_hit0_o    (const_hit[0]),
      .inj_hit1_o    (const_hit[1]),
      .bad_o         (const_bad),
      .iv_alg_i      ((state_q == ST_INIT) ? alg_q : nxt_q.alg),
      .iv_alg_hi_i   ((state_q == ST_INIT) ? alg_hi_q : nxt_q.alg_hi),
      .iv_lanes_i    ((state_q == ST_INIT) ? lanes_q : nxt_q.lanes),
      .iv_w32_i      ((state_q == ST_INIT) ? w32_q : nxt_w32),
      .iv_o          (iv_words)
  );

  // ---------------------------------------------------------------------------------------
  // Parity: the lanes a pass uses are checked in every cycle that reads them. An injection
  // waits for a round cycle, decided from the state register alone so that neither the
  // squeeze unit's request nor the check feeds the flip.
  // ---------------------------------------------------------------------------------------
  assign inj_apply = inj_pend_q && !kill && ((state_q == ST_SHA_RUN) || (state_q == ST_KEC_RUN));

  always_comb begin
    flip = bank_flip;
    if (inj_apply && (inj_lane_q < LANE_IDX_W'(LANES))) begin
      flip[inj_lane_q] = 1'b1;
    end
  end

  // Written from the state register and blk_rdy only: the squeeze unit's capture depends on
  // the check result offered with the state (core_sqz_err_o).
  always_comb begin
    chk_en = '0;
    if (!kill && ((state_q == ST_SHA_RUN) || (state_q == ST_SHA_UPD))) begin
      chk_en = SHA2_LANE_MASK;
    end else if (!kill && keccak_q && ((state_q == ST_PRESENT) || (state_q == ST_KEC_RUN) ||
                                       ((state_q == ST_WAIT) && blk_rdy))) begin
      chk_en = '1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register parity (RAS unit specification, "Parity of the core's registers"). Each group
  // reports the word halves whose data and parity disagree (from registers); they are
  // checked where they are used: the chaining head words at each update step and every word
  // of an offered state, the taken block's words, the precompute registers in each round,
  // the constant register at each use. The check is registered (reg_err_q, one cycle); an
  // offered state's check reaches core_sqz_err_o at once. A half's error ends its job lane
  // (both lanes in 64-bit and Keccak modes; a bank lane error ends both lanes).
  // ---------------------------------------------------------------------------------------
  hce_core_par_inj u_par_inj (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inj_i (ras_core_par_inj_i),
      .hit0_i(par_hit0),
      .hit1_i(par_hit1),
      .arm_o (par_arm),
      .done_o(core_ras_par_done_o)
  );

  assign par_hit0[PAR_GRP_BANK] = bank_hit[0];
  assign par_hit1[PAR_GRP_BANK] = bank_hit[1];
  assign par_hit0[PAR_GRP_CHAIN] = chain_hit[0];
  assign par_hit1[PAR_GRP_CHAIN] = chain_hit[1];
  assign par_hit0[PAR_GRP_BLKBUF] = blk_hit[0];
  assign par_hit1[PAR_GRP_BLKBUF] = blk_hit[1];
  assign par_hit0[PAR_GRP_PRECOMP] = pre_hit[0];
  assign par_hit1[PAR_GRP_PRECOMP] = pre_hit[1];
  assign par_hit0[PAR_GRP_CONST] = const_hit[0];
  assign par_hit1[PAR_GRP_CONST] = const_hit[1];
  // The squeeze unit's capture register is its group CAPTURE.
  assign core_sqz_inj_o = par_arm[PAR_GRP_CAPTURE];
  assign par_hit0[PAR_GRP_CAPTURE] = sqz_core_inj_hit_i[0];
  assign par_hit1[PAR_GRP_CAPTURE] = sqz_core_inj_hit_i[1];

  // Bank lanes: the injection inverts the lane's parity bit in the next round cycle (for
  // PAR_INJ_DATA and PAR_INJ_TWO as for PAR_INJ_CHECK: the lane's parity disagrees with it)
  // of a pass that checks that lane: lane 24, which no SHA-2 pass uses, waits for a Keccak
  // round.
  logic [PAR_WORD_W-1:0] bank_lanes_used;  // lanes the running pass checks
  assign bank_lanes_used = keccak_q ? PAR_WORD_W'(LANES) : PAR_WORD_W'(SHA2_LANES);
  assign bank_apply = ((state_q == ST_SHA_RUN) || (state_q == ST_KEC_RUN)) && !kill;
  assign bank_hit[0] = bank_apply && par_arm[PAR_GRP_BANK].arm0 &&
                       (par_arm[PAR_GRP_BANK].word0 < bank_lanes_used);
  assign bank_hit[1] = bank_apply && par_arm[PAR_GRP_BANK].arm1 &&
                       (par_arm[PAR_GRP_BANK].word1 < bank_lanes_used);

  // The chaining, precompute and constant registers take no flip in an abort or zeroization
  // cycle: a value written then may belong to a lane that ends (its zeroization follows) or
  // to a block start that is discarded, so the injection waits for a later write. The hold
  // comes from the two ports alone (two gates), beside the write enables' register decode.
  assign inj_hold = abort_any || zeroize_i;
  assign chain_arm = par_held(par_arm[PAR_GRP_CHAIN], inj_hold);
  assign pre_arm = par_held(par_arm[PAR_GRP_PRECOMP], inj_hold);
  assign const_arm = par_held(par_arm[PAR_GRP_CONST], inj_hold);

  // Precompute and constant halves that take a pending injection: those whose job lanes use
  // the value written in this cycle. A block start's value is used in round 0 by the halves
  // it loads; a round's precompute by the running halves in the next round (not the last
  // round's); a round's constant likewise, except round N-2's, which the next block start
  // uses, in halves not yet known, and the last Keccak round's and the primed ones, which a
  // following permutation or block start may not use.
  assign pre_inj_half = ctl.sha_start ? load_half :
                        ((ctl.sha_round && (rnd_q != rnd_last)) ? cfg.half_act : '0);
  always_comb begin
    const_inj_half = '0;
    if (ctl.sha_start) begin
      const_inj_half = load_half;
    end else if (ctl.sha_round && ((rnd_q + 1'b1) < rnd_last)) begin
      const_inj_half = cfg.half_act;
    end else if (ctl.kec_round && (rnd_q != RND_W'(KECCAK_ROUNDS - 1))) begin
      const_inj_half = '1;
    end
  end
  always_comb begin
    bank_flip = '0;
    if (bank_hit[0]) begin
      bank_flip[par_arm[PAR_GRP_BANK].word0] = 1'b1;
    end
    if (bank_hit[1]) begin
      bank_flip[par_arm[PAR_GRP_BANK].word1] = 1'b1;
    end
  end

  // Checks of the groups where they are used, and the report (hce_core_par_chk).
  hce_core_par_chk u_par_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .w32_i          (w32_q),
      .keccak_i       (keccak_q),
      .half_act_i     (cfg.half_act),
      .pass_start_i   (cmd_to_cur || promote),
      .join_lanes_i   (jn ? nxt_q.lanes : '0),
      .take_i         (buf_take),
      .take_w32_i     (wr_w32),
      .take_kec_i     (ovl_kec || (ctl.absorb && !ctl.kec_clear)),
      .take_rate_i    (ovl_kec ? nxt_q.rate_lanes : rate_q),
      .chain_upd_i    (ctl.chain_upd),
      .sha_round_i    (ctl.sha_round),
      .const_use_i    (const_adv),
      .offer_lanes_i  (sqz_lanes),
      .offer_keccak_i (core_sqz_keccak_o),
      .offer_in_set_i (off_set_q),
      .sqz_fire_i     (sqz_fire),
      .sqz_taken_i    (sqz_taken),
      .bank_err_i     (par_err),
      .lane_bad_i     (lane_bad),
      .chain_bad_i    (chain_bad),
      .blk_bad_i      (blk_bad),
      .pre_bad_i      (pre_bad),
      .const_bad_i    (const_bad),
      .offer_bad_o    (offer_bad),
      .chain_err_o    (chain_err),
      .reg_err_o      (reg_err_q),
      .err_valid_o    (err_valid_q),
      .par_err_valid_o(core_ras_par_err_valid_o),
      .par_err_o      (core_ras_par_err_o)
  );

  // Bank parity injection: the lane waits for a round cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_pend_q <= 1'b0;
      inj_lane_q <= '0;
    end else if (ras_inj_valid_i) begin
      inj_pend_q <= 1'b1;
      inj_lane_q <= ras_inj_lane_i;
    end else if (inj_apply) begin
      inj_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block buffer and datapath
  // ---------------------------------------------------------------------------------------
  hce_core_buf u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(pad_core_word_valid_i && pad_core_word_ready_o && !word_drop),
      .word_i      (pad_core_word_i),
      .lane_ready_o(core_pad_word_rdy_o),
      .blk_valid_i (blk_core_valid_i && !blk_drop),
      .blk_ready_o (buf_blk_ready),
      .blk_i       (blk_core_i),
      .w32_i       (wr_w32),
      .lane_act_i  (wr_lanes),
      .w32_d_i     (wr_w32_d),
      .lane_act_d_i(wr_lanes_d),
      .drop_d_i    (flush_d),
      .blk_words_i (wr_blk_words),
      .take_i      (buf_take),
      .clear_i     (buf_clear),
      .buf_o       (buf_words),
      .full_o      (buf_full),
      .final_o     (buf_final),
      .empty_o     (buf_empty),
      .inj_i       (par_arm[PAR_GRP_BLKBUF]),
      .inj_hit0_o  (blk_hit[0]),
      .inj_hit1_o  (blk_hit[1]),
      .bad_o       (blk_bad)
  );

  hce_core_set u_set (
      .clk_i    (clk_i),
      .iv_we_i  (set_fill_iv),
      .iv_i     (iv_words),
      .mid_we_i (set_fill_mid),
      .mid_i    (mid_core_i.h),
      .wr_we_i  (set_fill_wr),
      .wr_idx_i (ctx_core_word_i.idx),
      .wr_data_i(ctx_core_word_i.data),
      .ch_we_i  (set_swap),
      .ch_i     (chain),
      .zero_i   (set_zero_q),
      .set_o    (set_words)
  );

  // A zeroization clears the precompute registers too: it reaches them through the half
  // zeroization of both halves, in the cycle the bank and chaining registers are cleared.
  assign dp_zero_half = zero_half_q | {JOB_LANES{zero_q}};

  assign cfg.keccak   = keccak_q;
  assign cfg.half_act = w32_q ? lane_act_q : '1;
  assign cfg.rate     = rate_q;

  hce_core_dp u_dp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctl_i      (ctl),
      .cfg_i      (cfg),
      .w32_rep_i  (w32_rep_q),
      .load_half_i(load_half),
      .zero_half_i(dp_zero_half),
      .set_half_i (set_half),
      .iv_half_i  (iv_half),
      .iv_set_i   (iv_from_set),
      .const_i    (const_q),
      .buf_i      (buf_words),
      .iv_i       (iv_words),
      .set_i      (set_words),
      .wr_idx_i   (st_word.idx),
      .wr_data_i  (st_word.data),
      .flip_i     (flip),
      .chk_en_i   (chk_en),
      .par_err_o  (par_err),
      .lane_bad_o (lane_bad),
      .inj_chain_i(chain_arm),
      .inj_pre_i  (pre_arm),
      .pre_use_i  (pre_inj_half),
      .chain_hit_o(chain_hit),
      .pre_hit_o  (pre_hit),
      .chain_bad_o(chain_bad),
      .pre_bad_o  (pre_bad),
      .bank_o     (bank),
      .chain_o    (chain)
  );

  // ---------------------------------------------------------------------------------------
  // Context save read and status outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    core_ctx_rd_data_o = '0;
    if (keccak_q && (ctx_core_rd_idx_i < LANE_IDX_W'(LANES))) begin
      core_ctx_rd_data_o = bank[ctx_core_rd_idx_i];
    end else if (!keccak_q && (ctx_core_rd_idx_i < LANE_IDX_W'(CHAIN_WORDS))) begin
      core_ctx_rd_data_o = chain[ctx_core_rd_idx_i];
    end
  end

  assign core_ctx_rd_ok_o = (state_q == ST_IDLE) && !off_valid_q;
  assign idle_o           = (state_q == ST_IDLE) && !nxt_valid_q && !off_valid_q && buf_empty &&
                            !zero_q && (zero_half_q == '0);
  assign ras_parity_err_o = err_valid_q;  // a bank or register parity check failed

endmodule

`default_nettype wire
