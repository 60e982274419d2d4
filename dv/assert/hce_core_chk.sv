// Checker of the unified hash core's handshakes and its interface to the squeeze unit.
//
// Function: valid/ready rules (hce_hs_chk) on the pass command, block word, midstate and
// context restore ports; the final state offered to the squeeze unit held and stable until
// taken (an abort or zeroization may withdraw it); block framing (blk_last exactly on word 8 of
// a SHA-224/256 lane block, word 16 of a SHA-384/512 block, word rate of a Keccak block, lane 1
// words only in dual mode); at most one bank operation and one chaining-register operation per
// cycle; round index in range; a permutation request only for a Keccak state; a parity error
// only after a parity injection; control outputs known out of reset. Input-only; bound to
// hce_core by dv/assert/hce_core_bind.sv. Latency and handshakes: none.

`default_nettype none

module hce_core_chk (
  input wire logic                        clk_i,            // eclk
  input wire logic                        rst_ni,           // reset, active low
  // Ports of hce_core
  input wire logic                        cmd_valid_i,      // pass command
  input wire logic                        cmd_ready_i,
  input wire hce_pkg::core_cmd_t          cmd_i,
  input wire logic                        word_valid_i,     // block word
  input wire logic                        word_ready_i,
  input wire hce_pkg::blk_word_t          word_i,
  input wire logic                        sqz_valid_i,      // final state to the squeeze unit
  input wire logic                        sqz_ready_i,
  input wire logic                        sqz_more_i,
  input wire logic [1:0]                  sqz_lanes_i,
  input wire logic                        sqz_keccak_i,
  input wire logic [hce_pkg::LANE_IDX_W-1:0] sqz_rate_i,
  input wire logic [hce_pkg::MAX_RATE_LANES*hce_pkg::LANE_W-1:0] sqz_state_i,
  input wire logic                        mid_valid_i,      // midstate words
  input wire logic                        mid_ready_i,
  input wire hce_core_pkg::core_state_word_t mid_word_i,
  input wire logic                        ctx_valid_i,      // restore words
  input wire logic                        ctx_ready_i,
  input wire hce_core_pkg::core_state_word_t ctx_word_i,
  input wire logic                        abort_i,
  input wire logic                        zeroize_i,
  input wire logic                        idle_i,
  input wire logic                        ras_inj_valid_i,
  input wire logic                        ras_parity_err_i,
  // Internal state of hce_core
  input wire hce_core_pkg::dp_ctl_t       ctl_i,            // datapath operations
  input wire logic                        keccak_i,         // pass is Keccak
  input wire logic                        w32_i,            // pass is SHA-224/256
  input wire logic                        dual_i,           // dual-lane pass
  input wire logic [hce_pkg::LANE_IDX_W-1:0] rate_i,        // Keccak rate of the pass
  input wire logic [hce_core_pkg::RND_W-1:0] rnd_i,         // round index
  input wire logic [hce_core_pkg::RND_W-1:0] rnd_last_i     // last SHA-2 round
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  localparam int unsigned CNT_W = 5;

  logic kill;
  logic word_fire;
  logic word_lane;
  logic [1:0][CNT_W-1:0] word_cnt_q;  // words of the block in progress, per lane
  logic [CNT_W-1:0] words_per_blk;
  logic inj_seen_q;

  assign kill      = abort_i || zeroize_i;
  assign word_fire = word_valid_i && word_ready_i;
  assign word_lane = w32_i ? word_i.lane : 1'b0;

  always_comb begin
    if (keccak_i) begin
      words_per_blk = CNT_W'(rate_i);
    end else if (w32_i) begin
      words_per_blk = CNT_W'(8);
    end else begin
      words_per_blk = CNT_W'(16);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cnt_q <= '0;
    end else if (kill) begin
      word_cnt_q <= '0;
    end else if (word_fire) begin
      word_cnt_q[word_lane] <= word_i.blk_last ? '0 : word_cnt_q[word_lane] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_seen_q <= 1'b0;
    end else if (ras_inj_valid_i) begin
      inj_seen_q <= 1'b1;
    end
  end

  // Valid/ready rules on the input ports.
  hce_hs_chk #(
    .Width ($bits(core_cmd_t))
  ) u_cmd_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (cmd_valid_i),
    .ready_i (cmd_ready_i),
    .data_i  (cmd_i)
  );

  hce_hs_chk #(
    .Width ($bits(blk_word_t))
  ) u_word_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (word_valid_i),
    .ready_i (word_ready_i),
    .data_i  (word_i)
  );

  hce_hs_chk #(
    .Width ($bits(core_state_word_t))
  ) u_mid_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (mid_valid_i),
    .ready_i (mid_ready_i),
    .data_i  (mid_word_i)
  );

  hce_hs_chk #(
    .Width ($bits(core_state_word_t))
  ) u_ctx_hs_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (ctx_valid_i),
    .ready_i (ctx_ready_i),
    .data_i  (ctx_word_i)
  );

  // Final state offered to the squeeze unit.
  a_sqz_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_valid_i && !sqz_ready_i && !kill |=> sqz_valid_i || $past(kill))
    else $error("core dropped its final state before the squeeze unit took it");

  a_sqz_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_valid_i && !sqz_ready_i && !kill ##1 sqz_valid_i |->
      $stable(sqz_state_i) && $stable(sqz_lanes_i) && $stable(sqz_keccak_i) &&
      $stable(sqz_rate_i))
    else $error("final state changed while offered");

  a_sqz_lanes: assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_valid_i |-> (sqz_lanes_i != '0) && (w32_i || (sqz_lanes_i == '1)))
    else $error("final state offered with a wrong lane mask %b", sqz_lanes_i);

  a_sqz_more_keccak: assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_valid_i && sqz_ready_i && sqz_more_i |-> sqz_keccak_i)
    else $error("permutation requested for a SHA-2 state");

  // Block framing.
  a_blk_last_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_fire && !kill |->
      (word_i.blk_last == ((word_cnt_q[word_lane] + 1'b1) == words_per_blk)))
    else $error("blk_last on word %0d of a %0d-word block", word_cnt_q[word_lane] + 1'b1,
                words_per_blk);

  a_msg_last_on_blk_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_fire && word_i.msg_last |-> word_i.blk_last)
    else $error("msg_last on a word that does not end a block");

  a_lane1_dual_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_fire && w32_i && word_i.lane |-> dual_i)
    else $error("lane 1 word in a single-lane pass");

  // Datapath operations.
  a_bank_op_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({ctl_i.zero_bank, ctl_i.kec_round, ctl_i.sha_start, ctl_i.sha_round,
                ctl_i.state_wr}))
    else $error("two state bank operations in one cycle");

  a_chain_op_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({ctl_i.zero_chain, ctl_i.iv_load, ctl_i.state_wr && !keccak_i,
                ctl_i.chain_upd}))
    else $error("two chaining register operations in one cycle");

  a_absorb_in_round: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.absorb |-> ctl_i.kec_round && keccak_i)
    else $error("absorb without a Keccak round");

  a_start_next: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.start_next |-> ctl_i.sha_start && ctl_i.chain_upd)
    else $error("overlapped block start without the last chaining step");

  a_sha_rnd_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.sha_round |-> !keccak_i && (rnd_i <= rnd_last_i))
    else $error("SHA-2 round %0d past the last round", rnd_i);

  a_kec_rnd_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.kec_round |-> keccak_i && (rnd_i < RND_W'(KECCAK_ROUNDS)))
    else $error("Keccak round %0d out of range", rnd_i);

  // Parity and known outputs.
  a_parity_only_injected: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ras_parity_err_i |-> inj_seen_q)
    else $error("state bank parity error without an injection");

  a_outputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({cmd_ready_i, word_ready_i, sqz_valid_i, mid_ready_i, ctx_ready_i, idle_i,
                   ras_parity_err_i}))
    else $error("a control output of hce_core is X or Z");

  a_sqz_ctl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      sqz_valid_i |-> !$isunknown({sqz_lanes_i, sqz_keccak_i, sqz_rate_i}))
    else $error("final state control fields are X or Z");

endmodule

`default_nettype wire
