// Checker of the unified hash core's ports: framing unit to core, core to squeeze unit.
//
// Function: valid/ready rules (hce_hs_chk) on the pass command, block word, midstate and
// context restore ports; pass commands well formed (Keccak rate 9, 13, 17, 18 or 21 lanes, a
// lane mask that is not empty, lane 1 only with SHA-224/256 in both halves); block words only
// after their pass
// command; block framing of the shared package (blk_last exactly on word 8 of a SHA-224/256
// lane block, word 16 of a SHA-384/512 block, word rate_lanes of a Keccak block, msg_last only
// with blk_last, words only for a lane of the pass, none after the lane's final block); the
// final state held and stable until the squeeze unit takes it (an abort or zeroization may
// withdraw it), both halves and a legal rate for a Keccak state, a further permutation
// only for a Keccak state; a parity error only after an injection; control outputs known.
// Written from the port comments of hce_core and the shared package, not from the core's
// internals: the words belong to the oldest accepted command whose final blocks have not all
// been sent; an aborted lane ends its pass's words (any abort cycle is exempt from the word
// and command rules). Pass overlap, from the core's pass registers: the waiting pass's
// configuration is written only while it is empty and the running pass's only when no pass
// runs or is offered; a pass is promoted only from the waiting configuration; an offered
// previous state and the running pass share the word size and never overlap a Keccak pass;
// the rounds stop only while such an offer's IV is owed; covers of the overlapped SHA-2 and
// Keccak starts, a dual-lane overlap, a lone lane-1 pass, a lane abort of one half and of the
// waiting pass. Input-only; bound by dv/assert/hce_core_bind.sv. Latency, handshakes: none.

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
    // Final state to the squeeze unit
    input wire logic sqz_valid_i,
    input wire logic sqz_ready_i,
    input wire logic sqz_more_i,
    input wire logic [1:0] sqz_lanes_i,
    input wire logic sqz_keccak_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] sqz_rate_i,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] sqz_state_i,
    // Midstate and context restore words
    input wire logic mid_valid_i,
    input wire logic mid_ready_i,
    input wire hce_core_pkg::core_state_word_t mid_word_i,
    input wire logic ctx_valid_i,
    input wire logic ctx_ready_i,
    input wire hce_core_pkg::core_state_word_t ctx_word_i,
    // Control and RAS
    input wire logic [1:0] abort_i,
    input wire logic zeroize_i,
    input wire logic idle_i,
    input wire logic ras_inj_valid_i,
    input wire logic ras_parity_err_i,
    // Pass registers of the core (internal signals, bound by name)
    input wire logic cur_load_i,  // the command loads the running pass (idle core)
    input wire logic promote_i,  // the waiting pass becomes the running pass
    input wire logic ovl_sha_i,  // overlapped SHA-2 start
    input wire logic ovl_kec_i,  // overlapped Keccak start
    input wire logic nxt_valid_i,  // the waiting configuration holds a pass
    input wire logic [1:0] nxt_lanes_i,  // its lanes
    input wire logic off_valid_i,  // a previous SHA-2 state is offered
    input wire logic iv_pend_i,  // the running pass's IV is owed to the chaining registers
    input wire logic stall_i,  // the SHA-2 rounds stop
    input wire logic run_keccak_i,  // the running pass is Keccak
    input wire logic run_w32_i,  // the running pass is SHA-224/256
    input wire logic [1:0] run_lanes_i,  // job lanes still running
    input wire logic run_idle_i,  // no pass runs (sequencer idle)
    input wire logic kill_half_i  // a lane abort leaves the other lane running
);

  import hce_pkg::*;

  localparam int unsigned CntW = 5;  // words of a block, up to 21

  // One accepted pass command, as the checker keeps it.
  typedef struct packed {
    logic                  keccak;  // Keccak pass
    logic                  w32;     // SHA-224/256 pass (eight words a lane block)
    logic [1:0]            lanes;   // job lanes of the pass
    logic [LANE_IDX_W-1:0] rate;    // Keccak rate in lanes
  } pass_t;

  localparam int unsigned Depth = 4;  // pass commands the checker can hold ahead of words
  localparam int unsigned PtrW = 2;

  logic kill;  // any abort bit or a zeroization
  logic [1:0] lane_abort_q;  // lanes of the current pass ended by an abort
  logic [1:0] ab_seen_q;  // lanes aborted since the last pass command: their words are dropped
  logic word_chk;  // the accepted word is subject to the pass rules
  logic cmd_fire;
  logic word_fire;
  logic sqz_fire;
  pass_t cmd_pass;
  pass_t pass_q[Depth];  // accepted commands whose passes have not ended
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] count_q;
  logic cur_v;  // a pass whose words flow (or are due)
  pass_t cur;
  logic [1:0] lane_fin_q;  // lanes of the current pass that sent their final
  logic [1:0] lane_fin_d;  // block
  logic pass_end;
  logic word_lane;
  logic [1:0][CntW-1:0] word_cnt_q;  // words of the block in progress, per lane
  logic [CntW-1:0] words_per_blk;
  logic inj_seen_q;

  assign kill      = (abort_i != '0) || zeroize_i;
  assign cmd_fire  = cmd_valid_i && cmd_ready_i;
  assign word_fire = word_valid_i && word_ready_i;
  assign sqz_fire  = sqz_valid_i && sqz_ready_i;
  assign cur_v     = count_q != '0;
  assign cur       = pass_q[rd_ptr_q];
  assign word_lane = cur.w32 ? word_i.lane : 1'b0;
  // Words of a lane aborted since the last command may still be offered (left in the framing
  // unit's buffer) and are dropped by the core: the pass rules skip them.
  assign word_chk  = word_fire && !kill && !ab_seen_q[word_i.lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_seen_q <= '0;
    end else if (abort_i != '0) begin
      ab_seen_q <= ab_seen_q | abort_i;
    end else if (cmd_fire) begin
      ab_seen_q <= '0;
    end
  end

  always_comb begin
    cmd_pass.keccak = cmd_i.alg == CALG_KECCAK;
    cmd_pass.w32    = cmd_i.alg inside {CALG_SHA224, CALG_SHA256};
    cmd_pass.lanes  = cmd_i.lanes;
    cmd_pass.rate   = cmd_i.rate_lanes;
  end

  always_comb begin
    if (cur.keccak) begin
      words_per_blk = CntW'(cur.rate);
    end else if (cur.w32) begin
      words_per_blk = CntW'(8);
    end else begin
      words_per_blk = CntW'(16);
    end
  end

  // Final blocks seen per lane; the pass ends when every lane of it has sent its final block.
  always_comb begin
    lane_fin_d = lane_fin_q;
    if (word_fire && !ab_seen_q[word_i.lane] && cur_v && word_i.blk_last && word_i.msg_last) begin
      lane_fin_d[word_lane] = 1'b1;
    end
  end

  assign pass_end = cur_v && ((lane_fin_d | lane_abort_q | ~cur.lanes) == 2'b11);

  // A lane abort that leaves the other lane of a SHA-224/256 pass running ends only that
  // lane's words; any other abort ends the pass (the model's simplification: an abort of
  // lane 1 during a whole-core pass is treated as ending it as well, so the rules below are
  // not checked for the rest of such a pass).
  logic part_abort;
  assign part_abort = (abort_i != '0) && !zeroize_i && cur_v && cur.w32 && (cur.lanes == 2'b11) &&
                      ((abort_i | lane_abort_q | lane_fin_q) != 2'b11);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_abort_q <= '0;
    end else if (pass_end || !cur_v || (kill && !part_abort)) begin
      lane_abort_q <= '0;
    end else if (part_abort) begin
      lane_abort_q <= lane_abort_q | abort_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      lane_fin_q <= '0;
    end else if (kill && !part_abort) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      lane_fin_q <= '0;
    end else begin
      lane_fin_q <= pass_end ? 2'b00 : lane_fin_d;
      if (cmd_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pass_end) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(cmd_fire) - (PtrW + 1)'(pass_end);
    end
  end

  // Payload registers of the command queue (no reset: read only while counted).
  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      pass_q[wr_ptr_q] <= cmd_pass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cnt_q <= '0;
    end else if (kill && !part_abort) begin
      word_cnt_q <= '0;
    end else begin
      // In a lane abort's cycle the other lane's word still counts.
      for (int unsigned l = 0; l < 2; l++) begin
        if (part_abort && abort_i[l]) begin
          word_cnt_q[l] <= '0;
        end else if (word_fire && !ab_seen_q[word_i.lane] && (word_lane == l[0])) begin
          word_cnt_q[l] <= word_i.blk_last ? '0 : word_cnt_q[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_seen_q <= 1'b0;
    end else if (ras_inj_valid_i) begin
      inj_seen_q <= 1'b1;
    end
  end

  // Valid/ready rules on the input ports. An abort or zeroization flushes the framing unit (and
  // the chain sequencer) in its own cycle, so a command, word or midstate word offered then may
  // be withdrawn: the rules skip it.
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
      .Width($bits(hce_core_pkg::core_state_word_t))
  ) u_mid_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(mid_valid_i),
      .ready_i(mid_ready_i),
      .data_i (mid_word_i)
  );

  hce_hs_chk #(
      .Width($bits(hce_core_pkg::core_state_word_t))
  ) u_ctx_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ctx_valid_i),
      .ready_i(ctx_ready_i),
      .data_i (ctx_word_i)
  );

  // Pass commands.
  a_cmd_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cmd_valid_i && cmd_i.alg == CALG_KECCAK |->
      cmd_i.rate_lanes inside {5'd9, 5'd13, 5'd17, 5'd18, 5'd21})
  else $error("Keccak pass command with a rate of %0d lanes", cmd_i.rate_lanes);

  a_cmd_dual_alg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cmd_valid_i && cmd_i.lanes[1] |->
      cmd_i.alg inside {CALG_SHA224, CALG_SHA256} && cmd_i.alg_hi inside {CALG_SHA224, CALG_SHA256})
  else $error("pass command with lane 1 and algorithms %0d and %0d", cmd_i.alg, cmd_i.alg_hi);

  a_cmd_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cmd_valid_i |-> cmd_i.lanes != 2'b00)
  else $error("pass command with no job lane");

  a_cmd_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cmd_fire && !kill |-> count_q < (PtrW + 1)'(Depth) || pass_end)
  else $error("more than %0d pass commands accepted ahead of their block words", Depth);

  // Block framing.
  a_word_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) word_chk |-> cur_v)
  else $error("block word accepted with no pass command before it");

  a_blk_last_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      word_chk && cur_v |->
      (word_i.blk_last == ((word_cnt_q[word_lane] + 1'b1) == words_per_blk)))
  else
    $error(
        "blk_last %0d on word %0d of a %0d-word block",
        word_i.blk_last,
        word_cnt_q[word_lane] + 1'b1,
        words_per_blk
    );

  a_msg_last_on_blk_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      word_fire && word_i.msg_last |-> word_i.blk_last)
  else $error("msg_last on a word that does not end a block");

  a_word_lane_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      word_chk && cur_v |-> cur.lanes[word_lane])
  else $error("block word of lane %0d, which is not in the pass", word_lane);

  a_lane_words_after_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      word_chk && cur_v |-> !lane_fin_q[word_lane])
  else $error("block word of lane %0d after that lane's final block", word_lane);

  // Final state offered to the squeeze unit.
  // An abort or zeroization in the next cycle may withdraw the state at once.
  a_sqz_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      sqz_valid_i && !sqz_ready_i && !kill |=> sqz_valid_i || kill)
  else $error("core dropped its final state before the squeeze unit took it");

  a_sqz_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      sqz_valid_i && !sqz_ready_i && !kill ##1 sqz_valid_i && !kill |->
      $stable(
      sqz_state_i
  ) && $stable(
      sqz_lanes_i
  ) && $stable(
      sqz_keccak_i
  ) && $stable(
      sqz_rate_i
  ))
  else $error("final state changed while offered");

  a_sqz_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      sqz_valid_i && !kill |-> (sqz_lanes_i != '0) && (!sqz_keccak_i || (sqz_lanes_i == 2'b11)))
  else $error("final state offered with a wrong lane mask %b", sqz_lanes_i);

  a_sqz_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      sqz_valid_i && !kill && sqz_keccak_i |->
      sqz_rate_i inside {5'd9, 5'd13, 5'd17, 5'd18, 5'd21})
  else $error("Keccak final state offered with a rate of %0d lanes", sqz_rate_i);

  a_sqz_more_keccak :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) sqz_fire && sqz_more_i |-> sqz_keccak_i)
  else $error("permutation requested for a SHA-2 state");

  // Parity and known outputs.
  a_parity_only_injected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) ras_parity_err_i |-> inj_seen_q)
  else $error("state bank parity error without an injection");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) !$isunknown(
      {cmd_ready_i, word_ready_i, sqz_valid_i, mid_ready_i, ctx_ready_i, idle_i, ras_parity_err_i}
  ))
  else $error("a control output of hce_core is X or Z");

  a_sqz_ctl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) sqz_valid_i |-> !$isunknown(
      {sqz_lanes_i, sqz_keccak_i, sqz_rate_i}
  ))
  else $error("final state control fields are X or Z");

  // -----------------------------------------------------------------------------------------
  // Pass overlap: the double-buffered configuration
  // -----------------------------------------------------------------------------------------
  a_nxt_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cmd_fire && !cur_load_i |-> !nxt_valid_i)
  else $error("pass command written into a waiting configuration that holds a pass");

  a_cur_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      cur_load_i |-> cmd_fire && run_idle_i && !nxt_valid_i && !off_valid_i && (run_lanes_i == '0))
  else $error("pass command loaded into the running configuration while a pass runs");

  a_promote_from_nxt :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      promote_i |-> nxt_valid_i && !cur_load_i)
  else $error("pass promoted with no waiting configuration");

  a_nxt_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      nxt_valid_i |-> nxt_lanes_i != '0)
  else $error("waiting configuration with no job lane");

  a_off_sha_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      off_valid_i |-> !run_keccak_i && !sqz_keccak_i)
  else $error("previous SHA-2 state offered while a Keccak pass runs or is offered");

  a_ovl_same_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      ovl_sha_i |=> run_w32_i == $past(
      run_w32_i
  ))
  else $error("overlapped SHA-2 start with another word size");

  a_stall_only_iv_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) stall_i |-> iv_pend_i)
  else $error("SHA-2 rounds stopped with no IV owed");

  a_iv_owed_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
      off_valid_i && !iv_pend_i |-> run_lanes_i == '0)
  else $error("previous state offered while a pass with its IV loaded runs");

  c_ovl_sha :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i);
  c_ovl_sha_dual :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i && (nxt_lanes_i == 2'b11));
  c_ovl_sha_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_sha_i && (nxt_lanes_i == 2'b10));
  c_ovl_kec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovl_kec_i);
  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_i);
  c_offer_capture :
  cover property (@(posedge clk_i) disable iff (!rst_ni) off_valid_i && sqz_fire);
  c_lone_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_fire && (cmd_i.lanes == 2'b10));
  c_kill_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kill_half_i);
  c_abort_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nxt_valid_i && (abort_i != '0));

endmodule

`default_nettype wire
