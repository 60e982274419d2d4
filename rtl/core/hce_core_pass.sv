// Pass configuration and second chaining register set control of the unified hash core.
//
// Function: holds the waiting pass's command (second configuration register) and the running
// pass's configuration (function, job lanes, rate, start, word size and its datapath copies),
// the lanes whose words drop after an abort, the delayed zeroization flags and the running
// pass's parity error. Decides which pass the second chaining register set (hce_core_set)
// serves (the running pass in ST_INIT or ST_LOAD with a midstate or restore start, else the
// waiting SHA-2 pass), which source fills which halves, and keeps the set's fill state.
// Latency: registers one cycle; the set's fill decode and the midstate and restore readies
// are combinational on the registers and the abort and zeroize inputs.
// Handshakes: mid_core and ctx_core ready (valid from the ports).

`default_nettype none

module hce_core_pass (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Pass commands
    input wire hce_pkg::core_cmd_t cmd_i,  // command on the port
    input wire logic cmd_fire_i,  // command accepted
    input wire logic cmd_to_cur_i,  // ... into the running pass on the idle core
    // Sequencer events
    input wire hce_core_pkg::core_seq_e state_i,  // sequencer state
    input wire logic promote_i,  // the waiting pass becomes the running pass
    input wire logic jn_i,  // the waiting pass joins the running pass
    input wire logic kill_i,  // the running pass ends
    input wire logic [hce_core_pkg::JOB_LANES-1:0] lane_act_i,  // running job lanes
    // Aborts and zeroization
    input wire logic [hce_core_pkg::JOB_LANES-1:0] abort_i,
    input wire logic abort_any_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] own_kill_i,  // aborted halves
    input wire logic zeroize_i,
    // Offer and chaining load state (hce_core_join)
    input wire logic off_valid_i,  // a previous state is offered
    input wire logic [hce_core_pkg::JOB_LANES-1:0] off_set_i,  // offered halves in the set
    input wire logic [hce_core_pkg::JOB_LANES-1:0] off_set_d_i,  // ... next cycle
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_pend_i,  // halves owed an initial value
    input wire logic [hce_core_pkg::JOB_LANES-1:0] set_swap_i,  // offered state moves into the set
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_half_i,  // chaining halves loaded
    input wire logic iv_from_set_i,  // ... from the set
    input wire logic iv_load_i,  // datapath loads the chaining registers
    // Parity errors of this cycle
    input wire logic par_err_i,  // bank lane check
    input wire logic [hce_core_pkg::JOB_LANES-1:0] reg_err_i,  // registered checks
    // Midstate and context restore handshakes
    input wire logic mid_valid_i,
    output logic mid_ready_o,
    input wire logic ctx_valid_i,
    output logic ctx_ready_o,
    input wire logic ctx_last_i,  // the restore word is the state's last
    // Waiting pass
    output logic nxt_valid_o,
    output hce_pkg::core_cmd_t nxt_o,  // its command, with the lanes left by aborts
    output logic nxt_keccak_o,
    output logic nxt_w32_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] nxt_halves_o,  // its chaining halves
    output logic nxt_set_rdy_o,  // its initial value is in the set
    output logic nxt_valid_d_o,  // the waiting pass in the next cycle
    output logic [hce_core_pkg::JOB_LANES-1:0] nxt_lanes_d_o,
    output logic nxt_w32_d_o,
    // Running pass
    output hce_pkg::core_alg_e alg_o,
    output hce_pkg::core_alg_e alg_hi_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] lanes_o,
    output logic [hce_pkg::LANE_IDX_W-1:0] rate_o,
    output hce_pkg::core_init_e init_o,
    output logic noblk_o,  // Keccak pass with no block (OP_SQUEEZE)
    output logic keccak_o,
    output logic w32_o,
    output logic w32_d_o,  // ... in the next cycle
    output logic [hce_core_pkg::W32_COPIES-1:0] w32_rep_o,  // copies of w32_o, one per group
    output logic [hce_core_pkg::JOB_LANES-1:0] pass_err_o,  // a check failed in this pass
    // Aborted lanes and zeroization
    output logic [hce_core_pkg::JOB_LANES-1:0] flush_o,  // lanes whose words drop
    output logic [hce_core_pkg::JOB_LANES-1:0] flush_d_o,  // ... in the next cycle
    output logic zero_o,  // zeroize the bank and chaining registers in this cycle
    output logic [hce_core_pkg::JOB_LANES-1:0] zero_half_o,  // zeroize these halves
    // Second chaining register set
    output logic [hce_core_pkg::JOB_LANES-1:0] set_zero_o,  // clear these halves now
    output logic [hce_core_pkg::JOB_LANES-1:0] set_tgt_halves_o,  // halves of the pass served
    output logic [hce_core_pkg::JOB_LANES-1:0] set_fill_iv_o,  // halves taking the IV table
    output logic [hce_core_pkg::JOB_LANES-1:0] set_fill_mid_o,  // ... the midstate
    output logic [hce_core_pkg::JOB_LANES-1:0] set_fill_wr_o,  // ... one restore word
    output logic kec_ld_o,  // a Keccak restore takes context words into the bank
    output logic ld_set_rdy_o  // ST_LOAD: the running pass's value is in the set
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  logic nxt_valid_d;
  logic [JOB_LANES-1:0] nxt_lanes_d;
  logic cmd_w32;  // the command on the port is SHA-224/256
  logic w32_ld;  // word size of the pass being loaded
  logic [JOB_LANES-1:0] flush_d;
  logic [JOB_LANES-1:0] set_full_d;
  logic [JOB_LANES-1:0] set_full_q;  // halves of the set that hold a value
  logic set_w32_q;  // the format the set's value was written for
  logic [JOB_LANES-1:0] set_kill;  // halves of the set that this cycle's abort ends
  logic set_need_cur;  // the running pass waits in ST_INIT or ST_LOAD for its value
  logic set_tgt_ok;  // a pass waits for a value and its halves are free
  core_init_e set_tgt_init;
  logic set_tgt_w32;
  logic [JOB_LANES-1:0] set_done;  // halves that become full this cycle
  logic [JOB_LANES-1:0] set_used;  // halves loaded into the chaining registers this cycle
  logic kec_ld_pend;  // a Keccak restore is running or about to

  // ---------------------------------------------------------------------------------------
  // Waiting pass. It loses the lanes an abort names (a whole-core pass is lane 0's).
  // ---------------------------------------------------------------------------------------
  assign cmd_w32 = (cmd_i.alg == CALG_SHA224) || (cmd_i.alg == CALG_SHA256);
  assign nxt_keccak_o = nxt_o.alg == CALG_KECCAK;
  assign nxt_w32_o = (nxt_o.alg == CALG_SHA224) || (nxt_o.alg == CALG_SHA256);

  always_comb begin
    nxt_lanes_d = nxt_o.lanes & ~(nxt_w32_o ? abort_i : {JOB_LANES{abort_i[0]}});
    nxt_valid_d = nxt_valid_o && (nxt_lanes_d != '0) && !zeroize_i && !promote_i && !jn_i;
    if (cmd_fire_i && !cmd_to_cur_i) begin
      nxt_valid_d = 1'b1;
      nxt_lanes_d = cmd_i.lanes;
    end
  end

  // The waiting pass and the running pass's word size as they will be in the next cycle (the
  // block buffer's registered word readies are decided from them).
  assign nxt_valid_d_o = nxt_valid_d;
  assign nxt_lanes_d_o = nxt_lanes_d;
  assign nxt_w32_d_o = (cmd_fire_i && !cmd_to_cur_i) ? cmd_w32 : nxt_w32_o;
  assign w32_d_o = (cmd_to_cur_i || promote_i) ? w32_ld : w32_o;

  // -----------------------------------------------------------------------------------------
  // Second chaining register set. It serves the oldest pass that needs an initial value there:
  // the running pass in ST_INIT or ST_LOAD (CINIT_MIDSTATE, CINIT_RESTORE), else the waiting
  // SHA-2 pass (any start but CINIT_KEEP). A value is written once its halves are free: not
  // full, not being cleared, not owed to the chaining registers by the running pass (which
  // empties them after the previous capture). The IV table fills it in one cycle, the
  // midstate port in one cycle, restore words one per cycle. A running Keccak restore takes
  // the context words first (they arrive in command order).
  // -----------------------------------------------------------------------------------------
  assign nxt_halves_o = nxt_w32_o ? nxt_o.lanes : '1;
  assign nxt_set_rdy_o = ((set_full_q & nxt_halves_o) == nxt_halves_o) &&
                         ((off_set_i & nxt_halves_o) == '0) &&
                         ((iv_pend_i & nxt_halves_o) == '0);
  assign set_need_cur = ((state_i == ST_INIT) || (state_i == ST_LOAD)) && !keccak_o &&
                        ((init_o == CINIT_MIDSTATE) || (init_o == CINIT_RESTORE));
  assign kec_ld_o = (state_i == ST_LOAD) && keccak_o && (init_o == CINIT_RESTORE) && !kill_i;
  assign kec_ld_pend = ((state_i == ST_INIT) || (state_i == ST_LOAD)) && keccak_o &&
                       (init_o == CINIT_RESTORE);

  always_comb begin
    if (set_need_cur) begin
      set_tgt_halves_o = w32_o ? lane_act_i : '1;
      set_tgt_init     = init_o;
      set_tgt_w32      = w32_o;
    end else begin
      set_tgt_halves_o = nxt_halves_o;
      set_tgt_init     = nxt_o.init;
      set_tgt_w32      = nxt_w32_o;
    end
  end

  assign set_tgt_ok = (set_need_cur || (nxt_valid_o && !nxt_keccak_o &&
                                        (nxt_o.init != CINIT_KEEP) && !kec_ld_pend)) &&
                      ((set_tgt_halves_o & (set_full_q | set_zero_o | iv_pend_i)) == '0) &&
                      !abort_any_i && !zeroize_i;
  assign set_fill_iv_o = (set_tgt_ok && !set_need_cur && (set_tgt_init == CINIT_IV)) ?
                         set_tgt_halves_o : '0;
  assign mid_ready_o = set_tgt_ok && (set_tgt_init == CINIT_MIDSTATE);
  assign set_fill_mid_o = (mid_valid_i && mid_ready_o) ? set_tgt_halves_o : '0;
  assign ctx_ready_o = kec_ld_o || (set_tgt_ok && (set_tgt_init == CINIT_RESTORE));
  assign set_fill_wr_o = (ctx_valid_i && ctx_ready_o && !kec_ld_o) ? set_tgt_halves_o : '0;
  assign set_done = set_fill_iv_o | set_fill_mid_o | (ctx_last_i ? set_fill_wr_o : '0);
  assign set_kill = zeroize_i ? '1 : (set_w32_q ? abort_i : {JOB_LANES{abort_i[0]}});
  // Emptied when loaded into the chaining registers; a pass that starts through ST_INIT with
  // its IV (or CINIT_KEEP) takes the IV table and drops an IV written for it.
  assign set_used = ((state_i == ST_INIT) && !keccak_o &&
                     ((init_o == CINIT_IV) || (init_o == CINIT_KEEP))) ? '1 :
                    ((iv_load_i && iv_from_set_i) ? iv_half_i : '0);
  // A half that holds an offered state (off_set_i) stays full until the capture.
  assign set_full_d = ((set_full_q | set_done) & ~(set_used & ~set_swap_i) & ~set_kill) &
                      ~(off_set_i & ~off_set_d_i);
  assign ld_set_rdy_o = ((set_full_q & set_tgt_halves_o) == set_tgt_halves_o) && set_need_cur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_full_q <= '0;
      set_w32_q  <= 1'b0;
      set_zero_o <= '0;
    end else begin
      set_full_q <= set_full_d;
      set_zero_o <= set_kill;
      if ((set_fill_iv_o | set_fill_mid_o | set_fill_wr_o) != '0) begin
        set_w32_q <= set_tgt_w32;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_o <= 1'b0;
    end else begin
      nxt_valid_o <= nxt_valid_d;
    end
  end

  // Waiting pass: the command, with the lanes left by aborts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_o <= '0;
    end else begin
      if (cmd_fire_i && !cmd_to_cur_i) begin
        nxt_o <= cmd_i;
      end
      nxt_o.lanes <= nxt_lanes_d;
    end
  end

  // Running pass: from the command on an idle core or from the waiting pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alg_o    <= CALG_SHA256;
      alg_hi_o <= CALG_SHA256;
      lanes_o  <= 2'b01;
      rate_o   <= '0;
      init_o   <= CINIT_IV;
      noblk_o  <= 1'b0;
      keccak_o <= 1'b0;
      w32_o    <= 1'b0;
    end else if (cmd_to_cur_i) begin
      alg_o    <= cmd_i.alg;
      alg_hi_o <= cmd_i.alg_hi;
      lanes_o  <= cmd_i.lanes;
      rate_o   <= cmd_i.rate_lanes;
      init_o   <= cmd_i.init;
      noblk_o  <= cmd_i.noblk && (cmd_i.alg == CALG_KECCAK);
      keccak_o <= (cmd_i.alg == CALG_KECCAK);
      w32_o    <= cmd_w32;
    end else if (promote_i) begin
      alg_o    <= nxt_o.alg;
      alg_hi_o <= nxt_o.alg_hi;
      lanes_o  <= nxt_o.lanes;
      rate_o   <= nxt_o.rate_lanes;
      init_o   <= nxt_o.init;
      noblk_o  <= nxt_o.noblk && nxt_keccak_o;
      keccak_o <= nxt_keccak_o;
      w32_o    <= nxt_w32_o;
    end else if (jn_i) begin
      // A job lane joins: its function; the pass's word size and format are unchanged.
      lanes_o <= lanes_o | nxt_o.lanes;
      if (nxt_o.lanes[0]) begin
        alg_o <= nxt_o.alg;
      end
      if (nxt_o.lanes[1]) begin
        alg_hi_o <= nxt_o.alg_hi;
      end
    end
  end

  // Copies of the word-size flag for the datapath: the carry split and the 32-bit rotations
  // reach every adder and Sigma function of the round, the schedule and the chaining update;
  // each group has its own register, kept apart in synthesis (keep), so that no one register
  // drives a buffer tree into the round's critical path.
  assign w32_ld = cmd_to_cur_i ? cmd_w32 : nxt_w32_o;

  for (genvar k = 0; k < W32_COPIES; k++) begin : gen_w32_rep
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w32_rep_o[k] <= 1'b0;
      end else if (cmd_to_cur_i || promote_i) begin
        w32_rep_o[k] <= w32_ld;
      end
    end
  end : gen_w32_rep

  // A parity error in the cycle of an overlapped start belongs to the previous pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_err_o <= '0;
    end else if (kill_i || cmd_to_cur_i || promote_i) begin
      pass_err_o <= '0;
    end else begin
      pass_err_o <= (pass_err_o | {JOB_LANES{par_err_i}} | reg_err_i) & ~(jn_i ? nxt_o.lanes : '0);
    end
  end

  // Lanes whose words are dropped: from their abort to the next command with that lane.
  always_comb begin
    flush_d = flush_o | abort_i;
    if (zeroize_i) begin
      flush_d = '1;
    end else if (cmd_fire_i) begin
      flush_d = flush_d & ~cmd_i.lanes;
    end
  end

  assign flush_d_o = flush_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_o     <= '0;
      zero_o      <= 1'b0;
      zero_half_o <= '0;
    end else begin
      flush_o     <= flush_d;
      zero_o      <= zeroize_i;
      zero_half_o <= own_kill_i | (off_valid_i ? abort_i : '0);
    end
  end

endmodule

`default_nettype wire
