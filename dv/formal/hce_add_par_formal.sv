// Formal and simulation wrapper of the core's predicted adder-sum parity (doc/core.rst, "Parity").
//
// Function: drives hce_add_prefix, hce_sha2_round, hce_sha2_sched and hce_core_chain from free
// inputs and checks, in every cycle, that each predicted half parity (operand term XOR carry
// term) equals the parity of that half of the sum, in 64-bit and split (bit 32) modes, and that
// the adder's sum is a + b (per 32-bit part when split). For the chaining registers it checks
// that, from a zeroization on, every word half's stored parity agrees with its data (bad_o is
// 0) under any sequence of operations without an injection, and that a word half written with
// an injection (a parity or a data bit flip, applied while the registers agree) disagrees in
// the next cycle. The chaining registers' operations obey their contract (at most one of
// zero_i, iv_load_i, wr_i and upd_i; a word index below 8; one injection word) out of reset;
// zero_i is forced while rst_ni is low, so the registers start from a known state.
// Used by dv/formal/add_par.sby (inputs free, reset in the first cycle) and by the Verilator
// unit test dv/engine/test_add_parity.py (inputs driven at random and at the corners).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_add_par_formal #(
    // 1: also the chaining registers' agreement and injection properties (sequential), 0:
    // the adders' properties only (combinational; one cycle decides them)
    parameter bit CheckChain = 1'b1
) (
    input wire logic clk_i,  // clock
    input wire logic rst_ni,  // reset, active low: zeroizes the chaining registers
    // Adder
    input wire logic [hce_pkg::LANE_W-1:0] add_a_i,  // first operand
    input wire logic [hce_pkg::LANE_W-1:0] add_b_i,  // second operand
    input wire logic add_split_i,  // carry split at bit 32
    // Round and schedule operands
    input wire logic [7:0][hce_pkg::LANE_W-1:0] rnd_i,  // a, b, c, e, f, g, pre, dpre
    input wire logic [7:0][hce_pkg::LANE_W-1:0] sch_i,  // w0, w1, w9, w14, pre_w, h, d, K
    input wire logic w32_sig_i,  // 32-bit Sigma functions
    input wire logic w32_add_i,  // carries split at bit 32 (round and schedule)
    // Chaining registers
    input wire logic zero_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_load_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] iv_i,
    input wire logic wr_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] wr_idx_i,
    input wire logic [hce_pkg::LANE_W-1:0] wr_data_i,
    input wire logic upd_i,
    input wire logic [hce_pkg::LANE_W-1:0] var_a_i,
    input wire logic [hce_pkg::LANE_W-1:0] var_e_i,
    input wire logic w32_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] half_act_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_half_i,
    input wire hce_core_pkg::par_arm_t inj_i,
    // Observed state, for the unit test's driver
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_core_pkg::JOB_LANES-1:0] bad_o,
    output logic inj_hit_o,  // the armed injection is applied at this edge
    output logic [hce_pkg::LANE_W-1:0] add_sum_o,
    output logic [1:0] add_cy_par_o
);

  import hce_core_pkg::par_halves;
  import hce_core_pkg::sum_par_t;

  localparam int unsigned W = hce_pkg::LANE_W;
  localparam int unsigned HW = hce_core_pkg::HALF_W;
  localparam int unsigned NH = hce_core_pkg::CHAIN_HALF;

  // ---- adder ------------------------------------------------------------------------------
  logic [W-1:0] add_sum;
  logic [  1:0] add_cy_par;
  logic [W-1:0] add_ref;  // a + b, per part when split
  logic [  1:0] add_par_pred;  // the operands' half parities and the carries'

  hce_add_prefix u_add (
      .a_i     (add_a_i),
      .b_i     (add_b_i),
      .split_i (add_split_i),
      .sum_o   (add_sum),
      .cy_par_o(add_cy_par)
  );

  assign add_ref = add_split_i ?
      {add_a_i[W-1:HW] + add_b_i[W-1:HW], add_a_i[HW-1:0] + add_b_i[HW-1:0]} :
      add_a_i + add_b_i;
  assign add_par_pred = par_halves(add_a_i) ^ par_halves(add_b_i) ^ add_cy_par;
  assign add_sum_o = add_sum;
  assign add_cy_par_o = add_cy_par;

  // ---- round and schedule -----------------------------------------------------------------
  logic     [W-1:0] rnd_a;
  logic     [W-1:0] rnd_e;
  sum_par_t         rnd_a_par;
  sum_par_t         rnd_e_par;
  logic     [W-1:0] sch_w;
  logic     [W-1:0] sch_pre;
  logic     [W-1:0] sch_dpre;
  sum_par_t         sch_w_par;
  sum_par_t         sch_pre_par;
  sum_par_t         sch_dpre_par;

  hce_sha2_round u_round (
      .a_i      (rnd_i[0]),
      .b_i      (rnd_i[1]),
      .c_i      (rnd_i[2]),
      .e_i      (rnd_i[3]),
      .f_i      (rnd_i[4]),
      .g_i      (rnd_i[5]),
      .pre_i    (rnd_i[6]),
      .dpre_i   (rnd_i[7]),
      .w32_sig_i(w32_sig_i),
      .w32_add_i(w32_add_i),
      .a_o      (rnd_a),
      .e_o      (rnd_e),
      .a_par_o  (rnd_a_par),
      .e_par_o  (rnd_e_par)
  );

  hce_sha2_sched u_sched (
      .w0_i      (sch_i[0]),
      .w1_i      (sch_i[1]),
      .w9_i      (sch_i[2]),
      .w14_i     (sch_i[3]),
      .pre_w_i   (sch_i[4]),
      .pre_h_i   (sch_i[5]),
      .pre_d_i   (sch_i[6]),
      .k_i       (sch_i[7]),
      .w32_sig_i (w32_sig_i),
      .w32_add_i (w32_add_i),
      .w_new_o   (sch_w),
      .pre_o     (sch_pre),
      .dpre_o    (sch_dpre),
      .w_par_o   (sch_w_par),
      .pre_par_o (sch_pre_par),
      .dpre_par_o(sch_dpre_par)
  );

  // ---- chaining registers -----------------------------------------------------------------
  logic                                            chain_zero;
  logic     [                       NH-1:0][W-1:0] chain_a;
  logic     [                       NH-1:0][W-1:0] chain_e;
  logic     [                        W-1:0]        sum_a;
  logic     [                        W-1:0]        sum_e;
  sum_par_t                                        sum_par_a;
  sum_par_t                                        sum_par_e;
  logic                                            inj_hit0;
  logic                                            inj_hit1;
  logic     [hce_core_pkg::CHAIN_WORDS-1:0][  1:0] chain_bad;

  assign chain_zero = zero_i || !rst_ni;

  hce_core_chain u_chain (
      .clk_i      (clk_i),
      .zero_i     (chain_zero),
      .iv_load_i  (iv_load_i),
      .iv_i       (iv_i),
      .wr_i       (wr_i),
      .wr_idx_i   (wr_idx_i),
      .wr_data_i  (wr_data_i),
      .upd_i      (upd_i),
      .var_a_i    (var_a_i),
      .var_e_i    (var_e_i),
      .w32_i      (w32_i),
      .half_act_i (half_act_i),
      .zero_half_i(zero_half_i),
      .chain_a_o  (chain_a),
      .chain_e_o  (chain_e),
      .sum_a_o    (sum_a),
      .sum_e_o    (sum_e),
      .sum_par_a_o(sum_par_a),
      .sum_par_e_o(sum_par_e),
      .inj_i      (inj_i),
      .inj_hit0_o (inj_hit0),
      .inj_hit1_o (inj_hit1),
      .bad_o      (chain_bad)
  );

  assign bad_o = chain_bad;
  assign inj_hit_o = inj_hit0;

  // Cycles after the first edge out of reset (the registers were zeroized at an edge before),
  // whether an injection was applied since the last zeroization, and whether one was applied
  // at the last edge.
  logic seen_q;
  logic hit_seen_q;
  logic hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : seen_reg
    if (!rst_ni) begin
      seen_q     <= 1'b0;
      hit_seen_q <= 1'b0;
      hit_q      <= 1'b0;
    end else begin
      seen_q     <= 1'b1;
      hit_seen_q <= (hit_seen_q && !chain_zero) || inj_hit0;
      hit_q      <= inj_hit0 && !chain_zero;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle of every trace.
  hce_formal_init u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .on_o  ()
  );
`endif

  // ---- contract of the chaining registers -------------------------------------------------
  if (CheckChain) begin : gen_chain_chk
    m_chain_ops :
    assume property (@(posedge clk_i)
      !rst_ni || ((32'(zero_i) + 32'(iv_load_i != '0) + 32'(wr_i) + 32'(upd_i)) <= 32'd1));
    m_chain_idx :
    assume property (@(posedge clk_i) !rst_ni || !wr_i || (wr_idx_i < hce_pkg::LANE_IDX_W'(8)));
    m_inj_one :
    assume property (@(posedge clk_i) !rst_ni || !inj_i.arm1);
    // An injection is armed only while the registers agree with their parity, so that the
    // flipped half is the only disagreeing one.
    m_inj_clean :
    assume property (@(posedge clk_i) !rst_ni || !inj_i.arm0 || (seen_q && (chain_bad == '0)));
  end

  // ---- properties -------------------------------------------------------------------------
  a_add_sum :
  assert property (@(posedge clk_i) add_sum == add_ref);
  a_add_par :
  assert property (@(posedge clk_i) par_halves(add_sum) == add_par_pred);
  a_rnd_a_par :
  assert property (@(posedge clk_i) par_halves(rnd_a) == (rnd_a_par.op ^ rnd_a_par.cy));
  a_rnd_e_par :
  assert property (@(posedge clk_i) par_halves(rnd_e) == (rnd_e_par.op ^ rnd_e_par.cy));
  a_sch_w_par :
  assert property (@(posedge clk_i) par_halves(sch_w) == (sch_w_par.op ^ sch_w_par.cy));
  a_sch_pre_par :
  assert property (@(posedge clk_i) par_halves(sch_pre) == (sch_pre_par.op ^ sch_pre_par.cy));
  a_sch_dpre_par :
  assert property (@(posedge clk_i) par_halves(sch_dpre) == (sch_dpre_par.op ^ sch_dpre_par.cy));
  a_chain_sum_a_par :
  assert property (@(posedge clk_i) par_halves(sum_a) == (sum_par_a.op ^ sum_par_a.cy));
  a_chain_sum_e_par :
  assert property (@(posedge clk_i) par_halves(sum_e) == (sum_par_e.op ^ sum_par_e.cy));
  if (CheckChain) begin : gen_chain_props
    a_chain_agree :
    assert property (@(posedge clk_i) !seen_q || hit_seen_q || (chain_bad == '0));
    a_chain_inj_seen :
    assert property (@(posedge clk_i) !seen_q || !hit_q || (chain_bad != '0));
  end

  // inj_hit1 stays 0 (arm1 is never set); chain_a/e are read through bad_o.
  logic unused_obs;
  assign unused_obs = ^{inj_hit1, chain_a, chain_e};

endmodule

`default_nettype wire
