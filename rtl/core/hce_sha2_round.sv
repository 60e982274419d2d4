// One SHA-2 compression round (FIPS 180-4, sections 6.2.2 and 6.4.2, step 3) on
// precomputed operands, for one 64-bit word or two independent 32-bit lanes.
//
// Function: with pre_i = h + K(t) + W(t) and dpre_i = d + h + K(t) + W(t), both computed one
// cycle earlier, the new working variables are
//   e_new = dpre + Sigma1(e) + Ch(e, f, g)                         (one 3:2 level + one add)
//   a_new = pre + Sigma1(e) + Ch(e, f, g) + Sigma0(a) + Maj(a, b, c) (three 3:2 levels + one add)
// so each output costs exactly one carry-propagate add. In SHA-224/256 (w32_sig_i and w32_add_i,
// two copies of one flag) the Sigma functions act on each 32-bit half and every carry stops at
// bit 32.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_sha2_round (
    input  wire logic [hce_pkg::LANE_W-1:0] a_i,        // working variable a
    input  wire logic [hce_pkg::LANE_W-1:0] b_i,        // working variable b
    input  wire logic [hce_pkg::LANE_W-1:0] c_i,        // working variable c
    input  wire logic [hce_pkg::LANE_W-1:0] e_i,        // working variable e
    input  wire logic [hce_pkg::LANE_W-1:0] f_i,        // working variable f
    input  wire logic [hce_pkg::LANE_W-1:0] g_i,        // working variable g
    input  wire logic [hce_pkg::LANE_W-1:0] pre_i,      // h + K(t) + W(t)
    input  wire logic [hce_pkg::LANE_W-1:0] dpre_i,     // d + h + K(t) + W(t)
    input  wire logic                       w32_sig_i,  // 1: 32-bit Sigma/sigma functions
    input  wire logic                       w32_add_i,  // 1: carries split at bit 32
    output logic      [hce_pkg::LANE_W-1:0] a_o,        // new a = T1 + T2
    output logic      [hce_pkg::LANE_W-1:0] e_o         // new e = d + T1
);

  localparam int unsigned W = hce_pkg::LANE_W;
  localparam int unsigned H = W / 2;

  function automatic logic [H-1:0] rotr32(logic [H-1:0] value, int unsigned amount);
    return (value >> amount) | (value << (H - amount));
  endfunction

  function automatic logic [W-1:0] rotr64(logic [W-1:0] value, int unsigned amount);
    return (value >> amount) | (value << (W - amount));
  endfunction

  // Sigma0 and Sigma1 of FIPS 180-4, equations 4.4, 4.5 (32-bit) and 4.10, 4.11 (64-bit).
  function automatic logic [W-1:0] big_sigma0(logic [W-1:0] x, logic w32);
    logic [H-1:0] hi;
    logic [H-1:0] lo;
    hi = rotr32(x[W-1:H], 2) ^ rotr32(x[W-1:H], 13) ^ rotr32(x[W-1:H], 22);
    lo = rotr32(x[H-1:0], 2) ^ rotr32(x[H-1:0], 13) ^ rotr32(x[H-1:0], 22);
    return w32 ? {hi, lo} : (rotr64(x, 28) ^ rotr64(x, 34) ^ rotr64(x, 39));
  endfunction

  function automatic logic [W-1:0] big_sigma1(logic [W-1:0] x, logic w32);
    logic [H-1:0] hi;
    logic [H-1:0] lo;
    hi = rotr32(x[W-1:H], 6) ^ rotr32(x[W-1:H], 11) ^ rotr32(x[W-1:H], 25);
    lo = rotr32(x[H-1:0], 6) ^ rotr32(x[H-1:0], 11) ^ rotr32(x[H-1:0], 25);
    return w32 ? {hi, lo} : (rotr64(x, 14) ^ rotr64(x, 18) ^ rotr64(x, 41));
  endfunction

  logic [W-1:0] sig1_e;  // Sigma1(e)
  logic [W-1:0] sig0_a;  // Sigma0(a)
  logic [W-1:0] choose;  // Ch(e, f, g)
  logic [W-1:0] majority;  // Maj(a, b, c)
  logic [W-1:0] e_sum;  // e path after one 3:2 level
  logic [W-1:0] e_cy;
  logic [W-1:0] t1_sum;  // a path, level 1: pre + Sigma1 + Ch
  logic [W-1:0] t1_cy;
  logic [W-1:0] l2_sum;  // a path, level 2: + Sigma0 + Maj
  logic [W-1:0] l2_cy;
  logic [W-1:0] l3_sum;  // a path, level 3: merge of the carries
  logic [W-1:0] l3_cy;

  assign sig1_e   = big_sigma1(e_i, w32_sig_i);
  assign sig0_a   = big_sigma0(a_i, w32_sig_i);
  assign choose   = (e_i & f_i) ^ (~e_i & g_i);
  assign majority = (a_i & b_i) ^ (a_i & c_i) ^ (b_i & c_i);

  // e path: dpre + Sigma1(e) + Ch(e, f, g).
  hce_csa u_csa_e (
      .x_i    (dpre_i),
      .y_i    (sig1_e),
      .z_i    (choose),
      .split_i(w32_add_i),
      .sum_o  (e_sum),
      .carry_o(e_cy)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_e (
      .a_i    (e_sum),
      .b_i    (e_cy),
      .split_i(w32_add_i),
      .sum_o  (e_o)
  );

  // a path: five operands reduced to two in three 3:2 levels.
  hce_csa u_csa_t1 (
      .x_i    (pre_i),
      .y_i    (sig1_e),
      .z_i    (choose),
      .split_i(w32_add_i),
      .sum_o  (t1_sum),
      .carry_o(t1_cy)
  );

  hce_csa u_csa_t2 (
      .x_i    (sig0_a),
      .y_i    (majority),
      .z_i    (t1_sum),
      .split_i(w32_add_i),
      .sum_o  (l2_sum),
      .carry_o(l2_cy)
  );

  hce_csa u_csa_merge (
      .x_i    (l2_sum),
      .y_i    (l2_cy),
      .z_i    (t1_cy),
      .split_i(w32_add_i),
      .sum_o  (l3_sum),
      .carry_o(l3_cy)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_a (
      .a_i    (l3_sum),
      .b_i    (l3_cy),
      .split_i(w32_add_i),
      .sum_o  (a_o)
  );

endmodule

`default_nettype wire
