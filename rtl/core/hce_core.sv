// Unified SHA-2/Keccak hash core: sequencer, pass configuration, constant ROM and datapath.
//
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
// Handshakes: pad_core_cmd, pad_core_word, blk_core, mid_core, ctx_core valid/ready; core_sqz
// valid/ready (core_sqz_taken_i: the halves captured), core_sqz_more_i asking for one more
// permutation, whose round 0 runs in the handshake cycle. abort_i[l] ends job lane l in the
// running, offered and waiting passes (a whole-core pass is lane 0's): its half of the buffer
// empties at once, its half of the bank, chaining and precompute registers is zeroized a
// cycle later; zeroize_i ends everything. Words of an ended lane drop until its next command.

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
    // Final state of a pass to the squeeze unit
    output logic core_sqz_valid_o,  // state presented
    input wire logic core_sqz_ready_i,  // captured this cycle
    input wire logic core_sqz_more_i,  // with ready: permute again
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_taken_i,  // with ready: halves taken
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_lanes_o,  // halves that hold output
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

  typedef enum logic [2:0] {
    ST_IDLE,     // no pass: a waiting command starts one
    ST_INIT,     // initial value or zero state
    ST_LOAD,     // midstate or restore words
    ST_WAIT,     // waiting for a complete block (Keccak: round 0 runs here)
    ST_SHA_RUN,  // SHA-2 rounds
    ST_SHA_UPD,  // last chaining update step (the next block or pass may start in this cycle)
    ST_KEC_RUN,  // Keccak rounds 1..23
    ST_PRESENT   // final state offered to the squeeze unit (Keccak: round 0 of a squeeze
                 // permutation or of the next pass runs here)
  } state_e;

  // Round indices. The chaining update's first three steps run in the last three rounds.
  localparam logic [RND_W-1:0] RND_KEC_LAST = RND_W'(KECCAK_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA256_LAST = RND_W'(SHA256_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA512_LAST = RND_W'(SHA512_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA256_UPD = RND_W'(SHA256_ROUNDS - CHAIN_HALF + 1);
  localparam logic [RND_W-1:0] RND_SHA512_UPD = RND_W'(SHA512_ROUNDS - CHAIN_HALF + 1);
  localparam logic [LANES-1:0] SHA2_LANE_MASK = LANES'((1 << SHA2_LANES) - 1);

  if (SHA512_ROUNDS >= (1 << RND_W)) begin : gen_rnd_check
    $error("hce_core: RND_W is too narrow for the SHA-512 round count");
  end

  state_e state_q;
  state_e state_d;

  // Configuration of the running pass
  core_alg_e alg_q;
  core_alg_e alg_hi_q;
  logic [JOB_LANES-1:0] lanes_q;  // job lanes of the pass
  logic [LANE_IDX_W-1:0] rate_q;
  core_init_e init_q;
  logic keccak_q;
  logic w32_q;
  logic [W32_COPIES-1:0] w32_rep_q;  // copies of w32_q, one per datapath group
  logic w32_d;  // word size of the pass being loaded
  logic [JOB_LANES-1:0] lane_act_q;  // job lanes still running
  logic [JOB_LANES-1:0] lane_act_d;
  logic [JOB_LANES-1:0] blk_fin_q;  // lanes whose current block is their final block
  logic [JOB_LANES-1:0] fin_taken_q;  // lanes whose final block has been taken
  logic [JOB_LANES-1:0] pass_err_q;  // a parity check failed during this pass, per job lane
  // Configuration of the waiting pass (second buffer)
  logic nxt_valid_q;
  logic nxt_valid_d;
  core_cmd_t nxt_q;
  logic [JOB_LANES-1:0] nxt_lanes_d;
  logic nxt_keccak;
  logic nxt_w32;
  // Final SHA-2 state of the previous pass, offered from the chaining registers while the
  // running pass computes
  logic off_valid_q;
  logic off_valid_d;
  logic [JOB_LANES-1:0] off_lanes_q;
  logic [JOB_LANES-1:0] off_lanes_d;
  logic [JOB_LANES-1:0] off_err_q;
  logic [JOB_LANES-1:0] off_err_d;
  // Halves whose initial value (in the second set) still has to enter the chaining registers
  logic [JOB_LANES-1:0] iv_pend_q;
  logic [JOB_LANES-1:0] iv_pend_d;
  logic [JOB_LANES-1:0] off_set_q;  // offered halves whose state is in the second set
  logic [JOB_LANES-1:0] off_set_d;
  logic [JOB_LANES-1:0] set_swap;  // halves moving an offered state into the set
  // Second chaining register set: halves that hold a value, the format it was written for
  logic [JOB_LANES-1:0] set_full_q;
  logic [JOB_LANES-1:0] set_full_d;
  logic set_w32_q;
  logic [JOB_LANES-1:0] set_zero_q;  // clear these halves of the set in this cycle
  logic [JOB_LANES-1:0] set_kill;  // halves of the set that this cycle's abort ends
  logic set_need_cur;  // the running pass waits in ST_INIT or ST_LOAD for its value
  logic set_tgt_ok;  // a pass waits for a value and its halves are free
  logic [JOB_LANES-1:0] set_tgt_halves;  // halves of that pass
  core_init_e set_tgt_init;
  logic set_tgt_w32;
  logic [JOB_LANES-1:0] set_fill_iv;  // halves taking the IV table's words
  logic [JOB_LANES-1:0] set_fill_mid;  // ... the midstate
  logic [JOB_LANES-1:0] set_fill_wr;  // ... one restore word
  logic [JOB_LANES-1:0] set_done;  // halves that become full this cycle
  logic [JOB_LANES-1:0] set_used;  // halves loaded into the chaining registers this cycle
  logic [JOB_LANES-1:0] nxt_halves;  // halves of the waiting pass
  logic nxt_set_rdy;  // the waiting pass's initial value is in the set
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] set_words;
  // Per-lane job boundaries
  logic [JOB_LANES-1:0] cont;  // lanes of the running pass that go on after this block
  logic [JOB_LANES-1:0] fin_lanes;  // lanes whose final block is in the bank
  logic jn_ok;  // the waiting pass is one job lane that may join the running pass
  logic jn_go;  // ... and joins at this block start (datapath decode, registers only)
  logic jn;  // ... and the sequencer takes it (not in an abort cycle)
  logic bnd_go;  // ST_SHA_UPD: the going-on lanes start their next block (registers only)
  logic bnd_take;  // ... and the sequencer takes it
  logic off_set;  // a finished lane's state is offered while the pass goes on
  logic [JOB_LANES-1:0] set_half;  // halves that start from the set in this block start
  logic [JOB_LANES-1:0] iv_half;  // chaining halves loaded in this cycle
  logic iv_from_set;
  logic start_drop;  // the datapath's block start of this cycle is discarded
  logic [JOB_LANES-1:0] blk_lanes;  // its lanes in the buffer's lane terms

  logic [JOB_LANES-1:0] flush_q;  // after an abort: drop the lane's words until its command
  logic [JOB_LANES-1:0] flush_d;
  logic zero_q;  // zeroize the bank and chaining registers in this cycle (zeroization)
  logic [JOB_LANES-1:0] zero_half_q;  // zeroize these halves in this cycle (lane abort)
  logic [RND_W-1:0] rnd_q;  // round index
  logic [RND_W-1:0] rnd_d;
  logic [RND_W-1:0] rnd_inc;  // round index plus one
  logic [RND_W-1:0] rnd_last;  // last SHA-2 round
  logic [RND_W-1:0] rnd_upd;  // first SHA-2 round with a chaining update step
  logic [LANE_W-1:0] const_q;  // constant of the next use (K one round ahead, RC)
  logic const_adv;  // the present constant is used: the stream moves on
  logic const_prime;  // a pass starts through ST_INIT: the stream restarts
  logic prime_keccak;  // function of that pass
  logic prime_w32;
  logic inj_pend_q;  // parity injection waiting for a round cycle
  logic [LANE_IDX_W-1:0] inj_lane_q;

  // Events
  logic cmd_fire;
  logic cmd_to_cur;  // the command starts a pass on the idle core at once
  logic abort_any;
  logic [JOB_LANES-1:0] own_kill;  // aborted halves: lane l's in SHA-224/256, else both
  logic [JOB_LANES-1:0] live_after;  // lanes of the pass that survive this cycle's abort
  logic kill;  // abort of every lane of the running pass, or zeroize: the pass ends
  logic kill_half;  // abort of one lane while the other goes on
  logic [JOB_LANES-1:0] buf_clear;  // halves of the buffer emptied this cycle
  logic word_drop;  // the offered word belongs to an ended lane
  logic in_done;  // every final block of the running pass has been taken
  logic wr_nxt;  // the buffer collects the waiting pass's first block
  logic wr_w32;  // word format of the block being collected
  logic [JOB_LANES-1:0] wr_lanes;  // lanes whose words the buffer takes
  logic [JOB_LANES-1:0] cur_need;  // lanes of the running pass still to send blocks
  logic nxt_collect;  // the buffer takes the waiting pass's lanes
  logic blk_rdy;  // every running lane has a complete block
  logic nxt_rdy;  // the waiting pass's first block is complete
  logic all_fin;  // every running lane ends with the current block
  logic ovl_sha_go;  // the datapath starts the waiting SHA-2 pass in this cycle
  logic ovl_sha;  // ... and the sequencer promotes it (not in an abort cycle)
  logic ovl_kec;  // the waiting Keccak pass starts in this capture cycle
  logic promote;  // the waiting pass becomes the running pass
  logic to_init;  // ... through ST_INIT
  logic pres_fire;  // capture in ST_PRESENT
  logic off_fire;  // capture of the offered previous state
  logic sqz_fire;
  logic [JOB_LANES-1:0] sqz_taken;  // halves captured in this cycle
  logic sqz_repeat;  // the captured Keccak state is permuted again for more output
  logic sha_stall;  // the rounds wait for the capture before the chaining update
  logic st_fire;  // midstate or restore word accepted
  core_state_word_t st_word;
  logic fin_any;  // a lane's final block is the current block
  logic inj_apply;

  dp_ctl_t ctl;
  dp_cfg_t cfg;
  logic [JOB_LANES-1:0] load_half;  // halves loaded by a block start
  logic [JOB_LANES-1:0] buf_take;
  logic [JOB_LANES-1:0] buf_full;
  logic [JOB_LANES-1:0] buf_final;
  logic buf_empty;
  logic buf_word_ready;
  logic buf_blk_ready;
  logic blk_drop;  // the offered block belongs to an ended lane
  logic kec_ld;  // a Keccak restore takes context words into the bank
  logic kec_ld_pend;  // ... is running or about to
  logic ld_set_rdy;  // ST_LOAD: the running pass's value is in the second set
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
  logic [LANES-1:0] lane_bad;
  logic [CHAIN_WORDS-1:0][JOB_LANES-1:0] chain_bad;
  logic [JOB_LANES-1:0] offer_bad;  // halves of the offered state with a bad word
  logic [MAX_RATE_LANES-1:0][JOB_LANES-1:0] blk_bad;
  logic [1:0][JOB_LANES-1:0] pre_bad;
  logic [JOB_LANES-1:0] const_bad;
  logic err_valid_q;
  logic [JOB_LANES-1:0] reg_err_q;  // job lanes a registered check ends
  logic [MAX_RATE_LANES-1:0][LANE_W-1:0] buf_words;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] iv_words;
  logic [LANES-1:0] flip;
  logic [LANES-1:0] chk_en;
  logic par_err;
  logic [LANES-1:0][LANE_W-1:0] bank;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] chain;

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
  assign nxt_keccak = nxt_q.alg == CALG_KECCAK;
  assign nxt_w32 = (nxt_q.alg == CALG_SHA224) || (nxt_q.alg == CALG_SHA256);

  // The waiting pass loses the lanes an abort names (a whole-core pass is lane 0's).
  always_comb begin
    nxt_lanes_d = nxt_q.lanes & ~(nxt_w32 ? abort_i : {JOB_LANES{abort_i[0]}});
    nxt_valid_d = nxt_valid_q && (nxt_lanes_d != '0) && !zeroize_i && !promote && !jn;
    if (cmd_fire && !cmd_to_cur) begin
      nxt_valid_d = 1'b1;
      nxt_lanes_d = pad_core_cmd_i.lanes;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block words. The buffer collects the running pass's blocks; once that pass's final
  // blocks have all been taken it collects the waiting pass's first block, in its format.
  // ---------------------------------------------------------------------------------------
  // A job lane of a waiting SHA-224/256 pass also collects its block beside a running
  // SHA-224/256 pass once that lane has no block left to send in it (per-lane jobs).
  assign cur_need = lane_act_q & ~fin_taken_q;
  assign in_done = (cur_need == '0);
  assign wr_nxt = in_done && nxt_valid_q;
  assign nxt_collect = nxt_valid_q &&
                       (in_done || (w32_q && nxt_w32 && ((nxt_q.lanes & cur_need) == '0)));
  assign wr_w32 = wr_nxt ? nxt_w32 : w32_q;
  assign wr_lanes = cur_need | (nxt_collect ? nxt_q.lanes : '0);
  assign buf_clear = zeroize_i ? '1 : (wr_w32 ? abort_i : {JOB_LANES{abort_i[0]}});
  assign word_drop = flush_q[pad_core_word_i.lane] || abort_i[pad_core_word_i.lane] || zeroize_i;
  assign pad_core_word_ready_o = buf_word_ready || word_drop;
  assign blk_rdy = !in_done && ((buf_full | ~cur_need) == '1);
  assign nxt_rdy = nxt_collect && ((buf_full & nxt_q.lanes) == nxt_q.lanes);
  assign fin_lanes = blk_fin_q & lane_act_q;
  assign cont = lane_act_q & ~blk_fin_q;
  assign fin_any = fin_lanes != '0;
  assign all_fin = (lane_act_q != '0) && (cont == '0);

  // Block loads in one cycle (chain and tree sequencer): dropped like words for an ended lane.
  assign blk_lanes = wr_w32 ? blk_core_i.lanes : 2'b01;
  assign blk_drop = ((blk_lanes & (flush_q | abort_i)) != '0) || zeroize_i;
  assign blk_core_ready_o = buf_blk_ready || blk_drop;
  // The midstate's lane field repeats the pass's lanes (hce_core_chk checks it); the halves
  // written are those of the pass the set serves.
  logic unused_mid_lanes;
  assign unused_mid_lanes = ^mid_core_i.lanes;

  // -----------------------------------------------------------------------------------------
  // Second chaining register set. It serves the oldest pass that needs an initial value there:
  // the running pass in ST_INIT or ST_LOAD (CINIT_MIDSTATE, CINIT_RESTORE), else the waiting
  // SHA-2 pass (any start but CINIT_KEEP). A value is written once its halves are free: not
  // full, not being cleared, not owed to the chaining registers by the running pass (which
  // empties them after the previous capture). The IV table fills it in one cycle, the
  // midstate port in one cycle, restore words one per cycle. A running Keccak restore takes
  // the context words first (they arrive in command order).
  // -----------------------------------------------------------------------------------------
  assign nxt_halves = nxt_w32 ? nxt_q.lanes : '1;
  assign nxt_set_rdy = ((set_full_q & nxt_halves) == nxt_halves) &&
                       ((off_set_q & nxt_halves) == '0) &&
                       ((iv_pend_q & nxt_halves) == '0);
  assign set_need_cur = ((state_q == ST_INIT) || (state_q == ST_LOAD)) && !keccak_q &&
                        ((init_q == CINIT_MIDSTATE) || (init_q == CINIT_RESTORE));
  assign kec_ld = (state_q == ST_LOAD) && keccak_q && (init_q == CINIT_RESTORE) && !kill;
  assign kec_ld_pend = ((state_q == ST_INIT) || (state_q == ST_LOAD)) && keccak_q &&
                       (init_q == CINIT_RESTORE);

  always_comb begin
    if (set_need_cur) begin
      set_tgt_halves = w32_q ? lane_act_q : '1;
      set_tgt_init   = init_q;
      set_tgt_w32    = w32_q;
    end else begin
      set_tgt_halves = nxt_halves;
      set_tgt_init   = nxt_q.init;
      set_tgt_w32    = nxt_w32;
    end
  end

  assign set_tgt_ok = (set_need_cur ||
                       (nxt_valid_q && !nxt_keccak && (nxt_q.init != CINIT_KEEP) && !kec_ld_pend)) &&
                      ((set_tgt_halves & (set_full_q | set_zero_q | iv_pend_q)) == '0) &&
                      !abort_any && !zeroize_i;
  assign set_fill_iv = (set_tgt_ok && !set_need_cur && (set_tgt_init == CINIT_IV)) ?
                       set_tgt_halves : '0;
  assign mid_core_ready_o = set_tgt_ok && (set_tgt_init == CINIT_MIDSTATE);
  assign set_fill_mid = (mid_core_valid_i && mid_core_ready_o) ? set_tgt_halves : '0;
  assign ctx_core_ready_o = kec_ld || (set_tgt_ok && (set_tgt_init == CINIT_RESTORE));
  assign set_fill_wr = (ctx_core_valid_i && ctx_core_ready_o && !kec_ld) ? set_tgt_halves : '0;
  assign set_done = set_fill_iv | set_fill_mid | (ctx_core_word_i.last ? set_fill_wr : '0);
  assign set_kill = zeroize_i ? '1 : (set_w32_q ? abort_i : {JOB_LANES{abort_i[0]}});
  // Emptied when loaded into the chaining registers; a pass that starts through ST_INIT with
  // its IV (or CINIT_KEEP) takes the IV table and drops an IV written for it.
  assign set_used = ((state_q == ST_INIT) && !keccak_q &&
                     ((init_q == CINIT_IV) || (init_q == CINIT_KEEP))) ? '1 :
                    ((ctl.iv_load && iv_from_set) ? iv_half : '0);
  // A half that holds an offered state (off_set_q) stays full until the capture.
  assign set_full_d = ((set_full_q | set_done) & ~(set_used & ~set_swap) & ~set_kill) &
                      ~(off_set_q & ~off_set_d);

  // ---------------------------------------------------------------------------------------
  // Final state: offered in ST_PRESENT, or from the chaining registers while the next SHA-2
  // pass runs. An abort in its cycle withdraws it.
  // ---------------------------------------------------------------------------------------
  assign core_sqz_valid_o = !kill && !kill_half && !abort_any && (core_sqz_lanes_o != '0);
  assign sqz_fire = core_sqz_valid_o && core_sqz_ready_i;
  // The squeeze unit takes the offered SHA-224/256 halves it has room for (core_sqz_taken_i);
  // the state of ST_PRESENT counts as captured once all its halves are taken.
  assign sqz_taken = sqz_fire ? ((w32_q && !keccak_q) ? core_sqz_taken_i : '1) : '0;
  assign off_fire = sqz_fire && off_valid_q;
  assign pres_fire = sqz_fire && (state_q == ST_PRESENT) &&
                     (keccak_q || !w32_q || ((fin_lanes & ~sqz_taken) == '0));
  // A state with a parity error ends the pass even where more output was asked for: the
  // squeeze unit sends no further bytes of it.
  assign sqz_repeat = keccak_q && core_sqz_more_i && (core_sqz_err_o == '0);

  // Overlapped starts of the waiting pass: a SHA-2 pass with the IV and the same word size in
  // the running SHA-2 pass's last chaining-update cycle; a Keccak pass of the same rate in the
  // capture cycle of the running Keccak pass. The SHA-2 start's datapath operation is decoded
  // from registers only (ovl_sha_go), so no port input reaches the round's precompute adders;
  // in an abort cycle the sequencer does not promote the pass (ovl_sha), its block stays in
  // the buffer and it starts later through ST_INIT.
  assign ovl_sha_go = (state_q == ST_SHA_UPD) && all_fin && nxt_rdy && !nxt_keccak &&
                      (nxt_w32 == w32_q) && (nxt_q.init != CINIT_KEEP) && nxt_set_rdy &&
                      !off_valid_q;
  assign ovl_sha = ovl_sha_go && !abort_any && !zeroize_i;
  assign ovl_kec = (state_q == ST_PRESENT) && keccak_q && pres_fire && !sqz_repeat &&
                   nxt_rdy && nxt_keccak && (nxt_q.rate_lanes == rate_q) &&
                   (nxt_q.init == CINIT_IV) && !abort_any && !zeroize_i;
  // Other starts of the waiting pass go through ST_INIT: from the idle core, or at the
  // capture that ends the running pass.
  assign to_init = nxt_valid_q && !abort_any && !zeroize_i && !off_valid_q &&
                   (((state_q == ST_IDLE) && !zero_q && (zero_half_q == '0)) ||
                    ((state_q == ST_PRESENT) && pres_fire && !ovl_kec &&
                     (keccak_q ? !sqz_repeat : ((lane_act_q & ~blk_fin_q) == '0))));
  assign promote = ovl_sha || ovl_kec || to_init;

  // Per-lane jobs: at a block boundary of a running SHA-224/256 pass (ST_SHA_UPD, the going-on
  // lanes' next block complete; or ST_WAIT when it completes) a waiting pass of job lanes that
  // do not go on starts in its halves from the second set, beside the going-on lanes. A lane
  // whose final block ends while another lane goes on is offered from the chaining registers
  // (off_set). Both are decoded from registers for the datapath (bnd_go, jn_go); in an abort or
  // zeroization cycle the sequencer takes no join and no offer, and a block start that it does
  // not take is discarded (the block stays in the buffer, the constant stream does not move).
  assign bnd_go = (state_q == ST_SHA_UPD) && (cont != '0) && blk_rdy;
  assign bnd_take = bnd_go && (!fin_any || (!abort_any && !zeroize_i));
  assign off_set = (state_q == ST_SHA_UPD) && fin_any && (cont != '0) && !abort_any && !zeroize_i;
  // A lane may join in the block start where its previous job ends (or while that job's state
  // is offered): in the next cycle its half of the chaining registers takes the set's value
  // and the set takes the offered state (set_swap), so the rounds never wait for a capture.
  assign jn_ok = w32_q && nxt_valid_q && nxt_w32 && ((nxt_q.lanes & cont) == '0) &&
                 (nxt_q.init != CINIT_KEEP) && nxt_set_rdy && nxt_rdy;
  assign jn_go = jn_ok && (bnd_go || ((state_q == ST_WAIT) && !keccak_q && blk_rdy));
  assign jn = jn_go && !abort_any && !zeroize_i && ((state_q != ST_SHA_UPD) || bnd_take);
  assign start_drop = (state_q == ST_SHA_UPD) && ctl.sha_start && !ovl_sha && !bnd_take;

  // The rounds wait before their first chaining-update step while an initial value is owed
  // to the chaining registers. It enters in round 0 (an offered state in those halves moves
  // into the set at the same time), so this is a guard; an offered half of a lane that no
  // longer runs needs no stall, as the chaining update moves only the running halves.
  assign sha_stall = (iv_pend_q != '0) && (rnd_q >= rnd_upd);

  assign st_word = ctx_core_word_i;
  assign st_fire = ctx_core_valid_i && ctx_core_ready_o && kec_ld;
  assign ld_set_rdy = ((set_full_q & set_tgt_halves) == set_tgt_halves) && set_need_cur;

  // ---------------------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    if (kill) begin
      state_d = ST_IDLE;
    end else if (to_init || cmd_to_cur) begin
      state_d = ST_INIT;
    end else begin
      unique case (state_q)
        ST_IDLE: ;
        // Initial value or zero state; midstate and restore words follow.
        ST_INIT: begin
          state_d = ((init_q == CINIT_MIDSTATE) || (init_q == CINIT_RESTORE)) ? ST_LOAD : ST_WAIT;
        end
        // Keccak restore lanes until the last; SHA-2 waits for the second set.
        ST_LOAD: begin
          if (keccak_q ? (st_fire && st_word.last) : ld_set_rdy) begin
            state_d = ST_WAIT;
          end
        end
        // A complete block starts the rounds (Keccak: round 0 runs in this cycle).
        ST_WAIT: begin
          if (blk_rdy) begin
            state_d = keccak_q ? ST_KEC_RUN : ST_SHA_RUN;
          end
        end
        ST_SHA_RUN: begin
          if ((rnd_q == rnd_last) && !sha_stall) begin
            state_d = ST_SHA_UPD;
          end
        end
        // Last chaining step; the next block, or the next pass, starts in the same cycle.
        ST_SHA_UPD: begin
          if (ovl_sha || bnd_take) begin
            state_d = ST_SHA_RUN;
          end else if (off_set || !fin_any) begin
            state_d = ST_WAIT;
          end else begin
            state_d = ST_PRESENT;
          end
        end
        ST_KEC_RUN: begin
          if (rnd_q == RND_KEC_LAST) begin
            state_d = blk_fin_q[0] ? ST_PRESENT : ST_WAIT;
          end
        end
        // Final state offered; a squeeze permutation, the other dual lane or the next Keccak
        // pass may follow. A lane abort can leave no finished lane to offer.
        ST_PRESENT: begin
          if (ovl_kec || (pres_fire && keccak_q && sqz_repeat)) begin
            state_d = ST_KEC_RUN;
          end else if (pres_fire || (!keccak_q && (fin_lanes == '0))) begin
            state_d = (lane_act_d == '0) ? ST_IDLE : ST_WAIT;
          end
        end
        default: state_d = ST_IDLE;
      endcase
    end
  end

  // Job lanes of the running pass; a lane leaves after its output is taken or at its abort.
  always_comb begin
    lane_act_d = lane_act_q;
    if (kill) begin
      lane_act_d = '0;
    end else if (kill_half) begin
      lane_act_d = live_after;
    end else if (promote) begin
      lane_act_d = nxt_q.lanes;
    end else if (off_set || jn) begin
      lane_act_d = cont | (jn ? nxt_q.lanes : '0);
    end else if (cmd_to_cur) begin
      lane_act_d = pad_core_cmd_i.lanes;
    end else if (pres_fire && keccak_q) begin
      lane_act_d = sqz_repeat ? lane_act_q : '0;
    end else if (sqz_fire && (state_q == ST_PRESENT) && !keccak_q) begin
      lane_act_d = w32_q ? (lane_act_q & ~(fin_lanes & sqz_taken)) : '0;
    end
  end

  // Offered previous state: from an overlapped SHA-2 start to its capture; an abort of its
  // lane withdraws that half.
  always_comb begin
    off_lanes_d = off_lanes_q & ~own_kill & ~(off_fire ? sqz_taken : '0);
    off_valid_d = off_valid_q && (off_lanes_d != '0) && !zeroize_i;
    off_err_d   = off_err_q | (reg_err_q & off_lanes_q);
    iv_pend_d   = kill ? '0 : (iv_pend_q & ~own_kill & ~(ctl.iv_load ? iv_half : '0));
    if (ovl_sha) begin
      off_valid_d = 1'b1;
      off_lanes_d = w32_q ? lane_act_q : '1;
      off_err_d   = pass_err_q | {JOB_LANES{par_err}} | reg_err_q;
      iv_pend_d   = nxt_halves;
    end else if (off_set) begin
      off_valid_d = 1'b1;
      off_lanes_d = fin_lanes;
      off_err_d   = pass_err_q | {JOB_LANES{par_err}} | reg_err_q;
    end
    if (jn) begin
      iv_pend_d = iv_pend_d | nxt_q.lanes;
    end
  end

  // Round counter: SHA-2 rounds 0..N-1 from a block start; Keccak rounds 0..23 (an
  // overlapped Keccak start runs its round 0 in the promotion cycle).
  assign rnd_inc = rnd_q + 1'b1;

  always_comb begin
    rnd_d = rnd_q;
    if (kill || to_init || cmd_to_cur || ctl.sha_start) begin
      rnd_d = '0;
    end else if (ctl.sha_round) begin
      rnd_d = rnd_inc;
    end else if (ctl.kec_round) begin
      rnd_d = (rnd_q == RND_KEC_LAST) ? '0 : rnd_inc;
    end
  end

  assign rnd_last = w32_q ? RND_SHA256_LAST : RND_SHA512_LAST;
  assign rnd_upd  = w32_q ? RND_SHA256_UPD : RND_SHA512_UPD;

  // ---------------------------------------------------------------------------------------
  // Datapath operations of this cycle (one-hot per register group, see hce_core_chk). They
  // are decoded from the state register and registered flags; abort_i and zeroize_i reach
  // the sequencer and the handshakes at once, but the datapath through zero_q and
  // zero_half_q a cycle later, so that no port input starts a path through the round logic.
  // The squeeze unit's capture handshake selects the round of a squeeze permutation or of
  // the next Keccak pass in ST_PRESENT, as before.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    ctl = '0;
    unique case (state_q)
      // Zeroization, in the idle state that it entered.
      ST_IDLE: begin
        ctl.zero_bank  = zero_q;
        ctl.zero_chain = zero_q;
      end
      ST_INIT: begin
        ctl.zero_bank = keccak_q && (init_q == CINIT_IV);
        ctl.iv_load   = !keccak_q && (init_q == CINIT_IV);
      end
      ST_LOAD: begin
        ctl.state_wr = st_fire;
        ctl.iv_load  = !keccak_q && ld_set_rdy;
      end
      ST_WAIT: begin
        ctl.sha_start = !keccak_q && blk_rdy;
        ctl.kec_round = keccak_q && blk_rdy;
        ctl.absorb    = keccak_q && blk_rdy;
      end
      // A pass started in overlap loads its IV into the chaining registers once the previous
      // state has been captured; until then its rounds stop before the chaining update.
      ST_SHA_RUN: begin
        ctl.sha_round = !sha_stall;
        ctl.chain_upd = !sha_stall && (rnd_q >= rnd_upd);
        ctl.iv_load   = iv_half != '0;
      end
      ST_SHA_UPD: begin
        ctl.chain_upd  = 1'b1;
        ctl.sha_start  = ovl_sha_go || bnd_go;
        ctl.start_next = bnd_go;
      end
      ST_KEC_RUN: begin
        ctl.kec_round = 1'b1;
      end
      // The squeeze permutation's round 0 runs on every request for more output; a parity
      // error ends the pass in the sequencer, and that round's result is never read. The next
      // Keccak pass's round 0 runs on its first block alone.
      ST_PRESENT: begin
        ctl.kec_round = keccak_q && pres_fire && (core_sqz_more_i || ovl_kec);
        ctl.absorb    = ovl_kec;
        ctl.kec_clear = ovl_kec;
      end
      default: ;
    endcase
  end

  // Blocks taken by the sequencer's starts; halves a start loads, and the halves that start
  // from the second set (the datapath's decode, from registers).
  always_comb begin
    if (ovl_sha || ovl_kec) begin
      buf_take = nxt_q.lanes;
    end else if (bnd_take) begin
      buf_take = cont | (jn ? nxt_q.lanes : '0);
    end else if ((state_q == ST_WAIT) && ctl.sha_start) begin
      buf_take = lane_act_q | (jn ? nxt_q.lanes : '0);
    end else if (ctl.absorb && !ctl.kec_clear) begin
      buf_take = lane_act_q;
    end else begin
      buf_take = '0;
    end
  end

  assign set_half = ovl_sha_go ? nxt_halves : (jn_go ? nxt_q.lanes : '0);
  assign load_half = ovl_sha_go ? nxt_halves : (w32_q ? (cont | (jn_go ? nxt_q.lanes : '0)) : '1);

  // Chaining register loads: the IV table in ST_INIT, else the second set (ST_LOAD, and the
  // halves owed after a start from the set, once no state is offered from them).
  assign iv_from_set = state_q != ST_INIT;
  // Halves whose offered state moves into the set while the set's value enters the chaining
  // registers (both register to register, in one cycle).
  // A half captured in this very cycle needs no move.
  assign set_swap = ((state_q == ST_SHA_RUN) && off_valid_q) ?
                    (iv_pend_q & off_lanes_q & ~off_set_q & ~sqz_taken) : '0;
  assign off_set_d = (off_set_q | set_swap) & off_lanes_d & {JOB_LANES{off_valid_d}};
  always_comb begin
    if (state_q == ST_SHA_RUN) begin
      iv_half = iv_pend_q;
    end else if (state_q == ST_LOAD) begin
      iv_half = set_tgt_halves;
    end else begin
      iv_half = '1;
    end
  end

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
      .inj_i         (par_arm[PAR_GRP_CONST]),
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
  // PAR_INJ_DATA and PAR_INJ_TWO as for PAR_INJ_CHECK: the lane's parity disagrees with it).
  assign bank_apply = ((state_q == ST_SHA_RUN) || (state_q == ST_KEC_RUN)) && !kill;
  assign bank_hit[0] = bank_apply && par_arm[PAR_GRP_BANK].arm0 &&
                       (par_arm[PAR_GRP_BANK].word0 < PAR_WORD_W'(LANES));
  assign bank_hit[1] = bank_apply && par_arm[PAR_GRP_BANK].arm1 &&
                       (par_arm[PAR_GRP_BANK].word1 < PAR_WORD_W'(LANES));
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
      .offer_lanes_i  (core_sqz_lanes_o),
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
      .reg_err_o      (reg_err_q),
      .err_valid_o    (err_valid_q),
      .par_err_valid_o(core_ras_par_err_valid_o),
      .par_err_o      (core_ras_par_err_o)
  );

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      lane_act_q  <= '0;
      rnd_q       <= '0;
      nxt_valid_q <= 1'b0;
      off_valid_q <= 1'b0;
      off_lanes_q <= '0;
      iv_pend_q   <= '0;
      off_set_q   <= '0;
      set_full_q  <= '0;
      set_w32_q   <= 1'b0;
      set_zero_q  <= '0;
    end else begin
      state_q     <= state_d;
      lane_act_q  <= lane_act_d;
      rnd_q       <= rnd_d;
      nxt_valid_q <= nxt_valid_d;
      off_valid_q <= off_valid_d;
      off_lanes_q <= off_lanes_d;
      iv_pend_q   <= iv_pend_d;
      off_set_q   <= off_set_d;
      set_full_q  <= set_full_d;
      set_zero_q  <= set_kill;
      if ((set_fill_iv | set_fill_mid | set_fill_wr) != '0) begin
        set_w32_q <= set_tgt_w32;
      end
    end
  end

  // Waiting pass: the command, with the lanes left by aborts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_q <= '0;
    end else begin
      if (cmd_fire && !cmd_to_cur) begin
        nxt_q <= pad_core_cmd_i;
      end
      nxt_q.lanes <= nxt_lanes_d;
    end
  end

  // Running pass: from the command on an idle core or from the waiting pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alg_q    <= CALG_SHA256;
      alg_hi_q <= CALG_SHA256;
      lanes_q  <= 2'b01;
      rate_q   <= '0;
      init_q   <= CINIT_IV;
      keccak_q <= 1'b0;
      w32_q    <= 1'b0;
    end else if (cmd_to_cur) begin
      alg_q    <= pad_core_cmd_i.alg;
      alg_hi_q <= pad_core_cmd_i.alg_hi;
      lanes_q  <= pad_core_cmd_i.lanes;
      rate_q   <= pad_core_cmd_i.rate_lanes;
      init_q   <= pad_core_cmd_i.init;
      keccak_q <= (pad_core_cmd_i.alg == CALG_KECCAK);
      w32_q    <= (pad_core_cmd_i.alg == CALG_SHA224) || (pad_core_cmd_i.alg == CALG_SHA256);
    end else if (promote) begin
      alg_q    <= nxt_q.alg;
      alg_hi_q <= nxt_q.alg_hi;
      lanes_q  <= nxt_q.lanes;
      rate_q   <= nxt_q.rate_lanes;
      init_q   <= nxt_q.init;
      keccak_q <= nxt_keccak;
      w32_q    <= nxt_w32;
    end else if (jn) begin
      // A job lane joins: its function; the pass's word size and format are unchanged.
      lanes_q <= lanes_q | nxt_q.lanes;
      if (nxt_q.lanes[0]) begin
        alg_q <= nxt_q.alg;
      end
      if (nxt_q.lanes[1]) begin
        alg_hi_q <= nxt_q.alg_hi;
      end
    end
  end

  // Copies of the word-size flag for the datapath: the carry split and the 32-bit rotations
  // reach every adder and Sigma function of the round, the schedule and the chaining update;
  // each group has its own register, kept apart in synthesis (keep), so that no one register
  // drives a buffer tree into the round's critical path.
  assign w32_d = cmd_to_cur ? ((pad_core_cmd_i.alg == CALG_SHA224) ||
                               (pad_core_cmd_i.alg == CALG_SHA256)) : nxt_w32;

  for (genvar k = 0; k < W32_COPIES; k++) begin : gen_w32_rep
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w32_rep_q[k] <= 1'b0;
      end else if (cmd_to_cur || promote) begin
        w32_rep_q[k] <= w32_d;
      end
    end
  end : gen_w32_rep

  // Final blocks: of the block in the bank (blk_fin_q) and taken so far (fin_taken_q).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_fin_q   <= '0;
      fin_taken_q <= '0;
    end else if (kill || cmd_to_cur || (promote && (buf_take == '0))) begin
      blk_fin_q   <= '0;
      fin_taken_q <= '0;
    end else if (promote) begin
      blk_fin_q   <= buf_final & buf_take;
      fin_taken_q <= buf_final & buf_take;
    end else if (buf_take != '0) begin
      blk_fin_q   <= buf_final & buf_take;
      fin_taken_q <= (fin_taken_q & ~(jn ? nxt_q.lanes : '0)) | (buf_final & buf_take);
    end
  end

  // A parity error in the cycle of an overlapped start belongs to the previous pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_err_q <= '0;
      off_err_q  <= '0;
    end else begin
      if (kill || cmd_to_cur || promote) begin
        pass_err_q <= '0;
      end else begin
        pass_err_q <= (pass_err_q | {JOB_LANES{par_err}} | reg_err_q) & ~(jn ? nxt_q.lanes : '0);
      end
      off_err_q <= off_err_d;
    end
  end

  // Lanes whose words are dropped: from their abort to the next command with that lane.
  always_comb begin
    flush_d = flush_q | abort_i;
    if (zeroize_i) begin
      flush_d = '1;
    end else if (cmd_fire) begin
      flush_d = flush_d & ~pad_core_cmd_i.lanes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= '0;
      zero_q      <= 1'b0;
      zero_half_q <= '0;
    end else begin
      flush_q     <= flush_d;
      zero_q      <= zeroize_i;
      zero_half_q <= own_kill | (off_valid_q ? abort_i : '0);
    end
  end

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
      .word_valid_i(pad_core_word_valid_i && !word_drop),
      .word_ready_o(buf_word_ready),
      .word_i      (pad_core_word_i),
      .blk_valid_i (blk_core_valid_i && !blk_drop),
      .blk_ready_o (buf_blk_ready),
      .blk_i       (blk_core_i),
      .w32_i       (wr_w32),
      .lane_act_i  (wr_lanes),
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
      .zero_half_i(zero_half_q),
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
      .inj_chain_i(par_arm[PAR_GRP_CHAIN]),
      .inj_pre_i  (par_arm[PAR_GRP_PRECOMP]),
      .pre_live_i (ctl.sha_start || (ctl.sha_round && (rnd_q != rnd_last))),
      .chain_hit_o(chain_hit),
      .pre_hit_o  (pre_hit),
      .chain_bad_o(chain_bad),
      .pre_bad_o  (pre_bad),
      .bank_o     (bank),
      .chain_o    (chain)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    core_sqz_state_o = '0;
    if (keccak_q && !off_valid_q) begin
      for (int unsigned i = 0; i < MAX_RATE_LANES; i++) begin
        core_sqz_state_o[i] = bank[i];
      end
    end else begin
      for (int unsigned i = 0; i < CHAIN_WORDS; i++) begin
        for (int unsigned h = 0; h < JOB_LANES; h++) begin
          core_sqz_state_o[i][h*HALF_W+:HALF_W] = off_set_q[h] ? set_words[i][h*HALF_W+:HALF_W] :
                                                              chain[i][h*HALF_W+:HALF_W];
        end
      end
    end
  end

  // Offered halves: a previous state in the chaining registers and, in ST_PRESENT, the final
  // lanes of the running pass (SHA-224/256 halves together, the squeeze unit takes the halves
  // it has room for).
  always_comb begin
    if ((state_q == ST_PRESENT) && keccak_q) begin
      core_sqz_lanes_o = '1;
    end else if (!w32_q) begin
      core_sqz_lanes_o = (off_valid_q || (state_q == ST_PRESENT)) ? '1 : '0;
    end else begin
      core_sqz_lanes_o = (off_valid_q ? off_lanes_q : '0) |
                         ((state_q == ST_PRESENT) ? fin_lanes : '0);
    end
  end

  assign core_sqz_w32_o    = w32_q;
  assign core_sqz_keccak_o = keccak_q && !off_valid_q;
  assign core_sqz_rate_o   = rate_q;
  for (genvar h = 0; h < JOB_LANES; h++) begin : gen_sqz_err
    assign core_sqz_err_o[h] = offer_bad[h] | ((off_valid_q && off_lanes_q[h]) ? off_err_q[h] :
                                               (pass_err_q[h] | par_err | reg_err_q[h]));
  end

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
