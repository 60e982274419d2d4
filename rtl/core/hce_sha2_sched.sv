// SHA-2 message schedule step and round precompute, for one 64-bit word or two 32-bit lanes.
//
// Function: w_new_o = sigma1(W(t+14)) + W(t+9) + sigma0(W(t+1)) + W(t), the schedule word
// W(t+16) of FIPS 180-4, sections 6.2.2 and 6.4.2, step 1 (two 3:2 levels and one add).
// pre_o = h_next + K + W and dpre_o = d_next + h_next + K + W are the round operands of the
// next round (one and two 3:2 levels, one add each), so the round itself adds only what depends
// on the current state. In SHA-224/256 (w32_sig_i and w32_add_i, two copies of one flag) the
// sigma functions act on each half and every carry stops at bit 32.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_sha2_sched (
    input  wire logic [hce_pkg::LANE_W-1:0] w0_i,       // W(t), window lane 0
    input  wire logic [hce_pkg::LANE_W-1:0] w1_i,       // W(t+1), window lane 1
    input  wire logic [hce_pkg::LANE_W-1:0] w9_i,       // W(t+9), window lane 9
    input  wire logic [hce_pkg::LANE_W-1:0] w14_i,      // W(t+14), window lane 14
    input  wire logic [hce_pkg::LANE_W-1:0] pre_w_i,    // W of the next round
    input  wire logic [hce_pkg::LANE_W-1:0] pre_h_i,    // h of the next round
    input  wire logic [hce_pkg::LANE_W-1:0] pre_d_i,    // d of the next round
    input  wire logic [hce_pkg::LANE_W-1:0] k_i,        // K of the next round
    input  wire logic                       w32_sig_i,  // 1: 32-bit Sigma/sigma functions
    input  wire logic                       w32_add_i,  // 1: carries split at bit 32
    output logic      [hce_pkg::LANE_W-1:0] w_new_o,    // W(t+16)
    output logic      [hce_pkg::LANE_W-1:0] pre_o,      // h + K + W of the next round
    output logic      [hce_pkg::LANE_W-1:0] dpre_o      // d + h + K + W of the next round
);

  localparam int unsigned W = hce_pkg::LANE_W;
  localparam int unsigned H = W / 2;

  function automatic logic [H-1:0] rotr32(logic [H-1:0] value, int unsigned amount);
    return (value >> amount) | (value << (H - amount));
  endfunction

  function automatic logic [W-1:0] rotr64(logic [W-1:0] value, int unsigned amount);
    return (value >> amount) | (value << (W - amount));
  endfunction

  // sigma0 and sigma1 of FIPS 180-4, equations 4.6, 4.7 (32-bit) and 4.12, 4.13 (64-bit).
  function automatic logic [W-1:0] small_sigma0(logic [W-1:0] x, logic w32);
    logic [H-1:0] hi;
    logic [H-1:0] lo;
    hi = rotr32(x[W-1:H], 7) ^ rotr32(x[W-1:H], 18) ^ (x[W-1:H] >> 3);
    lo = rotr32(x[H-1:0], 7) ^ rotr32(x[H-1:0], 18) ^ (x[H-1:0] >> 3);
    return w32 ? {hi, lo} : (rotr64(x, 1) ^ rotr64(x, 8) ^ (x >> 7));
  endfunction

  function automatic logic [W-1:0] small_sigma1(logic [W-1:0] x, logic w32);
    logic [H-1:0] hi;
    logic [H-1:0] lo;
    hi = rotr32(x[W-1:H], 17) ^ rotr32(x[W-1:H], 19) ^ (x[W-1:H] >> 10);
    lo = rotr32(x[H-1:0], 17) ^ rotr32(x[H-1:0], 19) ^ (x[H-1:0] >> 10);
    return w32 ? {hi, lo} : (rotr64(x, 19) ^ rotr64(x, 61) ^ (x >> 6));
  endfunction

  logic [W-1:0] s1_w14;  // sigma1(W(t+14))
  logic [W-1:0] s0_w1;  // sigma0(W(t+1))
  logic [W-1:0] ws_sum;  // schedule, level 1
  logic [W-1:0] ws_cy;
  logic [W-1:0] ws2_sum;  // schedule, level 2
  logic [W-1:0] ws2_cy;
  logic [W-1:0] hkw_sum;  // h + K + W in carry-save form
  logic [W-1:0] hkw_cy;
  logic [W-1:0] d_sum;  // d + h + K + W, level 2
  logic [W-1:0] d_cy;

  assign s1_w14 = small_sigma1(w14_i, w32_sig_i);
  assign s0_w1  = small_sigma0(w1_i, w32_sig_i);

  // Schedule word W(t+16).
  hce_csa u_csa_w1 (
      .x_i    (s1_w14),
      .y_i    (w9_i),
      .z_i    (s0_w1),
      .split_i(w32_add_i),
      .sum_o  (ws_sum),
      .carry_o(ws_cy)
  );

  hce_csa u_csa_w2 (
      .x_i    (ws_sum),
      .y_i    (ws_cy),
      .z_i    (w0_i),
      .split_i(w32_add_i),
      .sum_o  (ws2_sum),
      .carry_o(ws2_cy)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_w (
      .a_i    (ws2_sum),
      .b_i    (ws2_cy),
      .split_i(w32_add_i),
      .sum_o  (w_new_o)
  );

  // Precompute h + K + W and d + h + K + W of the next round.
  hce_csa u_csa_hkw (
      .x_i    (pre_h_i),
      .y_i    (k_i),
      .z_i    (pre_w_i),
      .split_i(w32_add_i),
      .sum_o  (hkw_sum),
      .carry_o(hkw_cy)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_pre (
      .a_i    (hkw_sum),
      .b_i    (hkw_cy),
      .split_i(w32_add_i),
      .sum_o  (pre_o)
  );

  hce_csa u_csa_d (
      .x_i    (hkw_sum),
      .y_i    (hkw_cy),
      .z_i    (pre_d_i),
      .split_i(w32_add_i),
      .sum_o  (d_sum),
      .carry_o(d_cy)
  );

  hce_add_prefix #(
      .Width   (hce_pkg::LANE_W),
      .SplitBit(hce_core_pkg::HALF_W)
  ) u_add_dpre (
      .a_i    (d_sum),
      .b_i    (d_cy),
      .split_i(w32_add_i),
      .sum_o  (dpre_o)
  );

endmodule

`default_nettype wire
