// Sequencer of the unified hash core: pass state machine, round counter and datapath decode.
//
// Function: runs the running pass through its initial value, loads, blocks and offer
// (hce_core_pkg::core_seq_e), keeps its job lanes and final-block flags, decides which
// blocks the buffer collects (in this cycle and, from the next-state values, in the next one,
// for the buffer's registered word readies) and when a block is complete, promotes the waiting
// pass (in overlap: a SHA-2 pass of the same word size in the last chaining-update cycle, a
// Keccak pass of the same rate in the capture cycle; else through ST_INIT) and decodes the
// datapath's operations of each cycle (one-hot per register group). The datapath decode reads
// registers and registered flags only (zero_i, zero_half_i), so that no port input starts a
// path through the round logic; the squeeze unit's capture selects the round of a squeeze
// permutation or of the next Keccak pass in ST_PRESENT.
// Latency: state, lanes and round index registered; events and decode combinational.
// Handshakes: none of its own (the capture arrives as pres_fire_i).

`default_nettype none

module hce_core_seq (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Commands and the waiting pass (hce_core_pass)
    input wire logic [hce_core_pkg::JOB_LANES-1:0] cmd_lanes_i,  // lanes of the command
    input wire logic cmd_to_cur_i,  // accepted into the running pass on the idle core
    input wire logic nxt_valid_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] nxt_lanes_i,
    input wire hce_pkg::core_init_e nxt_init_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] nxt_rate_i,
    input wire logic nxt_keccak_i,
    input wire logic nxt_w32_i,
    input wire logic nxt_set_rdy_i,  // its initial value is in the second set
    input wire logic nxt_valid_d_i,  // the waiting pass, next cycle
    input wire logic [hce_core_pkg::JOB_LANES-1:0] nxt_lanes_d_i,
    input wire logic nxt_w32_d_i,
    // Running pass configuration (hce_core_pass)
    input wire hce_pkg::core_init_e init_i,
    input wire logic noblk_i,  // Keccak pass with no block: offer the loaded state
    input wire logic keccak_i,
    input wire logic w32_i,
    input wire logic w32_d_i,  // ... next cycle
    input wire logic [hce_pkg::LANE_IDX_W-1:0] rate_i,
    input wire logic ld_set_rdy_i,  // ST_LOAD: the running pass's value is in the set
    input wire logic st_fire_i,  // a Keccak restore word is taken
    input wire logic st_last_i,  // ... and it is the last
    // Aborts and zeroization
    input wire logic abort_any_i,
    input wire logic zeroize_i,
    input wire logic kill_i,  // the running pass ends
    input wire logic kill_half_i,  // one lane ends, the other goes on
    input wire logic [hce_core_pkg::JOB_LANES-1:0] live_after_i,  // lanes that survive
    input wire logic zero_i,  // delayed zeroization
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_half_i,  // delayed lane zeroization
    // Block buffer
    input wire logic [hce_core_pkg::JOB_LANES-1:0] buf_full_i,  // halves with a complete block
    input wire logic [hce_core_pkg::JOB_LANES-1:0] buf_final_i,  // ... that is a final block
    // Offer, capture and lane joins (hce_core_join)
    input wire logic off_valid_i,  // a previous state is offered
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_pend_i,  // halves owed an initial value
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_half_i,  // chaining halves loaded
    input wire logic pres_fire_i,  // capture in ST_PRESENT
    input wire logic sqz_fire_i,  // any capture
    input wire logic [hce_core_pkg::JOB_LANES-1:0] sqz_taken_i,  // halves captured
    input wire logic sqz_more_i,  // the squeeze unit asks for more output
    input wire logic sqz_repeat_i,  // the captured Keccak state is permuted again
    input wire logic bnd_go_i,  // the going-on lanes start their next block
    input wire logic bnd_take_i,  // ... and the sequencer takes it
    input wire logic off_set_i,  // a finished lane is offered while the pass goes on
    input wire logic jn_i,  // the waiting pass joins the running pass
    // Sequencer state
    output hce_core_pkg::core_seq_e state_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] lane_act_o,  // job lanes still running
    output logic [hce_core_pkg::RND_W-1:0] rnd_o,  // round index
    output logic [hce_core_pkg::RND_W-1:0] rnd_last_o,  // last SHA-2 round of the pass
    // Block status
    output logic [hce_core_pkg::JOB_LANES-1:0] fin_lanes_o,  // final block in the bank
    output logic [hce_core_pkg::JOB_LANES-1:0] cont_o,  // lanes that go on after this block
    output logic fin_any_o,
    output logic blk_rdy_o,  // every running lane has a complete block
    output logic nxt_rdy_o,  // the waiting pass's first block is complete
    output logic wr_w32_o,  // word format of the block being collected
    output logic [hce_core_pkg::JOB_LANES-1:0] wr_lanes_o,  // lanes whose words the buffer takes
    output logic wr_w32_d_o,  // ... in the next cycle
    output logic [hce_core_pkg::JOB_LANES-1:0] wr_lanes_d_o,
    output logic [hce_pkg::LANE_IDX_W-1:0] wr_words_o,  // entries of a 64-bit block of it
    output logic [hce_core_pkg::JOB_LANES-1:0] buf_take_o,  // blocks taken this cycle
    // Promotion of the waiting pass
    output logic ovl_sha_go_o,  // datapath starts the waiting SHA-2 pass (registers only)
    output logic ovl_sha_o,  // ... and the sequencer promotes it
    output logic ovl_kec_o,  // the waiting Keccak pass starts in this capture cycle
    output logic to_init_o,  // the waiting pass starts through ST_INIT
    output logic promote_o,
    // Datapath operations
    output hce_core_pkg::dp_ctl_t ctl_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  // Round indices. The chaining update's first three steps run in the last three rounds.
  localparam logic [RND_W-1:0] RND_KEC_LAST = RND_W'(KECCAK_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA256_LAST = RND_W'(SHA256_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA512_LAST = RND_W'(SHA512_ROUNDS - 1);
  localparam logic [RND_W-1:0] RND_SHA256_UPD = RND_W'(SHA256_ROUNDS - CHAIN_HALF + 1);
  localparam logic [RND_W-1:0] RND_SHA512_UPD = RND_W'(SHA512_ROUNDS - CHAIN_HALF + 1);

  if (SHA512_ROUNDS >= (1 << RND_W)) begin : gen_rnd_check
    $error("hce_core_seq: RND_W is too narrow for the SHA-512 round count");
  end

  core_seq_e state_d;
  logic [JOB_LANES-1:0] lane_act_d;
  logic [JOB_LANES-1:0] blk_fin_q;  // lanes whose current block is their final block
  logic [JOB_LANES-1:0] blk_fin_d;
  logic [JOB_LANES-1:0] fin_taken_q;  // lanes whose final block has been taken
  logic [JOB_LANES-1:0] fin_taken_d;
  logic [RND_W-1:0] rnd_d;
  logic [RND_W-1:0] rnd_inc;  // round index plus one
  logic [RND_W-1:0] rnd_upd;  // first SHA-2 round with a chaining update step
  logic sha_stall;  // the rounds wait for an initial value before the chaining update
  buf_wr_t wr;  // what the buffer collects
  buf_wr_t wr_d;  // ... in the next cycle
  logic in_done;  // every final block of the running pass has been taken
  logic all_fin;  // every running lane ends with the current block
  logic noblk_go;  // a pass with no block offers its loaded state

  // ---------------------------------------------------------------------------------------
  // Block words (hce_core_pkg::buf_wr_sel): the running pass's blocks, then the waiting
  // pass's first block. The same selection on the next-state values tells the buffer which
  // lanes take words in the next cycle, so that its word readies can be registers.
  // ---------------------------------------------------------------------------------------
  assign wr = buf_wr_sel(lane_act_o, fin_taken_q, nxt_valid_i, nxt_lanes_i, nxt_w32_i, w32_i);
  assign wr_d = buf_wr_sel(
      lane_act_d, fin_taken_d, nxt_valid_d_i, nxt_lanes_d_i, nxt_w32_d_i, w32_d_i
  );
  assign wr_w32_o = wr.w32;
  assign wr_lanes_o = wr.lanes;
  // Entries of a 64-bit block in the collected pass's format: the Keccak rate or the schedule.
  assign wr_words_o = (in_done && nxt_valid_i) ?
      (nxt_keccak_i ? nxt_rate_i : LANE_IDX_W'(SCHED_LANES)) :
      (keccak_i ? rate_i : LANE_IDX_W'(SCHED_LANES));
  assign wr_w32_d_o = wr_d.w32;
  assign wr_lanes_d_o = wr_d.lanes;
  assign in_done = (wr.need == '0);
  assign blk_rdy_o = !in_done && ((buf_full_i | ~wr.need) == '1);
  assign nxt_rdy_o = wr.nxt && ((buf_full_i & nxt_lanes_i) == nxt_lanes_i);
  // Only the next cycle's format and lanes are needed.
  logic unused_wr_d;
  assign unused_wr_d = ^{wr_d.need, wr_d.nxt};
  assign fin_lanes_o = blk_fin_q & lane_act_o;
  assign cont_o = lane_act_o & ~blk_fin_q;
  assign fin_any_o = fin_lanes_o != '0;
  assign all_fin = (lane_act_o != '0) && (cont_o == '0);

  // ---------------------------------------------------------------------------------------
  // Starts of the waiting pass. In overlap: a SHA-2 pass with the IV and the same word size
  // in the running SHA-2 pass's last chaining-update cycle; a Keccak pass of the same rate in
  // the capture cycle of the running Keccak pass. The SHA-2 start's datapath operation is
  // decoded from registers only (ovl_sha_go_o), so no port input reaches the round's
  // precompute adders; in an abort cycle the sequencer does not promote the pass (ovl_sha_o),
  // its block stays in the buffer and it starts later through ST_INIT.
  // ---------------------------------------------------------------------------------------
  assign ovl_sha_go_o = (state_o == ST_SHA_UPD) && all_fin && nxt_rdy_o && !nxt_keccak_i &&
                        (nxt_w32_i == w32_i) && (nxt_init_i != CINIT_KEEP) && nxt_set_rdy_i &&
                        !off_valid_i;
  assign ovl_sha_o = ovl_sha_go_o && !abort_any_i && !zeroize_i;
  assign ovl_kec_o = (state_o == ST_PRESENT) && keccak_i && pres_fire_i && !sqz_repeat_i &&
                     nxt_rdy_o && nxt_keccak_i && (nxt_rate_i == rate_i) &&
                     (nxt_init_i == CINIT_IV) && !abort_any_i && !zeroize_i;
  // Other starts of the waiting pass go through ST_INIT: from the idle core, or at the
  // capture that ends the running pass.
  assign to_init_o = nxt_valid_i && !abort_any_i && !zeroize_i && !off_valid_i &&
                     (((state_o == ST_IDLE) && !zero_i && (zero_half_i == '0)) ||
                      ((state_o == ST_PRESENT) && pres_fire_i && !ovl_kec_o &&
                       (keccak_i ? !sqz_repeat_i : ((lane_act_o & ~blk_fin_q) == '0))));
  assign promote_o = ovl_sha_o || ovl_kec_o || to_init_o;

  // The rounds wait before their first chaining-update step while an initial value is owed
  // to the chaining registers. It enters in round 0 (an offered state in those halves moves
  // into the set at the same time), so this is a guard; an offered half of a lane that no
  // longer runs needs no stall, as the chaining update moves only the running halves.
  assign sha_stall = (iv_pend_i != '0) && (rnd_o >= rnd_upd);

  // A Keccak pass with no block (OP_SQUEEZE of a saved session) goes to ST_PRESENT once its
  // state is loaded: from ST_INIT when it keeps the present state, from ST_LOAD with the last
  // restore word. Its lanes then count as having taken their final block, so that the
  // squeeze permutations return to ST_PRESENT as after any final block.
  assign noblk_go = keccak_i && noblk_i && !kill_i && !to_init_o && !cmd_to_cur_i &&
                    (((state_o == ST_INIT) && (init_i == CINIT_KEEP)) ||
                     ((state_o == ST_LOAD) && st_fire_i && st_last_i));

  // ---------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_o;
    if (kill_i) begin
      state_d = ST_IDLE;
    end else if (to_init_o && !nxt_keccak_i &&
                 ((nxt_init_i == CINIT_MIDSTATE) || (nxt_init_i == CINIT_RESTORE))) begin
      // A SHA-2 pass from the second set has nothing to do in ST_INIT (the constant stream is
      // primed by the promotion itself): it waits for its value in ST_LOAD at once.
      state_d = ST_LOAD;
    end else if (to_init_o || cmd_to_cur_i) begin
      state_d = ST_INIT;
    end else begin
      unique case (state_o)
        ST_IDLE: ;
        // Initial value or zero state; midstate and restore words follow.
        ST_INIT: begin
          if (noblk_go) begin
            state_d = ST_PRESENT;
          end else begin
            state_d = ((init_i == CINIT_MIDSTATE) || (init_i == CINIT_RESTORE)) ? ST_LOAD : ST_WAIT;
          end
        end
        // Keccak restore lanes until the last; SHA-2 waits for the second set.
        ST_LOAD: begin
          if (keccak_i ? (st_fire_i && st_last_i) : ld_set_rdy_i) begin
            state_d = noblk_go ? ST_PRESENT : ST_WAIT;
          end
        end
        // A complete block starts the rounds (Keccak: round 0 runs in this cycle).
        ST_WAIT: begin
          if (blk_rdy_o) begin
            state_d = keccak_i ? ST_KEC_RUN : ST_SHA_RUN;
          end
        end
        ST_SHA_RUN: begin
          if ((rnd_o == rnd_last_o) && !sha_stall) begin
            state_d = ST_SHA_UPD;
          end
        end
        // Last chaining step; the next block, or the next pass, starts in the same cycle.
        ST_SHA_UPD: begin
          if (ovl_sha_o || bnd_take_i) begin
            state_d = ST_SHA_RUN;
          end else if (off_set_i || !fin_any_o) begin
            state_d = ST_WAIT;
          end else begin
            state_d = ST_PRESENT;
          end
        end
        ST_KEC_RUN: begin
          if (rnd_o == RND_KEC_LAST) begin
            state_d = blk_fin_q[0] ? ST_PRESENT : ST_WAIT;
          end
        end
        // Final state offered; a squeeze permutation, the other dual lane or the next Keccak
        // pass may follow. A lane abort can leave no finished lane to offer.
        ST_PRESENT: begin
          if (ovl_kec_o || (pres_fire_i && keccak_i && sqz_repeat_i)) begin
            state_d = ST_KEC_RUN;
          end else if (pres_fire_i || (!keccak_i && (fin_lanes_o == '0))) begin
            state_d = (lane_act_d == '0) ? ST_IDLE : ST_WAIT;
          end
        end
        default: state_d = ST_IDLE;
      endcase
    end
  end

  // Job lanes of the running pass; a lane leaves after its output is taken or at its abort.
  always_comb begin
    lane_act_d = lane_act_o;
    if (kill_i) begin
      lane_act_d = '0;
    end else if (kill_half_i) begin
      lane_act_d = live_after_i;
    end else if (promote_o) begin
      lane_act_d = nxt_lanes_i;
    end else if (off_set_i || jn_i) begin
      lane_act_d = cont_o | (jn_i ? nxt_lanes_i : '0);
    end else if (cmd_to_cur_i) begin
      lane_act_d = cmd_lanes_i;
    end else if (pres_fire_i && keccak_i) begin
      lane_act_d = sqz_repeat_i ? lane_act_o : '0;
    end else if (sqz_fire_i && (state_o == ST_PRESENT) && !keccak_i) begin
      lane_act_d = w32_i ? (lane_act_o & ~(fin_lanes_o & sqz_taken_i)) : '0;
    end
  end

  // Round counter: SHA-2 rounds 0..N-1 from a block start; Keccak rounds 0..23 (an
  // overlapped Keccak start runs its round 0 in the promotion cycle).
  assign rnd_inc = rnd_o + 1'b1;

  always_comb begin
    rnd_d = rnd_o;
    if (kill_i || to_init_o || cmd_to_cur_i || ctl_o.sha_start) begin
      rnd_d = '0;
    end else if (ctl_o.sha_round) begin
      rnd_d = rnd_inc;
    end else if (ctl_o.kec_round) begin
      rnd_d = (rnd_o == RND_KEC_LAST) ? '0 : rnd_inc;
    end
  end

  assign rnd_last_o = w32_i ? RND_SHA256_LAST : RND_SHA512_LAST;
  assign rnd_upd    = w32_i ? RND_SHA256_UPD : RND_SHA512_UPD;

  // ---------------------------------------------------------------------------------------
  // Datapath operations of this cycle (one-hot per register group, see hce_core_chk). They
  // are decoded from the state register and registered flags; abort_i and zeroize_i reach
  // the sequencer and the handshakes at once, but the datapath through zero_i and
  // zero_half_i a cycle later, so that no port input starts a path through the round logic.
  // The squeeze unit's capture handshake selects the round of a squeeze permutation or of
  // the next Keccak pass in ST_PRESENT.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    ctl_o = '0;
    unique case (state_o)
      // Zeroization, in the idle state that it entered.
      ST_IDLE: begin
        ctl_o.zero_bank  = zero_i;
        ctl_o.zero_chain = zero_i;
      end
      ST_INIT: begin
        ctl_o.zero_bank = keccak_i && (init_i == CINIT_IV);
        ctl_o.iv_load   = !keccak_i && (init_i == CINIT_IV);
      end
      ST_LOAD: begin
        ctl_o.state_wr = st_fire_i;
        ctl_o.iv_load  = !keccak_i && ld_set_rdy_i;
      end
      ST_WAIT: begin
        ctl_o.sha_start = !keccak_i && blk_rdy_o;
        ctl_o.kec_round = keccak_i && blk_rdy_o;
        ctl_o.absorb    = keccak_i && blk_rdy_o;
      end
      // A pass started in overlap loads its IV into the chaining registers once the previous
      // state has been captured; until then its rounds stop before the chaining update.
      ST_SHA_RUN: begin
        ctl_o.sha_round = !sha_stall;
        ctl_o.chain_upd = !sha_stall && (rnd_o >= rnd_upd);
        ctl_o.iv_load   = iv_half_i != '0;
      end
      ST_SHA_UPD: begin
        ctl_o.chain_upd  = 1'b1;
        ctl_o.sha_start  = ovl_sha_go_o || bnd_go_i;
        ctl_o.start_next = bnd_go_i;
      end
      ST_KEC_RUN: begin
        ctl_o.kec_round = 1'b1;
      end
      // The squeeze permutation's round 0 runs on every request for more output; a parity
      // error ends the pass in the sequencer, and that round's result is never read. The next
      // Keccak pass's round 0 runs on its first block alone.
      ST_PRESENT: begin
        ctl_o.kec_round = keccak_i && pres_fire_i && (sqz_more_i || ovl_kec_o);
        ctl_o.absorb    = ovl_kec_o;
        ctl_o.kec_clear = ovl_kec_o;
      end
      default: ;
    endcase
  end

  // Blocks taken by the sequencer's starts.
  always_comb begin
    if (ovl_sha_o || ovl_kec_o) begin
      buf_take_o = nxt_lanes_i;
    end else if (bnd_take_i) begin
      buf_take_o = cont_o | (jn_i ? nxt_lanes_i : '0);
    end else if ((state_o == ST_WAIT) && ctl_o.sha_start) begin
      buf_take_o = lane_act_o | (jn_i ? nxt_lanes_i : '0);
    end else if (ctl_o.absorb && !ctl_o.kec_clear) begin
      buf_take_o = lane_act_o;
    end else begin
      buf_take_o = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_o    <= ST_IDLE;
      lane_act_o <= '0;
      rnd_o      <= '0;
    end else begin
      state_o    <= state_d;
      lane_act_o <= lane_act_d;
      rnd_o      <= rnd_d;
    end
  end

  // Final blocks: of the block in the bank (blk_fin_q) and taken so far (fin_taken_q).
  always_comb begin
    blk_fin_d   = blk_fin_q;
    fin_taken_d = fin_taken_q;
    if (kill_i || cmd_to_cur_i || (promote_o && (buf_take_o == '0))) begin
      blk_fin_d   = '0;
      fin_taken_d = '0;
    end else if (promote_o) begin
      blk_fin_d   = buf_final_i & buf_take_o;
      fin_taken_d = buf_final_i & buf_take_o;
    end else if (noblk_go) begin
      blk_fin_d   = lane_act_o;
      fin_taken_d = lane_act_o;
    end else if (buf_take_o != '0) begin
      blk_fin_d   = buf_final_i & buf_take_o;
      fin_taken_d = (fin_taken_q & ~(jn_i ? nxt_lanes_i : '0)) | (buf_final_i & buf_take_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_fin_q   <= '0;
      fin_taken_q <= '0;
    end else begin
      blk_fin_q   <= blk_fin_d;
      fin_taken_q <= fin_taken_d;
    end
  end

endmodule

`default_nettype wire
