// SHA-2 chaining registers H0..H7 with the two-adder serial update.
//
// Function: two four-word shift registers, chain_a (H0..H3) and chain_e (H4..H7). At rest they
// hold H in order ("home": word k of chain_a is H_k, word k of chain_e is H_{4+k}). The
// chaining update of FIPS 180-4, section 6.2.2, step 4, takes four cycles, one per upd_i:
// each cycle one adder per register adds the head word (word 3) and the working variable that
// has just become final (a for chain_a, e for chain_e: final d and h three rounds before the
// end of the block, then c and g, b and f, and a and e in the cycle after the last round),
// and the sum enters at word 0 while the others move up; after four steps both are home again.
// A half whose job lane is not active neither adds nor moves, so a finished lane keeps its
// digest in home order (half_act_i). iv_load_i loads the halves it names; wr_i writes one
// word; zero_half_i clears the halves it names, beside whatever the other half takes.
// Parity (group CHAIN, words 0..3 chain_a, 4..7 chain_e): one even-parity bit per word half,
// moved with a word that shifts, generated from the written value for the adder's sum and for
// loads; bad_o names the word halves whose data and parity disagree (registers only). inj_i
// applies a pending injection at the next write of its word half by a load, a written word or
// an update step in a half whose job lane runs (half_act_i): never into a held half or a
// zeroized one, whose value no lane reads.
// Latency: one cycle per step; sum_a_o/sum_e_o are combinational. Handshakes: none.

`default_nettype none

module hce_core_chain (
    input wire logic clk_i,  // eclk
    // Operations (at most one of iv_load, wr, zero; upd is alone as well)
    input wire logic zero_i,  // clear every word
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_load_i,  // load these halves of iv_i
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] iv_i,  // H(0)
    input wire logic wr_i,  // write one word
    input wire logic [hce_pkg::LANE_IDX_W-1:0] wr_idx_i,  // word index 0..7
    input wire logic [hce_pkg::LANE_W-1:0] wr_data_i,  // word value
    input wire logic upd_i,  // one update step
    input wire logic [hce_pkg::LANE_W-1:0] var_a_i,  // working variable a
    input wire logic [hce_pkg::LANE_W-1:0] var_e_i,  // working variable e
    input wire logic w32_i,  // split carries at bit 32
    input wire logic [hce_core_pkg::JOB_LANES-1:0] half_act_i,  // halves that update
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_half_i,  // halves to zeroize
    // State
    output logic [hce_core_pkg::CHAIN_HALF-1:0][hce_pkg::LANE_W-1:0] chain_a_o,  // H0..H3 side
    output logic [hce_core_pkg::CHAIN_HALF-1:0][hce_pkg::LANE_W-1:0] chain_e_o,  // H4..H7 side
    output logic [hce_pkg::LANE_W-1:0] sum_a_o,  // head of chain_a + a
    output logic [hce_pkg::LANE_W-1:0] sum_e_o,  // head of chain_e + e
    // Parity
    input wire hce_core_pkg::par_arm_t inj_i,  // pending injection
    output logic inj_hit0_o,
    output logic inj_hit1_o,
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_core_pkg::JOB_LANES-1:0] bad_o
);

  localparam int unsigned W = hce_pkg::LANE_W;
  localparam int unsigned HW = hce_core_pkg::HALF_W;
  localparam int unsigned NH = hce_core_pkg::CHAIN_HALF;

  logic [ W-1:0]        half_mask;  // ones in the halves that update
  logic [ W-1:0]        add_a;  // second operands of the two adders
  logic [ W-1:0]        add_e;
  logic [NH-1:0][W-1:0] next_a;
  logic [NH-1:0][W-1:0] next_e;
  logic                 chain_en;
  logic [ W-1:0]        keep_mask;  // zero in the halves being zeroized
  logic [ W-1:0]        iv_mask;  // ones in the halves being loaded

  assign half_mask = {{HW{half_act_i[1]}}, {HW{half_act_i[0]}}};
  assign iv_mask   = {{HW{iv_load_i[1]}}, {HW{iv_load_i[0]}}};
  assign add_a     = var_a_i & half_mask;
  assign add_e     = var_e_i & half_mask;

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_a (
      .a_i    (chain_a_o[NH-1]),
      .b_i    (add_a),
      .split_i(w32_i),
      .sum_o  (sum_a_o)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_e (
      .a_i    (chain_e_o[NH-1]),
      .b_i    (add_e),
      .split_i(w32_i),
      .sum_o  (sum_e_o)
  );

  // Next value of both shift registers.
  always_comb begin
    next_a = chain_a_o;
    next_e = chain_e_o;
    if (zero_i) begin
      next_a = '0;
      next_e = '0;
    end else if (iv_load_i != '0) begin
      for (int unsigned k = 0; k < NH; k++) begin
        next_a[k] = (iv_i[k] & iv_mask) | (chain_a_o[k] & ~iv_mask);
        next_e[k] = (iv_i[NH+k] & iv_mask) | (chain_e_o[k] & ~iv_mask);
      end
    end else if (wr_i) begin
      if (wr_idx_i < hce_pkg::LANE_IDX_W'(NH)) begin
        next_a[wr_idx_i[1:0]] = wr_data_i;
      end else begin
        next_e[wr_idx_i[1:0]] = wr_data_i;
      end
    end else if (upd_i) begin
      // Only the halves that update move: a finished lane's half stays in home order (its
      // state may be offered while the other lane goes on).
      next_a[0] = (sum_a_o & half_mask) | (chain_a_o[0] & ~half_mask);
      next_e[0] = (sum_e_o & half_mask) | (chain_e_o[0] & ~half_mask);
      for (int unsigned k = 1; k < NH; k++) begin
        next_a[k] = (chain_a_o[k-1] & half_mask) | (chain_a_o[k] & ~half_mask);
        next_e[k] = (chain_e_o[k-1] & half_mask) | (chain_e_o[k] & ~half_mask);
      end
    end
  end

  assign keep_mask = ~{{HW{zero_half_i[1]}}, {HW{zero_half_i[0]}}};
  assign chain_en  = zero_i | (iv_load_i != '0) | wr_i | upd_i | (zero_half_i != '0);

  // Parity of the next value: a word that moves takes its parity along; the sum, loads and
  // zeroization generate it from the value written.
  localparam int unsigned NL = hce_core_pkg::JOB_LANES;
  logic [NH-1:0][NL-1:0] par_a_q;
  logic [NH-1:0][NL-1:0] par_e_q;
  logic [NH-1:0][NL-1:0] par_a_d;
  logic [NH-1:0][NL-1:0] par_e_d;

  // Per half: generated where the half's value is written anew (zeroization, a load, a
  // written word, the update's sum at word 0), moved with a shifting word, held otherwise.
  logic [NH-1:0][NL-1:0] par_a_gen;  // parity of the next values
  logic [NH-1:0][NL-1:0] par_e_gen;
  logic [NH-1:0][NL-1:0] par_a_mv;  // parity of the word below
  logic [NH-1:0][NL-1:0] par_e_mv;
  always_comb begin
    for (int unsigned k = 0; k < NH; k++) begin
      par_a_gen[k] = hce_core_pkg::par_halves(next_a[k] & keep_mask);
      par_e_gen[k] = hce_core_pkg::par_halves(next_e[k] & keep_mask);
      par_a_mv[k]  = (k == 0) ? par_a_q[0] : par_a_q[k-1];
      par_e_mv[k]  = (k == 0) ? par_e_q[0] : par_e_q[k-1];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NH; k++) begin
      for (int unsigned h = 0; h < NL; h++) begin
        logic [1:0] gen_a;  // 1: generate word k's parity of chain_a / chain_e
        logic [1:0] mv;  // 1: take word k-1's parity
        gen_a = '0;
        mv    = '0;
        if (zero_i || zero_half_i[h] || iv_load_i[h]) begin
          gen_a = 2'b11;
        end else if (iv_load_i != '0) begin
          gen_a = 2'b00;
        end else if (wr_i) begin
          gen_a = {
            (wr_idx_i == hce_pkg::LANE_IDX_W'(NH + k)), (wr_idx_i == hce_pkg::LANE_IDX_W'(k))
          };
        end else if (upd_i && half_act_i[h]) begin
          gen_a = (k == 0) ? 2'b11 : 2'b00;
          mv    = (k == 0) ? 2'b00 : 2'b11;
        end
        par_a_d[k][h] = par_a_q[k][h];
        par_e_d[k][h] = par_e_q[k][h];
        if (gen_a[0]) begin
          par_a_d[k][h] = par_a_gen[k][h];
        end else if (mv[0]) begin
          par_a_d[k][h] = par_a_mv[k][h];
        end
        if (gen_a[1]) begin
          par_e_d[k][h] = par_e_gen[k][h];
        end else if (mv[1]) begin
          par_e_d[k][h] = par_e_mv[k][h];
        end
      end
    end
  end

  // Word halves that take a pending injection: written with a value that their running job
  // lane reads (a load, a written word, an update step), not zeroized.
  hce_core_pkg::par_hit_t [hce_core_pkg::CHAIN_WORDS-1:0] inj;
  logic [hce_core_pkg::CHAIN_WORDS-1:0][NL-1:0] inj_we;
  logic [hce_core_pkg::CHAIN_WORDS-1:0] hit0;
  logic [hce_core_pkg::CHAIN_WORDS-1:0] hit1;
  always_comb begin
    for (int unsigned k = 0; k < hce_core_pkg::CHAIN_WORDS; k++) begin
      inj_we[k] = (iv_load_i | {NL{wr_i && (wr_idx_i == hce_pkg::LANE_IDX_W'(k))}} |
                   {NL{upd_i}}) & half_act_i & ~zero_half_i & {NL{!zero_i}};
    end
  end
  for (genvar k = 0; k < hce_core_pkg::CHAIN_WORDS; k++) begin : gen_inj
    assign inj[k]  = hce_core_pkg::par_hit(inj_i, hce_pkg::PAR_WORD_W'(k), inj_we[k]);
    assign hit0[k] = inj[k].hit0;
    assign hit1[k] = inj[k].hit1;
  end
  assign inj_hit0_o = |hit0;
  assign inj_hit1_o = |hit1;

  always_ff @(posedge clk_i) begin
    if (chain_en) begin
      for (int unsigned k = 0; k < NH; k++) begin
        chain_a_o[k] <= (next_a[k] & keep_mask) ^ inj[k].mask;
        chain_e_o[k] <= (next_e[k] & keep_mask) ^ inj[NH+k].mask;
        par_a_q[k]   <= par_a_d[k] ^ inj[k].pflip;
        par_e_q[k]   <= par_e_d[k] ^ inj[NH+k].pflip;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NH; k++) begin
      bad_o[k]    = hce_core_pkg::par_halves(chain_a_o[k]) ^ par_a_q[k];
      bad_o[NH+k] = hce_core_pkg::par_halves(chain_e_o[k]) ^ par_e_q[k];
    end
  end

endmodule

`default_nettype wire
