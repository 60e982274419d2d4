// Lane join and offer control of the unified hash core.
//
// Function: offers final states to the squeeze unit (in ST_PRESENT from the bank or the
// chaining registers, or a previous pass's or finished lane's state from the chaining
// registers or the second set while the running pass goes on) and decides the per-lane job
// boundaries of a SHA-224/256 pass: a going-on lane's next block start, a finished lane's
// offer beside it and a waiting one-lane pass that joins in its halves from the second set.
// Keeps the offered lanes, their parity errors and the halves owed an initial value, and
// selects the halves each block start loads and the halves the chaining registers load.
// Latency: offer registers one cycle; the offer, the capture events and the join decisions
// are combinational. The datapath decisions (bnd_go_o, jn_go) read registers only.
// Handshakes: core_sqz valid/ready per job lane.

`default_nettype none

module hce_core_join (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Running pass (hce_core_pass, hce_core_seq)
    input wire hce_core_pkg::core_seq_e state_i,
    input wire logic keccak_i,
    input wire logic w32_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] rate_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] lane_act_i,  // job lanes still running
    input wire logic [hce_core_pkg::JOB_LANES-1:0] cont_i,  // lanes that go on after this block
    input wire logic [hce_core_pkg::JOB_LANES-1:0] fin_lanes_i,  // final block in the bank
    input wire logic fin_any_i,
    input wire logic blk_rdy_i,  // every running lane has a complete block
    input wire logic sha_start_i,  // datapath block start of this cycle
    input wire logic iv_load_i,  // datapath loads the chaining registers
    input wire logic ovl_sha_go_i,  // overlapped SHA-2 start (registers only)
    input wire logic ovl_sha_i,  // ... taken by the sequencer
    // Waiting pass and second set (hce_core_pass, hce_core_seq)
    input wire logic nxt_valid_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] nxt_lanes_i,
    input wire hce_pkg::core_init_e nxt_init_i,
    input wire logic nxt_w32_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] nxt_halves_i,
    input wire logic nxt_set_rdy_i,  // its initial value is in the set
    input wire logic nxt_rdy_i,  // its first block is complete
    input wire logic [hce_core_pkg::JOB_LANES-1:0] set_tgt_halves_i,  // halves the set serves
    // Aborts and zeroization
    input wire logic abort_any_i,
    input wire logic zeroize_i,
    input wire logic kill_i,  // the running pass ends
    input wire logic [hce_core_pkg::JOB_LANES-1:0] own_kill_i,  // aborted halves
    // Parity
    input wire logic [hce_core_pkg::JOB_LANES-1:0] pass_err_i,  // a check failed in this pass
    input wire logic par_err_i,  // bank lane check of this cycle
    input wire logic [hce_core_pkg::JOB_LANES-1:0] reg_err_i,  // registered checks
    input wire logic [hce_core_pkg::JOB_LANES-1:0] chain_err_i,  // this cycle's chaining checks
    input wire logic [hce_core_pkg::JOB_LANES-1:0] offer_bad_i,  // offered halves with a bad word
    // State sources
    input wire logic [hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] bank_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] chain_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] set_i,
    // Final state to the squeeze unit, one valid/ready per job lane
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_valid_o,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_ready_i,
    input wire logic core_sqz_more_i,
    output logic [hce_core_pkg::JOB_LANES-1:0] sqz_lanes_o,  // halves offered
    output logic core_sqz_w32_o,
    output logic core_sqz_keccak_o,
    output logic [hce_pkg::LANE_IDX_W-1:0] core_sqz_rate_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_err_o,
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] core_sqz_state_o,
    // Capture events
    output logic sqz_fire_o,  // any capture
    output logic [hce_core_pkg::JOB_LANES-1:0] sqz_taken_o,  // halves captured
    output logic pres_fire_o,  // capture in ST_PRESENT
    output logic sqz_repeat_o,  // the captured Keccak state is permuted again
    // Offer state
    output logic off_valid_o,  // a previous state is offered from the registers
    output logic [hce_core_pkg::JOB_LANES-1:0] off_set_o,  // offered halves in the set
    output logic [hce_core_pkg::JOB_LANES-1:0] off_set_d_o,  // ... next cycle
    output logic [hce_core_pkg::JOB_LANES-1:0] iv_pend_o,  // halves owed an initial value
    // Job boundaries and joins
    output logic bnd_go_o,  // the going-on lanes start their next block (registers only)
    output logic bnd_take_o,  // ... and the sequencer takes it
    output logic off_set_ev_o,  // a finished lane is offered while the pass goes on
    output logic jn_o,  // ... and the sequencer takes it
    output logic start_drop_o,  // the datapath's block start of this cycle is discarded
    // Datapath loads
    output logic [hce_core_pkg::JOB_LANES-1:0] set_swap_o,  // offered state moves into the set
    output logic [hce_core_pkg::JOB_LANES-1:0] set_half_o,  // halves starting from the set
    output logic [hce_core_pkg::JOB_LANES-1:0] load_half_o,  // halves loaded by a block start
    output logic [hce_core_pkg::JOB_LANES-1:0] iv_half_o,  // chaining halves loaded
    output logic iv_from_set_o  // ... from the set (else the IV table)
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  logic off_valid_d;
  logic [JOB_LANES-1:0] off_lanes_q;  // offered halves
  logic [JOB_LANES-1:0] off_lanes_d;
  logic [JOB_LANES-1:0] off_err_q;
  logic [JOB_LANES-1:0] off_err_d;
  logic [JOB_LANES-1:0] iv_pend_d;
  logic off_fire;  // capture of the offered previous state
  logic jn_ok;  // the waiting pass is one job lane that may join the running pass
  logic jn_go;  // ... and joins at this block start (registers only)

  // ---------------------------------------------------------------------------------------
  // Final state: offered in ST_PRESENT, or from the chaining registers while the next SHA-2
  // pass runs. Each job lane's offer is its own valid/ready: half l of a SHA-224/256 state is
  // lane l's; any other state is lane 0's (both halves, bit 0 alone). An abort in its cycle
  // withdraws the offers.
  // ---------------------------------------------------------------------------------------
  logic offer_ok;  // no abort or zeroization withdraws the offers in this cycle
  logic sqz_half;  // the offer is per 32-bit half (SHA-224/256)

  // A pass ends or loses a lane (hce_core kill, kill_half) only in an abort or zeroization cycle,
  // so the offers' gate is the two ports alone: no lane decode lies on the capture handshake,
  // which selects the Keccak round in ST_PRESENT.
  assign offer_ok = !abort_any_i && !zeroize_i;
  assign sqz_half = w32_i && !keccak_i;
  assign core_sqz_valid_o = !offer_ok ? '0 : (sqz_half ? sqz_lanes_o : {1'b0, sqz_lanes_o != '0});
  // The halves captured in this cycle; the state of ST_PRESENT counts as captured once all
  // its halves are taken.
  assign sqz_taken_o = sqz_half ? (core_sqz_valid_o & core_sqz_ready_i) :
                       {JOB_LANES{core_sqz_valid_o[0] && core_sqz_ready_i[0]}};
  assign sqz_fire_o = offer_ok && (sqz_half ? ((sqz_lanes_o & core_sqz_ready_i) != '0) :
                                   ((sqz_lanes_o != '0) && core_sqz_ready_i[0]));
  assign off_fire = sqz_fire_o && off_valid_o;
  assign pres_fire_o = sqz_fire_o && (state_i == ST_PRESENT) &&
                       (keccak_i || !w32_i || ((fin_lanes_i & ~sqz_taken_o) == '0));
  // A state with a parity error ends the pass even where more output was asked for: the
  // squeeze unit sends no further bytes of it.
  assign sqz_repeat_o = keccak_i && core_sqz_more_i && (core_sqz_err_o == '0);

  // Per-lane jobs: at a block boundary of a running SHA-224/256 pass (ST_SHA_UPD, the
  // going-on lanes' next block complete; or ST_WAIT when it completes) a waiting pass of job
  // lanes that do not go on starts in its halves from the second set, beside the going-on
  // lanes. A lane whose final block ends while another lane goes on is offered from the
  // chaining registers (off_set_ev_o). Both are decoded from registers for the datapath
  // (bnd_go_o, jn_go); in an abort or zeroization cycle the sequencer takes no join and no
  // offer, and a block start that it does not take is discarded (the block stays in the
  // buffer, the constant stream does not move).
  assign bnd_go_o = (state_i == ST_SHA_UPD) && (cont_i != '0) && blk_rdy_i;
  assign bnd_take_o = bnd_go_o && (!fin_any_i || (!abort_any_i && !zeroize_i));
  assign off_set_ev_o = (state_i == ST_SHA_UPD) && fin_any_i && (cont_i != '0) &&
                        !abort_any_i && !zeroize_i;
  // A lane may join in the block start where its previous job ends (or while that job's state
  // is offered): in the next cycle its half of the chaining registers takes the set's value
  // and the set takes the offered state (set_swap_o), so the rounds never wait for a capture.
  assign jn_ok = w32_i && nxt_valid_i && nxt_w32_i && ((nxt_lanes_i & cont_i) == '0) &&
                 (nxt_init_i != CINIT_KEEP) && nxt_set_rdy_i && nxt_rdy_i;
  assign jn_go = jn_ok && (bnd_go_o || ((state_i == ST_WAIT) && !keccak_i && blk_rdy_i));
  assign jn_o = jn_go && !abort_any_i && !zeroize_i && ((state_i != ST_SHA_UPD) || bnd_take_o);
  assign start_drop_o = (state_i == ST_SHA_UPD) && sha_start_i && !ovl_sha_i && !bnd_take_o;

  // Offered previous state: from an overlapped SHA-2 start to its capture; an abort of its
  // lane withdraws that half. Its error flags are complete from its first offer cycle, where
  // the squeeze unit may capture it: they take the pass's errors, this cycle's bank check and
  // the registered checks, and the chaining check of this last update step (chain_err_i),
  // which has read the old H0 and H4 into the final state and reaches reg_err_i only a cycle
  // later.
  always_comb begin
    off_lanes_d = off_lanes_q & ~own_kill_i & ~(off_fire ? sqz_taken_o : '0);
    off_valid_d = off_valid_o && (off_lanes_d != '0) && !zeroize_i;
    off_err_d   = off_err_q | (reg_err_i & off_lanes_q);
    iv_pend_d   = kill_i ? '0 : (iv_pend_o & ~own_kill_i & ~(iv_load_i ? iv_half_o : '0));
    if (ovl_sha_i) begin
      off_valid_d = 1'b1;
      off_lanes_d = w32_i ? lane_act_i : '1;
      off_err_d   = pass_err_i | {JOB_LANES{par_err_i}} | reg_err_i | chain_err_i;
      iv_pend_d   = nxt_halves_i;
    end else if (off_set_ev_o) begin
      off_valid_d = 1'b1;
      off_lanes_d = fin_lanes_i;
      off_err_d   = pass_err_i | {JOB_LANES{par_err_i}} | reg_err_i | chain_err_i;
    end
    if (jn_o) begin
      iv_pend_d = iv_pend_d | nxt_lanes_i;
    end
  end

  // Halves that start from the second set, and halves a start loads (the datapath's decode,
  // from registers).
  assign set_half_o = ovl_sha_go_i ? nxt_halves_i : (jn_go ? nxt_lanes_i : '0);
  assign load_half_o = ovl_sha_go_i ? nxt_halves_i :
                       (w32_i ? (cont_i | (jn_go ? nxt_lanes_i : '0)) : '1);

  // Chaining register loads: the IV table in ST_INIT, else the second set (ST_LOAD, and the
  // halves owed after a start from the set, once no state is offered from them). Only the
  // halves of the pass's job lanes are loaded: the half of an idle lane keeps its value (a
  // lane that joins later takes its own value from the set), so that no load writes a value
  // that no lane reads.
  assign iv_from_set_o = state_i != ST_INIT;
  // Halves whose offered state moves into the set while the set's value enters the chaining
  // registers (both register to register, in one cycle).
  // A half captured in this very cycle needs no move.
  assign set_swap_o = ((state_i == ST_SHA_RUN) && off_valid_o) ?
                      (iv_pend_o & off_lanes_q & ~off_set_o & ~sqz_taken_o) : '0;
  assign off_set_d_o = (off_set_o | set_swap_o) & off_lanes_d & {JOB_LANES{off_valid_d}};
  always_comb begin
    if (state_i == ST_SHA_RUN) begin
      iv_half_o = iv_pend_o;
    end else if (state_i == ST_LOAD) begin
      iv_half_o = set_tgt_halves_i;
    end else begin
      iv_half_o = w32_i ? lane_act_i : '1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_valid_o <= 1'b0;
      off_lanes_q <= '0;
      off_err_q   <= '0;
      iv_pend_o   <= '0;
      off_set_o   <= '0;
    end else begin
      off_valid_o <= off_valid_d;
      off_lanes_q <= off_lanes_d;
      off_err_q   <= off_err_d;
      iv_pend_o   <= iv_pend_d;
      off_set_o   <= off_set_d_o;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Offer outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    core_sqz_state_o = '0;
    if (keccak_i && !off_valid_o) begin
      for (int unsigned i = 0; i < MAX_RATE_LANES; i++) begin
        core_sqz_state_o[i] = bank_i[i];
      end
    end else begin
      for (int unsigned i = 0; i < CHAIN_WORDS; i++) begin
        for (int unsigned h = 0; h < JOB_LANES; h++) begin
          core_sqz_state_o[i][h*HALF_W+:HALF_W] = off_set_o[h] ? set_i[i][h*HALF_W+:HALF_W] :
                                                               chain_i[i][h*HALF_W+:HALF_W];
        end
      end
    end
  end

  // Offered halves: a previous state in the chaining registers and, in ST_PRESENT, the final
  // lanes of the running pass (SHA-224/256: each half is its lane's own offer).
  always_comb begin
    if ((state_i == ST_PRESENT) && keccak_i) begin
      sqz_lanes_o = '1;
    end else if (!w32_i) begin
      sqz_lanes_o = (off_valid_o || (state_i == ST_PRESENT)) ? '1 : '0;
    end else begin
      sqz_lanes_o = (off_valid_o ? off_lanes_q : '0) | ((state_i == ST_PRESENT) ? fin_lanes_i : '0);
    end
  end

  assign core_sqz_w32_o    = w32_i;
  assign core_sqz_keccak_o = keccak_i && !off_valid_o;
  assign core_sqz_rate_o   = rate_i;
  for (genvar h = 0; h < JOB_LANES; h++) begin : gen_sqz_err
    assign core_sqz_err_o[h] = offer_bad_i[h] |
                               ((off_valid_o && off_lanes_q[h]) ? off_err_q[h] :
                                (pass_err_i[h] | par_err_i | reg_err_i[h]));
  end

endmodule

`default_nettype wire
