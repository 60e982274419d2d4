// Checker of the unified hash core's ports: framing unit and sequencer to core, core to squeeze.
//
// Function: valid/ready rules (hce_hs_chk) on the command, word, block, midstate and restore ports;
// commands well formed (Keccak rate 9, 13, 17, 18 or 21 lanes, a lane mask not empty, lane 1 only
// with SHA-224/256 in both halves); per job lane, block words and block loads only after a pass
// command with that lane, the word ready equal to the offered word's lane ready, each lane ready
// (a register) exactly the buffer's room for that lane in its cycle or a lane whose words drop,
// and a word taken with its lane ready stored unless its lane ends or has ended, block framing
// (blk_last exactly on word 8 of a SHA-224/256 lane block, word 16 of a SHA-384/512 block, word
// rate_lanes of a Keccak block, msg_last only with blk_last, a block load only at a block
// boundary), lane 1 only in a SHA-224/256 pass; each job lane's final state held and stable until
// taken (an abort or zeroization may withdraw it), lane 1 only for a SHA-224/256 half; a parity
// error only after an injection, and a state first offered after a failed chaining check of its
// lane flagged bad. Written from the port comments and the core specification, not
// from the core's internals: a lane's words belong to its oldest accepted command whose final block
// has not been sent; abort_i[l] ends lane l's passes (a whole-core pass is lane 0's). From the pass
// registers: the waiting configuration written only while empty, the running one only on an idle
// core, promotion only from the waiting one; an offered previous state never in a running half
// unless its initial value is owed; the rounds stop only while a value is owed; the second set read
// only where full, written only where empty; a join only of lanes that do not run. Covers of
// overlaps, joins, loads, lane aborts. Input-only; bound by dv/assert/hce_core_bind.sv. Latency,
// handshakes: none.

`default_nettype none

module hce_core_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Pass commands and block words from the framing unit
    input wire logic cmd_valid_i,
    input wire logic cmd_ready_i,
    input wire hce_pkg::core_cmd_t cmd_i,
    input wire logic word_valid_i,
    input wire logic word_ready_i,
    input wire hce_pkg::blk_word_t word_i,
    input wire logic [1:0] word_rdy_i,  // a word of lane l is taken now (register)
    input wire logic [1:0] word_room_i,  // buffer halves with room for a word (internal)
    input wire logic word_store_i,  // the buffer stores the offered word (internal)
    // Final state to the squeeze unit
    input wire logic [1:0] sqz_valid_i,  // per job lane
    input wire logic [1:0] sqz_ready_i,  // per job lane
    input wire logic sqz_more_i,
    input wire logic sqz_w32_i,
    input wire logic sqz_keccak_i,
    input wire logic [1:0] sqz_err_i,  // parity error of the offered state, per job lane
    input wire logic [hce_pkg::LANE_IDX_W-1:0] sqz_rate_i,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] sqz_state_i,
    // Midstate and block loads, context restore words
    input wire logic mid_valid_i,
    input wire logic mid_ready_i,
    input wire hce_pkg::core_mid_t mid_i,
    input wire logic blk_valid_i,
    input wire logic blk_ready_i,
    input wire hce_pkg::core_blk_t blk_i,
    input wire logic ctx_valid_i,
    input wire logic ctx_ready_i,
    input wire hce_core_pkg::core_state_word_t ctx_word_i,
    // Control and RAS
    input wire logic [1:0] abort_i,
    input wire logic zeroize_i,
    input wire logic idle_i,
    input wire logic ras_inj_valid_i,
    input wire hce_pkg::par_inj_t par_inj_i,  // register parity injection command
    input wire logic ras_parity_err_i,
    // Pass registers of the core (internal signals, bound by name)
    input wire logic cur_load_i,  // the command loads the running pass (idle core)
    input wire logic promote_i,  // the waiting pass becomes the running pass
    input wire logic ovl_sha_i,  // overlapped SHA-2 start
    input wire logic ovl_kec_i,  // overlapped Keccak start
    input wire logic nxt_valid_i,  // the waiting configuration holds a pass
    input wire logic [1:0] nxt_lanes_i,  // its lanes
    input wire logic off_valid_i,  // a previous SHA-2 state is offered
    input wire logic [1:0] off_lanes_i,  // ... its halves
    input wire logic [1:0] iv_pend_i,  // halves whose initial value is owed to the chaining regs
    input wire logic [1:0] set_full_i,  // second chaining set halves that hold a value
    input wire logic [1:0] off_set_i,  // ... an offered state
    input wire logic [1:0] set_fill_i,  // ... written in this cycle (a whole value)
    input wire logic [1:0] set_take_i,  // ... read by this cycle's block start
    input wire logic join_i,  // a job lane joins the running pass
    input wire logic [1:0] fin_lanes_i,  // running lanes whose final block is in the bank
    input wire logic stall_i,  // the SHA-2 rounds stop
    input wire logic run_keccak_i,  // the running pass is Keccak
    input wire logic run_w32_i,  // the running pass is SHA-224/256
    input wire logic [1:0] run_lanes_i,  // job lanes still running
    input wire logic run_idle_i,  // no pass runs (sequencer idle)
    input wire logic kill_half_i,  // a lane abort leaves the other lane running
    // Chaining loads and register parity injection (internal signals, bound by name)
    input wire logic iv_load_i,  // the chaining registers load an initial value
    input wire logic [1:0] iv_half_i,  // ... into these halves
    input wire logic chain_upd_i,  // a chaining update step (running halves)
    input wire logic [hce_core_pkg::PAR_GROUPS-1:0] par_hit_i,  // a group applies a flip now
    input wire logic [1:0] zero_half_i,  // these halves are zeroized now (lane abort)
    input wire logic [1:0] buf_clear_i,  // these halves of the block buffer are cleared now
    // Chaining word halves whose data and parity disagree (internal signal, bound by name)
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][1:0] chain_bad_i,
    // Datapath registers after a zeroization (internal signals, bound by name)
    input wire logic zero_i,  // the bank, chaining and precompute registers are cleared now
    input wire logic [hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] bank_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] chain_i,
    input wire logic [hce_pkg::LANE_W-1:0] pre_i,  // h + K + W
    input wire logic [hce_pkg::LANE_W-1:0] dpre_i  // d + h + K + W
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  import hce_pkg::*;

  localparam int unsigned CntW = 5;  // words of a block, up to 21

  // One accepted pass command, as the checker keeps it.
  typedef struct packed {
    logic                  keccak;  // Keccak pass
    logic                  w32;     // SHA-224/256 pass (eight words a lane block)
    logic [1:0]            lanes;   // job lanes of the pass
    logic [LANE_IDX_W-1:0] rate;    // Keccak rate in lanes
  } pass_t;

  localparam int unsigned Depth = 4;  // pass commands the checker can hold per lane
  localparam int unsigned PtrW = 2;

  // The words of job lane l belong to the oldest accepted command with lane l whose final
  // block of that lane has not been sent (per-lane jobs: the two lanes' passes are independent;
  // a whole-core pass is lane 0's). abort_i[l] ends every pass of lane l, running or waiting;
  // a zeroization ends every pass.
  logic kill;  // any abort bit or a zeroization (handshake rules exempt)
  logic [1:0] lane_kill;  // lanes whose passes end in this cycle
  logic [1:0] ab_seen_q;  // lanes aborted since their last pass command: their words drop
  logic word_chk;  // the accepted word is subject to the pass rules
  logic cmd_fire;
  logic cmd_blk;  // an accepted command whose pass takes blocks
  logic word_fire;
  logic blk_fire;
  logic sqz_fire;
  pass_t cmd_pass;
  pass_t pass_q[2][Depth];  // per lane: accepted commands whose lane has not ended
  logic [1:0][PtrW-1:0] wr_ptr_q;
  logic [1:0][PtrW-1:0] rd_ptr_q;
  logic [1:0][PtrW:0] count_q;
  logic [1:0] cur_v;  // lane l has a pass whose words flow (or are due)
  pass_t [1:0] cur;
  logic [1:0] lane_end;  // lane l's final block is sent in this cycle
  logic word_lane;
  logic [1:0][CntW-1:0] word_cnt_q;  // words of the block in progress, per lane
  logic [CntW-1:0] words_per_blk;
  logic [1:0] blk_lanes;  // lanes of a whole block load
  logic inj_seen_q;

  assign kill      = (abort_i != '0) || zeroize_i;
  assign lane_kill = zeroize_i ? 2'b11 : abort_i;
  assign cmd_fire  = cmd_valid_i && cmd_ready_i;
  // A pass with no block (noblk) has no words: it never enters the word-framing queue.
  assign cmd_blk   = cmd_fire && !cmd_i.noblk;
  assign word_fire = word_valid_i && word_ready_i;
  assign blk_fire  = blk_valid_i && blk_ready_i;
  assign sqz_fire  = (sqz_valid_i & sqz_ready_i) != '0;
  assign word_lane = word_i.lane;
  assign blk_lanes = blk_i.lanes & ~ab_seen_q & ~lane_kill;
  for (genvar l = 0; l < 2; l++) begin : gen_cur
    assign cur_v[l] = count_q[l] != '0;
    assign cur[l]   = pass_q[l][rd_ptr_q[l]];
  end
  // Words of a lane aborted since its last command may still be offered (left in the framing
  // unit's buffer) and are dropped by the core: the pass rules skip them, and the words of a
  // lane in its abort cycle.
  assign word_chk = word_fire && !lane_kill[word_i.lane] && !ab_seen_q[word_i.lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_seen_q <= '0;
    end else begin
      ab_seen_q <= (ab_seen_q & ~(cmd_fire ? cmd_i.lanes : 2'b00)) | lane_kill;
    end
  end

  always_comb begin
    cmd_pass.keccak = cmd_i.alg == CALG_KECCAK;
    cmd_pass.w32    = cmd_i.alg inside {CALG_SHA224, CALG_SHA256};
    cmd_pass.lanes  = cmd_i.lanes;
    cmd_pass.rate   = cmd_i.rate_lanes;
  end

  always_comb begin
    if (cur[word_lane].keccak) begin
      words_per_blk = CntW'(cur[word_lane].rate);
    end else if (cur[word_lane].w32) begin
      words_per_blk = CntW'(8);
    end else begin
      words_per_blk = CntW'(16);
    end
  end

  // A lane's pass ends with its final block (a word with msg_last, or a block load).
  always_comb begin
    lane_end = '0;
    if (word_chk && cur_v[word_lane] && word_i.blk_last && word_i.msg_last) begin
      lane_end[word_lane] = 1'b1;
    end
    if (blk_fire) begin
      lane_end = lane_end | (blk_lanes & blk_i.msg_last & cur_v);
    end
  end

  for (genvar l = 0; l < 2; l++) begin : gen_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[l] <= '0;
        rd_ptr_q[l] <= '0;
        count_q[l]  <= '0;
      end else if (lane_kill[l]) begin
        wr_ptr_q[l] <= '0;
        rd_ptr_q[l] <= '0;
        count_q[l]  <= '0;
      end else begin
        if (cmd_blk && cmd_i.lanes[l]) begin
          wr_ptr_q[l] <= wr_ptr_q[l] + 1'b1;
        end
        if (lane_end[l]) begin
          rd_ptr_q[l] <= rd_ptr_q[l] + 1'b1;
        end
        count_q[l] <= count_q[l] + (PtrW + 1)'(cmd_blk && cmd_i.lanes[l]) -
                      (PtrW + 1)'(lane_end[l]);
      end
    end

    // Payload registers of the command queue (no reset: read only while counted).
    always_ff @(posedge clk_i) begin
      if (cmd_blk && cmd_i.lanes[l]) begin
        pass_q[l][wr_ptr_q[l]] <= cmd_pass;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_cnt_q[l] <= '0;
      end else if (lane_kill[l]) begin
        word_cnt_q[l] <= '0;
      end else if (word_chk && (word_lane == l[0])) begin
        word_cnt_q[l] <= word_i.blk_last ? '0 : word_cnt_q[l] + 1'b1;
      end
    end
  end : gen_queue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_seen_q <= 1'b0;
    end else if (ras_inj_valid_i || par_inj_i.armed) begin
      inj_seen_q <= 1'b1;
    end
  end

  // Valid/ready rules on the input ports. An abort or zeroization flushes the framing unit (and
  // the chain sequencer) in its own cycle, so a command, word or midstate offered then may be
  // withdrawn: the rules skip it.
  logic hs_rst_n;
  assign hs_rst_n = rst_ni && !kill;

  hce_hs_chk #(
      .Width($bits(core_cmd_t))
  ) u_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(cmd_valid_i),
      .ready_i(cmd_ready_i),
      .data_i (cmd_i)
  );

  hce_hs_chk #(
      .Width($bits(blk_word_t))
  ) u_word_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(word_valid_i),
      .ready_i(word_ready_i),
      .data_i (word_i)
  );

  hce_hs_chk #(
      .Width($bits(core_mid_t))
  ) u_mid_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(mid_valid_i),
      .ready_i(mid_ready_i),
      .data_i (mid_i)
  );

  hce_hs_chk #(
      .Width($bits(core_blk_t))
  ) u_blk_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(blk_valid_i),
      .ready_i(blk_ready_i),
      .data_i (blk_i)
  );

  hce_hs_chk #(
      .Width($bits(hce_core_pkg::core_state_word_t))
  ) u_ctx_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(ctx_valid_i),
      .ready_i(ctx_ready_i),
      .data_i (ctx_word_i)
  );

  // Pass commands.
  a_cmd_rate :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cmd_valid_i && cmd_i.alg == CALG_KECCAK |->
      cmd_i.rate_lanes inside {5'd9, 5'd13, 5'd17, 5'd18, 5'd21})
  else $error("Keccak pass command with a rate of %0d lanes", cmd_i.rate_lanes);

  a_cmd_dual_alg :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cmd_valid_i && cmd_i.lanes[1] |->
      cmd_i.alg inside {CALG_SHA224, CALG_SHA256} && cmd_i.alg_hi inside {CALG_SHA224, CALG_SHA256})
  else $error("pass command with lane 1 and algorithms %0d and %0d", cmd_i.alg, cmd_i.alg_hi);

  a_cmd_lanes :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_valid_i |-> cmd_i.lanes != 2'b00)
  else $error("pass command with no job lane");

  a_cmd_queue_room :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cmd_blk && !kill |->
      (!cmd_i.lanes[0] || count_q[0] < (PtrW + 1)'(Depth) || lane_end[0]) &&
      (!cmd_i.lanes[1] || count_q[1] < (PtrW + 1)'(Depth) || lane_end[1]))
  else $error("more than %0d pass commands of a lane accepted ahead of their words", Depth);

  // Block framing.
  a_word_in_pass :
  assert property (@(posedge clk_i) disable iff (chk_off) word_chk |-> cur_v[word_lane])
  else $error("block word of lane %0d accepted with no pass command before it", word_lane);

  a_word_lane_format :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_chk && cur_v[word_lane] && word_lane |-> cur[1].w32)
  else $error("block word of lane 1 for a whole-core pass");

  a_blk_in_pass :
  assert property (@(posedge clk_i) disable iff (chk_off)
      blk_fire |-> ((blk_lanes & ~cur_v) == '0) &&
                   (!blk_lanes[0] || word_cnt_q[0] == '0) && (!blk_lanes[1] || word_cnt_q[1] == '0))
  else $error("block load for lanes %b with no pass or inside a word-built block", blk_lanes);

  a_blk_last_count :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_chk && cur_v[word_lane] |->
      (word_i.blk_last == ((word_cnt_q[word_lane] + 1'b1) == words_per_blk)))
  else
    $error(
        "blk_last %0d on word %0d of a %0d-word block",
        word_i.blk_last,
        word_cnt_q[word_lane] + 1'b1,
        words_per_blk
    );

  // The word ready is the lane ready of the offered word's lane, so that a framing unit that
  // offers a lane's word only while that lane is ready never holds a word the core refuses.
  a_word_rdy :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_valid_i |-> word_ready_i == word_rdy_i[word_lane])
  else $error("word ready %0d differs from the ready of lane %0d", word_ready_i, word_lane);

  // The lane readies are registers decided a cycle ahead: each must be exactly the room the
  // buffer has for that lane in its own cycle, or a lane whose words drop (aborted since its
  // last command). A ready without room would lose a word; room without a ready would lose a
  // cycle of the block fill.
  a_word_rdy_room :
  assert property (@(posedge clk_i) disable iff (chk_off) word_rdy_i == (word_room_i | ab_seen_q))
  else
    $error("lane readies %b, buffer room %b, dropped lanes %b", word_rdy_i, word_room_i, ab_seen_q);

  // A word taken with its lane's ready is stored, unless this cycle's abort or zeroization or
  // an earlier abort ends its lane; the buffer stores no word the port did not take.
  a_word_rdy_kept :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_fire && !lane_kill[word_lane] && !ab_seen_q[word_lane] |-> word_store_i)
  else $error("word of lane %0d taken with its lane ready but not stored", word_lane);

  a_word_store_taken :
  assert property (@(posedge clk_i) disable iff (chk_off) word_store_i |-> word_fire)
  else $error("block buffer stored a word the port did not take");

  a_msg_last_on_blk_last :
  assert property (@(posedge clk_i) disable iff (chk_off)
      word_fire && word_i.msg_last |-> word_i.blk_last)
  else $error("msg_last on a word that does not end a block");


  // Final state offered to the squeeze unit: one valid/ready per job lane (SHA-224/256: half l
  // is lane l's offer; any other state is lane 0's, both halves). Each lane's offer is held,
  // with its halves of the state and the offer's format stable, until that lane's ready (an
  // abort or zeroization may withdraw the offers at once). The parity flag may rise while a
  // state is offered (a check of the held words), so it is not part of the rule.
  logic sqz_half;  // the offers are per half
  logic [1:0] sqz_lanes;  // halves offered
  assign sqz_half  = sqz_w32_i && !sqz_keccak_i;
  assign sqz_lanes = sqz_half ? sqz_valid_i : {2{sqz_valid_i[0]}};

  logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] sqz_state_q;
  logic sqz_half_q;
  always_ff @(posedge clk_i) begin
    sqz_state_q <= sqz_state_i;
    sqz_half_q  <= sqz_half;
  end

  for (genvar l = 0; l < 2; l++) begin : gen_sqz_lane
    logic [hce_pkg::LANE_W-1:0] mask;  // the lane's bits of each state word
    logic held;
    assign mask = sqz_half_q ? {{32{l == 1}}, {32{l == 0}}} : '1;
    always_comb begin
      held = 1'b1;
      for (int unsigned i = 0; i < hce_pkg::MAX_RATE_LANES; i++) begin
        if ((sqz_state_i[i] & mask) != (sqz_state_q[i] & mask)) begin
          held = 1'b0;
        end
      end
    end

    a_sqz_held :
    assert property (@(posedge clk_i) disable iff (chk_off)
        sqz_valid_i[l] && !sqz_ready_i[l] && !kill |=> sqz_valid_i[l] || kill)
    else $error("core dropped lane %0d's final state before the squeeze unit took it", l);

    a_sqz_stable :
    assert property (@(posedge clk_i) disable iff (chk_off)
        sqz_valid_i[l] && !sqz_ready_i[l] && !kill ##1 !kill |->
        held && $stable(
        sqz_half
    ) && $stable(
        sqz_keccak_i
    ) && $stable(
        sqz_rate_i
    ))
    else $error("lane %0d's final state changed while offered", l);
  end : gen_sqz_lane

  a_sqz_lanes :
  assert property (@(posedge clk_i) disable iff (chk_off) sqz_valid_i[1] && !kill |-> sqz_half)
  else $error("lane 1 offered a state that is not a SHA-224/256 half");

  a_sqz_rate :
  assert property (@(posedge clk_i) disable iff (chk_off)
      sqz_valid_i[0] && !kill && sqz_keccak_i |->
      sqz_rate_i inside {5'd9, 5'd13, 5'd17, 5'd18, 5'd21})
  else $error("Keccak final state offered with a rate of %0d lanes", sqz_rate_i);

  a_sqz_more_keccak :
  assert property (@(posedge clk_i) disable iff (chk_off) sqz_fire && sqz_more_i |-> sqz_keccak_i)
  else $error("permutation requested for a SHA-2 state");

  // Parity.
  a_parity_only_injected :
  assert property (@(posedge clk_i) disable iff (chk_off) ras_parity_err_i |-> inj_seen_q)
  else $error("state bank parity error without an injection");

  // -----------------------------------------------------------------------------------------
  // Pass overlap: the double-buffered configuration
  // -----------------------------------------------------------------------------------------
  a_nxt_not_overwritten :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_fire && !cur_load_i |-> !nxt_valid_i)
  else $error("pass command written into a waiting configuration that holds a pass");

  a_cur_load_idle :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cur_load_i |-> cmd_fire && run_idle_i && !nxt_valid_i && !off_valid_i && (run_lanes_i == '0))
  else $error("pass command loaded into the running configuration while a pass runs");

  a_promote_from_nxt :
  assert property (@(posedge clk_i) disable iff (chk_off) promote_i |-> nxt_valid_i && !cur_load_i)
  else $error("pass promoted with no waiting configuration");

  a_nxt_lanes :
  assert property (@(posedge clk_i) disable iff (chk_off) nxt_valid_i |-> nxt_lanes_i != '0)
  else $error("waiting configuration with no job lane");

  a_off_sha_only :
  assert property (@(posedge clk_i) disable iff (chk_off)
      off_valid_i |-> !run_keccak_i && !sqz_keccak_i)
  else $error("previous SHA-2 state offered while a Keccak pass runs or is offered");

  a_ovl_same_size :
  assert property (@(posedge clk_i) disable iff (chk_off) ovl_sha_i |=> run_w32_i == $past(
      run_w32_i
  ))
  else $error("overlapped SHA-2 start with another word size");

  a_stall_only_owed :
  assert property (@(posedge clk_i) disable iff (chk_off)
      stall_i |-> (iv_pend_i != '0) || off_valid_i)
  else $error("SHA-2 rounds stopped with no initial value owed and no state offered");

  // A running lane's half of the chaining registers is not offered from them unless its
  // initial value is still owed (in the next cycle the offered state moves into the second
  // set and the value into the chaining registers).
  a_offer_half_free :
  assert property (@(posedge clk_i) disable iff (chk_off)
      off_valid_i && run_w32_i |-> ((off_lanes_i & run_lanes_i & ~iv_pend_i & ~off_set_i) == '0))
  else $error("offered half %b also belongs to running lanes %b", off_lanes_i, run_lanes_i);

  a_offer_whole_owed :
  assert property (@(posedge clk_i) disable iff (chk_off)
      off_valid_i && !run_w32_i && (run_lanes_i != '0) |-> (iv_pend_i | off_set_i) == 2'b11)
  else $error("previous 64-bit state offered while a pass with its initial value loaded runs");

  // An offered state held in the second set: its halves are full and nothing else is
  // written there until the capture.
  a_offer_in_set_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
      off_set_i != '0 |-> off_valid_i && ((off_set_i & ~set_full_i) == '0) &&
                          ((off_set_i & ~off_lanes_i) == '0) && ((set_fill_i & off_set_i) == '0))
  else $error("offered state in the second set halves %b lost or overwritten", off_set_i);

  // The second chaining register set: a start reads only written halves, a fill writes only
  // free halves.
  a_set_start_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
      set_take_i != '0 |-> (set_take_i & ~set_full_i) == '0)
  else $error("block start from empty halves %b of the second chaining set", set_take_i);

  a_set_fill_free :
  assert property (@(posedge clk_i) disable iff (chk_off)
      set_fill_i != '0 |-> (set_fill_i & set_full_i) == '0)
  else $error("second chaining set halves %b written while full", set_fill_i);

  a_mid_lanes :
  assert property (@(posedge clk_i) disable iff (chk_off)
      mid_valid_i && mid_ready_i |-> mid_i.lanes != '0)
  else $error("midstate with no lane");

  a_join_disjoint :
  assert property (@(posedge clk_i) disable iff (chk_off)
      join_i |-> run_w32_i && ((nxt_lanes_i & run_lanes_i & ~fin_lanes_i) == '0))
  else $error("job lane joins a pass in which it still runs");

  c_ovl_sha :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i);
  c_ovl_sha_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i && (nxt_lanes_i == 2'b11));
  c_ovl_sha_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i && (nxt_lanes_i == 2'b10));

  // A zeroization leaves no state: in the cycle after the clear the bank, the chaining words
  // and both precompute registers are zero (a zeroization takes no parity injection: no lane
  // reads the value it writes).
  a_zeroized :
  assert property (@(posedge clk_i) disable iff (chk_off)
      zero_i |=> (bank_i == '0) && (chain_i == '0) && (pre_i == '0) && (dpre_i == '0))
  else $error("state left in the core after a zeroization");

  // -----------------------------------------------------------------------------------------
  // Register parity injection (RAS unit specification, "Injection"): a flip is applied only
  // at a write of a value that the lane owning the chosen half reads. The half is bit 5 of
  // BIT; it belongs to job lane h in a SHA-224/256 pass, to lane 0 in any other pass.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned NGrp = hce_core_pkg::PAR_GROUPS;
  localparam logic [NGrp-1:0] GrpChain = NGrp'(1) << PAR_GRP_CHAIN;
  // Groups with a parity bit per half in the core whose words belong to the running pass,
  // and the block buffer (which also collects a waiting pass's block).
  localparam logic [NGrp-1:0] GrpRun = GrpChain | (NGrp'(1) << PAR_GRP_PRECOMP) |
                                       (NGrp'(1) << PAR_GRP_CONST);
  localparam logic [NGrp-1:0] GrpBuf = NGrp'(1) << PAR_GRP_BLKBUF;

  logic [1:0] own_halves;  // halves of the running lanes
  logic [1:0] start_lanes;  // lanes that start in this cycle (a promoted or joining pass)
  logic [1:0] own_start;  // halves of the running or starting lanes
  logic inj_half;  // the half the command names
  assign own_halves  = run_w32_i ? run_lanes_i : {2{run_lanes_i[0]}};
  assign start_lanes = ((ovl_sha_i || join_i) ? nxt_lanes_i : 2'b00);
  assign own_start   = own_halves | (run_w32_i ? start_lanes : {2{start_lanes[0]}});
  assign inj_half    = par_inj_i.bit_idx[PAR_BIT_W-1];

  // No load writes the chaining half of a lane that does not run (a lane that joins later
  // takes its own value from the second set).
  a_iv_load_own_halves :
  assert property (@(posedge clk_i) disable iff (chk_off)
      iv_load_i |-> (iv_half_i & ~own_halves) == 2'b00)
  else
    $error("initial value loaded into halves %b beside running halves %b", iv_half_i, own_halves);

  // The chaining, precompute and constant registers take a flip only while the half's lane
  // runs or starts, never in a zeroization or a lane's zeroization of that half, nor in an
  // abort or zeroization cycle (whose writes may go into a value that is then cleared); the
  // block buffer never into a half it clears.
  a_par_inj_own_lane :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (par_hit_i & GrpRun) != '0 |->
      own_start[inj_half] && !zero_i && !zero_half_i[inj_half] && (abort_i == '0) && !zeroize_i)
  else
    $error(
        "parity injection of groups %b applied to half %0d outside its lane's use (%b)",
        par_hit_i,
        inj_half,
        own_start
    );

  a_par_inj_buf_not_cleared :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (par_hit_i & GrpBuf) != '0 |-> !buf_clear_i[inj_half])
  else $error("block buffer parity injection applied to half %0d as it is cleared", inj_half);

  // The chaining registers take a flip only at a load of that half or an update step of a
  // running half: never into a held half.
  a_par_inj_chain_written :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (par_hit_i & GrpChain) != '0 |->
      own_halves[inj_half] && ((iv_load_i && iv_half_i[inj_half]) || chain_upd_i))
  else $error("chaining parity injection applied to half %0d, not loaded or updated", inj_half);
  // A chaining check fails where an update step reads a head word (word 3 of either register)
  // whose halves' data and parity disagree, in a running half; it ends that half's job lane
  // (RAS unit specification, "Parity of the core's registers"). The last update step's adders
  // read the old H0 and H4 into the final state, which may be offered and captured in the
  // next cycle: a state of that lane first offered then carries the error flag (an abort or
  // zeroization in the check's cycle may withdraw and offer again a state of another job).
  logic [1:0] chain_fail_halves;  // halves whose head word fails this cycle's check
  logic [1:0] chain_fail;  // ... their job lanes
  logic [1:0] chain_fail_q;  // ... in the last cycle, none of their states offered then
  assign chain_fail_halves = {
    chain_bad_i[hce_core_pkg::CHAIN_HALF-1][1] || chain_bad_i[hce_core_pkg::CHAIN_WORDS-1][1],
    chain_bad_i[hce_core_pkg::CHAIN_HALF-1][0] || chain_bad_i[hce_core_pkg::CHAIN_WORDS-1][0]
  } & own_halves & {2{chain_upd_i}};
  assign chain_fail = run_w32_i ? chain_fail_halves : {1'b0, chain_fail_halves != 2'b00};
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_fail_q <= '0;
    end else begin
      chain_fail_q <= chain_fail & ~sqz_valid_i & {2{!kill}};
    end
  end

  a_par_chain_offer_flagged :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (chain_fail_q & sqz_valid_i & ~sqz_err_i) == 2'b00)
  else
    $error(
        "state of job lanes %b offered without its error flag after a failed chaining check",
        chain_fail_q & sqz_valid_i & ~sqz_err_i
    );
  c_par_chain_offer_flagged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (chain_fail_q & sqz_valid_i) != 2'b00);
  c_par_inj_chain_lone_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((par_hit_i & GrpChain) != '0) && run_w32_i && (run_lanes_i != 2'b11));
  c_zeroized :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_i);
  c_ovl_kec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_kec_i);
  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_i);
  c_offer_capture :
  cover property (@(posedge clk_i) disable iff (!rst_ni) off_valid_i && sqz_fire);
  c_lone_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire && (cmd_i.lanes == 2'b10));
  c_join :
  cover property (@(posedge clk_i) disable iff (!rst_ni) join_i);
  c_join_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) join_i && (nxt_lanes_i == 2'b10));
  c_offer_going_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni) off_valid_i && (run_lanes_i != '0) &&
                                                     (iv_pend_i == '0));
  c_mid_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mid_valid_i && mid_ready_i);
  c_blk_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) blk_fire);
  c_offer_in_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (off_set_i != '0) && sqz_fire);
  c_kill_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kill_half_i);
  c_abort_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nxt_valid_i && (abort_i != '0));

endmodule

`default_nettype wire
