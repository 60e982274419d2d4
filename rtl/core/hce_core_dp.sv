// Datapath of the unified hash core: state bank, SHA-2 round and schedule, Keccak round,
// chaining registers and the per-lane next-state selection.
//
// Function: each cycle performs the operations in ctl_i (hce_core_pkg::dp_ctl_t, at most one
// per register group). The bank holds the SHA-2 schedule window (lanes 0..15) and working
// variables a..h (lanes 16..23) or the 25 Keccak lanes. sha_start loads the window from the
// block buffer (halves load_half_i) and a..h from the chaining registers (in the last update
// step with the two adder outputs), or in the halves set_half_i from the second chaining
// register set (a new pass or a joining job lane), and precomputes round 0; sha_round shifts
// the window, writes W(t+16) and the new a and e, and precomputes the next round's h + K + W
// and d + h + K + W into pre_q/dpre_q (each half with a parity bit). kec_round writes
// Rnd(bank xor block) or Rnd(bank) (kec_clear: the block alone) into every lane. Each lane's
// next state is one AND-OR multiplexer over these operations (SHARMONY, section 4.1);
// zero_bank writes with no source selected. zero_half_i (a register, after a lane abort)
// clears its halves in the bank, chaining and precompute registers beside whatever the cycle
// writes to the other half. iv_load loads the chaining halves iv_half_i names from the IV
// table or the set (iv_set_i).
// Latency: one cycle per operation. Handshakes: none.

`default_nettype none

module hce_core_dp (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Control and configuration
    input wire hce_core_pkg::dp_ctl_t ctl_i,  // operations of this cycle
    input wire hce_core_pkg::dp_cfg_t cfg_i,  // configuration of the pass
    input wire logic [hce_core_pkg::W32_COPIES-1:0] w32_rep_i,  // SHA-224/256, one per group
    input wire logic [hce_core_pkg::JOB_LANES-1:0] load_half_i,  // halves a block start loads
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_half_i,  // zeroize these halves
    input wire logic [hce_core_pkg::JOB_LANES-1:0] set_half_i,  // halves a start takes from set_i
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_half_i,  // chaining halves iv_load loads
    input wire logic iv_set_i,  // iv_load from set_i (else from iv_i)
    input wire logic [hce_pkg::LANE_W-1:0] const_i,  // K of the next SHA-2 round
                                                     // or RC of this Keccak round
    // Block buffer
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] buf_i,
    // Initial value, midstate and restore words
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] iv_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] set_i,  // second set
    input wire logic [hce_pkg::LANE_IDX_W-1:0] wr_idx_i,  // word or lane index
    input wire logic [hce_pkg::LANE_W-1:0] wr_data_i,  // word or lane value
    // Parity
    input wire logic [hce_pkg::LANES-1:0] flip_i,  // injection, one-hot or zero
    input wire logic [hce_pkg::LANES-1:0] chk_en_i,  // lanes in use this cycle
    output logic par_err_o,  // a used lane is bad
    output logic [hce_pkg::LANES-1:0] lane_bad_o,  // lanes whose data and parity disagree
    input wire hce_core_pkg::par_arm_t inj_chain_i,  // pending injections, groups CHAIN and
    input wire hce_core_pkg::par_arm_t inj_pre_i,  // PRECOMP (word 0 pre_q, 1 dpre_q)
    // halves whose job lanes use the precompute written now (a kept block start's starting
    // halves, a round but the last in the running halves)
    input wire logic [hce_core_pkg::JOB_LANES-1:0] pre_use_i,
    output logic [1:0] chain_hit_o,  // {word1, word0} flip applied
    output logic [1:0] pre_hit_o,
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_core_pkg::JOB_LANES-1:0] chain_bad_o,
    output logic [1:0][hce_core_pkg::JOB_LANES-1:0] pre_bad_o,  // pre_q, dpre_q
    // State
    output logic [hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] bank_o,  // bank lanes
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] chain_o  // H0..H7
);

  import hce_pkg::LANES;
  import hce_pkg::LANE_W;
  import hce_core_pkg::*;

  typedef int unsigned index_t;  // type of the index arithmetic; genvars are cast to it

  localparam int unsigned W = LANE_W;
  localparam int unsigned NH = CHAIN_HALF;

  // Lanes written by SHA-2 operations (the schedule window and a..h), and the lanes a SHA-2
  // round only moves (window lanes 0..14, b..d, f..h).
  localparam logic [LANES-1:0] SHA2_LANE_MASK = LANES'((1 << SHA2_LANES) - 1);
  localparam logic [LANES-1:0] SHA2_ADD_MASK =
      (LANES'(1) << LANE_A) | (LANES'(1) << LANE_E) | (LANES'(1) << (SCHED_LANES - 1));
  localparam logic [LANES-1:0] SHA2_MOVE_MASK =
      LANES'((1 << (SCHED_LANES - 1)) - 1) |
      (LANES'((1 << (NH - 1)) - 1) << (LANE_A + 1)) |
      (LANES'((1 << (NH - 1)) - 1) << (LANE_E + 1));

  logic [      LANES-1:0][W-1:0] bank_q;
  logic [      LANES-1:0]        par_q;
  logic [      LANES-1:0]        lane_we;
  logic [      LANES-1:0][W-1:0] lane_d;
  logic [      LANES-1:0]        op_we;  // lanes written by this cycle's operation
  logic [      LANES-1:0]        hold_sel;  // a half zeroization keeps the lane's other half
  logic [          W-1:0]        keep_mask;  // zero in the halves being zeroized
  logic                          zero_any;
  logic [      LANES-1:0]        par_gen;  // lane parity generated from the written data
  logic [      LANES-1:0]        par_wr;  // parity of each lane's written data
  logic [      LANES-1:0][W-1:0] sha_load;  // SHA-2 block start values
  logic [      LANES-1:0][W-1:0] sha_rnd;  // SHA-2 round values
  logic [      LANES-1:0]        sha_rnd_par;  // parity of the moved SHA-2 lanes
  logic [      LANES-1:0]        wr_sel;  // Keccak restore lane
  logic [      LANES-1:0][W-1:0] kec_in;  // Keccak round input (bank, or bank xor block)
  logic [      LANES-1:0][W-1:0] kec_out;
  logic [          W-1:0]        load_mask;  // halves loaded by a block start
  logic [          W-1:0]        a_new;
  logic [          W-1:0]        e_new;
  logic [          W-1:0]        w_new;
  logic [          W-1:0]        pre_q;  // h + K + W of the current round
  logic [          W-1:0]        dpre_q;  // d + h + K + W of the current round
  logic [          W-1:0]        pre_d;
  logic [          W-1:0]        dpre_d;
  logic [          W-1:0]        pre_w;  // precompute operands
  logic [          W-1:0]        pre_h;
  logic [          W-1:0]        pre_dv;
  logic                          pre_en;
  logic [         NH-1:0][W-1:0] chain_a;
  logic [         NH-1:0][W-1:0] chain_e;
  logic [          W-1:0]        sum_a;
  logic [          W-1:0]        sum_e;
  logic [CHAIN_WORDS-1:0][W-1:0] start_vars;  // a..h loaded by sha_start
  logic [CHAIN_WORDS-1:0][W-1:0] start_old;  // ... from the chaining registers
  logic [          W-1:0]        set_mask;  // ones in the halves that start from the set
  logic [          W-1:0]        pre_h_old;  // precompute operands from the chaining registers
  logic [          W-1:0]        pre_d_old;
  logic [CHAIN_WORDS-1:0][W-1:0] chain_iv;  // what iv_load writes

  logic [  JOB_LANES-1:0]        keep_half;  // halves that are not being zeroized
  logic [  JOB_LANES-1:0]        start_par_a;  // half parities of a at a block start
  logic [  JOB_LANES-1:0]        start_par_e;  // ... of e

  assign load_mask = {{HALF_W{load_half_i[1]}}, {HALF_W{load_half_i[0]}}};
  assign keep_mask = ~{{HALF_W{zero_half_i[1]}}, {HALF_W{zero_half_i[0]}}};
  assign keep_half = ~zero_half_i;
  assign zero_any  = zero_half_i != '0;
  assign set_mask  = {{HALF_W{set_half_i[1]}}, {HALF_W{set_half_i[0]}}};
  assign chain_iv  = iv_set_i ? set_i : iv_i;

  // ---------------------------------------------------------------------------------------
  // Round logic
  // ---------------------------------------------------------------------------------------
  // Keccak round input: the rate lanes absorb the block in the round's own cycle; a new pass
  // starts from the zero state.
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      kec_in[i] = ctl_i.kec_clear ? '0 : bank_q[i];
      if (ctl_i.absorb && (i < hce_pkg::MAX_RATE_LANES) && (i < 32'(cfg_i.rate))) begin
        kec_in[i] = kec_in[i] ^ buf_i[i];
      end
    end
  end

  hce_keccak_round u_keccak (
      .state_i(kec_in),
      .rc_i   (const_i),
      .state_o(kec_out)
  );

  hce_sha2_round u_sha2 (
      .a_i   (bank_q[LANE_A]),
      .b_i   (bank_q[LANE_B]),
      .c_i   (bank_q[LANE_C]),
      .e_i   (bank_q[LANE_E]),
      .f_i   (bank_q[LANE_F]),
      .g_i   (bank_q[LANE_G]),
      .pre_i (pre_q),
      .dpre_i(dpre_q),
      .w32_sig_i(w32_rep_i[W32_RND_SIG]),
      .w32_add_i(w32_rep_i[W32_RND_ADD]),
      .a_o   (a_new),
      .e_o   (e_new)
  );

  // Precompute operands: from the buffer and chaining registers at a block start, else from
  // the bank (W(t+1) in lane 1, the next round's h is g, its d is c).
  always_comb begin
    pre_h_old = ctl_i.start_next ? chain_e[NH-2] : chain_e[NH-1];
    pre_d_old = ctl_i.start_next ? chain_a[NH-2] : chain_a[NH-1];
    if (ctl_i.sha_start) begin
      pre_w  = buf_i[0] & load_mask;
      pre_h  = (set_i[CHAIN_WORDS-1] & set_mask) | (pre_h_old & ~set_mask);
      pre_dv = (set_i[NH-1] & set_mask) | (pre_d_old & ~set_mask);
    end else begin
      pre_w  = bank_q[1];
      pre_h  = bank_q[LANE_G];
      pre_dv = bank_q[LANE_C];
    end
  end

  hce_sha2_sched u_sched (
      .w0_i     (bank_q[0]),
      .w1_i     (bank_q[1]),
      .w9_i     (bank_q[9]),
      .w14_i    (bank_q[14]),
      .pre_w_i  (pre_w),
      .pre_h_i  (pre_h),
      .pre_d_i  (pre_dv),
      .k_i      (const_i),
      .w32_sig_i(w32_rep_i[W32_SCH_SIG]),
      .w32_add_i(w32_rep_i[W32_SCH_ADD]),
      .w_new_o  (w_new),
      .pre_o    (pre_d),
      .dpre_o   (dpre_d)
  );

  assign pre_en = ctl_i.sha_start | ctl_i.sha_round | zero_any;

  // Outside a block start or round the precompute registers are not read before the next
  // block start writes them, so a half zeroization may load the masked precompute output.
  // Each half has a parity bit generated from the adder's output (group PRECOMP).
  par_hit_t inj_pre;
  par_hit_t inj_dpre;
  logic [1:0][JOB_LANES-1:0] pre_par_q;
  // An injection goes only into a precompute half that its lane's next round uses: not the
  // last round's, not an idle or finished lane's half, not a zeroized half (and the core
  // holds it back in an abort cycle, where a block start may be discarded).
  logic [JOB_LANES-1:0] pre_inj_we;
  assign pre_inj_we = pre_en ? (pre_use_i & keep_half) : '0;
  assign inj_pre    = par_hit(inj_pre_i, hce_pkg::PAR_WORD_W'(0), pre_inj_we);
  assign inj_dpre   = par_hit(inj_pre_i, hce_pkg::PAR_WORD_W'(1), pre_inj_we);
  assign pre_hit_o = {inj_pre.hit1 | inj_dpre.hit1, inj_pre.hit0 | inj_dpre.hit0};

  always_ff @(posedge clk_i) begin
    if (pre_en) begin
      pre_q        <= (pre_d & keep_mask) ^ inj_pre.mask;
      dpre_q       <= (dpre_d & keep_mask) ^ inj_dpre.mask;
      pre_par_q[0] <= par_halves(pre_d & keep_mask) ^ inj_pre.pflip;
      pre_par_q[1] <= par_halves(dpre_d & keep_mask) ^ inj_dpre.pflip;
    end
  end

  assign pre_bad_o[0] = par_halves(pre_q) ^ pre_par_q[0];
  assign pre_bad_o[1] = par_halves(dpre_q) ^ pre_par_q[1];

  // ---------------------------------------------------------------------------------------
  // Chaining registers
  // ---------------------------------------------------------------------------------------
  hce_core_chain u_chain (
      .clk_i      (clk_i),
      .zero_i     (ctl_i.zero_chain),
      .iv_load_i  ({JOB_LANES{ctl_i.iv_load}} & iv_half_i),
      .iv_i       (chain_iv),
      .wr_i       (ctl_i.state_wr && !cfg_i.keccak),
      .wr_idx_i   (wr_idx_i),
      .wr_data_i  (wr_data_i),
      .upd_i      (ctl_i.chain_upd),
      .var_a_i    (bank_q[LANE_A]),
      .var_e_i    (bank_q[LANE_E]),
      .w32_i      (w32_rep_i[W32_CHAIN]),
      .half_act_i (cfg_i.half_act),
      .zero_half_i(zero_half_i),
      .chain_a_o  (chain_a),
      .chain_e_o  (chain_e),
      .sum_a_o    (sum_a),
      .sum_e_o    (sum_e),
      .inj_i      (inj_chain_i),
      .inj_hit0_o (chain_hit_o[0]),
      .inj_hit1_o (chain_hit_o[1]),
      .bad_o      (chain_bad_o)
  );

  // Working variables at a block start: chaining registers at home, or in the last update
  // step (word 3 of each register is then the old H0/H4 and the adders give the new ones),
  // or, in the halves that start a new pass, the second chaining register set.
  always_comb begin
    for (int unsigned k = 0; k < NH; k++) begin
      start_old[k]    = chain_a[k];
      start_old[NH+k] = chain_e[k];
    end
    if (ctl_i.start_next) begin
      start_old[0]  = sum_a;
      start_old[NH] = sum_e;
      for (int unsigned k = 1; k < NH; k++) begin
        start_old[k]    = chain_a[k-1];
        start_old[NH+k] = chain_e[k-1];
      end
    end
    for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
      start_vars[k] = (set_i[k] & set_mask) | (start_old[k] & ~set_mask);
    end
  end

  // ---------------------------------------------------------------------------------------
  // State bank next-state selection
  // ---------------------------------------------------------------------------------------
  // SHA-2 block start: the window from the block buffer (inactive halves zero), the working
  // variables from the chaining registers.
  always_comb begin
    sha_load = '0;
    for (int unsigned j = 0; j < SCHED_LANES; j++) begin
      sha_load[j] = buf_i[j] & load_mask;
    end
    for (int unsigned j = 0; j < CHAIN_WORDS; j++) begin
      sha_load[LANE_A+j] = start_vars[j];
    end
  end

  // SHA-2 round: the window shifts down with W(t+16) into its top lane; a and e take the new
  // values while b..d and f..h shift. A moved lane takes its parity with it.
  always_comb begin
    sha_rnd     = bank_q;
    sha_rnd_par = par_q;
    for (int unsigned j = 0; j < SCHED_LANES - 1; j++) begin
      sha_rnd[j]     = bank_q[j+1];
      sha_rnd_par[j] = par_q[j+1];
    end
    sha_rnd[SCHED_LANES-1] = w_new;
    sha_rnd[LANE_A]        = a_new;
    sha_rnd[LANE_E]        = e_new;
    for (int unsigned j = 1; j < NH; j++) begin
      sha_rnd[LANE_A+j]     = bank_q[LANE_A+j-1];
      sha_rnd_par[LANE_A+j] = par_q[LANE_A+j-1];
      sha_rnd[LANE_E+j]     = bank_q[LANE_E+j-1];
      sha_rnd_par[LANE_E+j] = par_q[LANE_E+j-1];
    end
  end

  // Keccak restore: one lane.
  always_comb begin
    wr_sel = '0;
    if (ctl_i.state_wr && cfg_i.keccak && (wr_idx_i < hce_pkg::LANE_IDX_W'(LANES))) begin
      wr_sel[wr_idx_i] = 1'b1;
    end
  end

  // One AND-OR multiplexer per lane over the mutually exclusive operations of dp_ctl_t (one
  // level of select gates for every family, SHARMONY, section 4.1). Zeroization writes with
  // no source selected. Parity is generated from the written data except where a lane moves.
  for (genvar gi = 0; gi < LANES; gi++) begin : gen_lane_sel
    localparam int unsigned I = index_t'(gi);
    // The half zeroization's mask and the hold input come from registers: they fold into the
    // select gates and keep one level of them.
    assign op_we[I]    = ctl_i.zero_bank | ctl_i.kec_round | wr_sel[I] |
                         (SHA2_LANE_MASK[I] & (ctl_i.sha_start | ctl_i.sha_round));
    assign hold_sel[I] = zero_any & !op_we[I];
    assign lane_we[I] = op_we[I] | zero_any;
    assign lane_d[I]   = ({W{ctl_i.kec_round}} & keep_mask & kec_out[I]) |
                         ({W{ctl_i.sha_start}} & keep_mask & sha_load[I]) |
                         ({W{ctl_i.sha_round}} & keep_mask & sha_rnd[I]) |
                         ({W{wr_sel[I]}} & keep_mask & wr_data_i) |
                         ({W{hold_sel[I]}} & keep_mask & bank_q[I]);
    // A half zeroization rewrites every lane, so every lane's parity is generated afresh.
    assign par_gen[I] = !(ctl_i.sha_round && SHA2_MOVE_MASK[I]) || zero_any;
    // Lanes a, e and 15 take the SHA-2 adder outputs: their parity is stored in the write
    // cycle, from half parities of each source taken beside the lane's select gates (the
    // parity trees follow the round's and the chaining update's carry-propagate adders on the
    // parity bit's own path, not the data's). The sources are mutually exclusive, as for the
    // data (a non-exclusive select would write corrupt data and show as a parity error).
    if (SHA2_ADD_MASK[I]) begin : gen_add_par
      logic [JOB_LANES-1:0] rnd_par;  // SHA-2 round result: a, e or W(t+16)
      logic [JOB_LANES-1:0] load_par;  // block start value
      logic [JOB_LANES-1:0] kec_par;  // Keccak round result
      logic [JOB_LANES-1:0] wr_par;  // restore word
      logic [JOB_LANES-1:0] hold_par;  // the lane itself (half zeroization)
      logic [JOB_LANES-1:0] src_par;  // selected source, per half
      if (I == LANE_A) begin : gen_a
        assign rnd_par  = par_halves(a_new);
        assign load_par = start_par_a;
      end else if (I == LANE_E) begin : gen_e
        assign rnd_par  = par_halves(e_new);
        assign load_par = start_par_e;
      end else begin : gen_w
        assign rnd_par  = par_halves(w_new);
        assign load_par = par_halves(sha_load[I]);
      end
      assign kec_par = par_halves(kec_out[I]);
      assign wr_par = par_halves(wr_data_i);
      assign hold_par = par_halves(bank_q[I]);
      assign src_par   = ({JOB_LANES{ctl_i.kec_round}} & kec_par) |
                         ({JOB_LANES{ctl_i.sha_start}} & load_par) |
                         ({JOB_LANES{ctl_i.sha_round}} & rnd_par) |
                         ({JOB_LANES{wr_sel[I]}} & wr_par) |
                         ({JOB_LANES{hold_sel[I]}} & hold_par);
      assign par_wr[I] = ^(src_par & keep_half);
    end else begin : gen_data_par
      assign par_wr[I] = ^lane_d[I];
    end
  end

  // Half parities of a and e at a block start (start_vars[0] and start_vars[NH]): of the
  // chaining update's adder outputs in its last step, else of the chaining registers; in the
  // halves that start from the second set, of its words.
  logic [JOB_LANES-1:0] old_par_a;
  logic [JOB_LANES-1:0] old_par_e;

  assign old_par_a   = ctl_i.start_next ? par_halves(sum_a) : par_halves(chain_a[0]);
  assign old_par_e   = ctl_i.start_next ? par_halves(sum_e) : par_halves(chain_e[0]);
  assign start_par_a = (par_halves(set_i[0]) & set_half_i) | (old_par_a & ~set_half_i);
  assign start_par_e = (par_halves(set_i[NH]) & set_half_i) | (old_par_e & ~set_half_i);

  hce_core_bank u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lane_we_i(lane_we),
      .lane_d_i (lane_d),
      .par_wr_i (par_wr),
      .par_gen_i(par_gen),
      .par_d_i  (sha_rnd_par),
      .flip_i   (flip_i),
      .lane_q_o (bank_q),
      .par_q_o  (par_q),
      .chk_en_i (chk_en_i),
      .err_o    (par_err_o),
      .bad_o    (lane_bad_o)
  );

  assign bank_o = bank_q;
  always_comb begin
    for (int unsigned k = 0; k < NH; k++) begin
      chain_o[k]    = chain_a[k];
      chain_o[NH+k] = chain_e[k];
    end
  end

endmodule

`default_nettype wire
