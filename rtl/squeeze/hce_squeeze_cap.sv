// Capture register of the squeeze unit: the final state of a pass, its parity and its beat read.
//
// Function: 21 words of 64 bits (the largest Keccak rate) written per 32-bit half in the
// capture handshake cycle (cap_set_i: SHA-2 chaining words 0..7, or every rate lane), with a
// full flag per half, the core's parity-error flag per half, the captured format (SHA-224/256
// halves, Keccak and its rate) and one even-parity bit per word half, generated from the
// captured state with the injection of the core's injector applied at the capture write (RAS
// unit specification, "Parity of the core's registers"). clr_i releases halves, zero_i
// zeroizes them (data, parity and flags). Parity is checked from registers on every word
// that the captured format holds. The read port gives one output beat in output byte order:
// a Keccak beat is the 8 bytes from a byte position on (two words, or the carry word and
// word 0, shifted by the position's byte offset), a SHA-224/256 beat H[2i] and H[2i+1] of one
// half, each big-endian (FIPS 180-4, section 3.1), a SHA-384/512 beat one chaining word
// byte-swapped. The carry word keeps the last rate word, with its stored parity, across a
// re-permutation (cry_take_i), so that the beat that joins two rate blocks is a full one.
// Latency: written in the capture cycle, flags and parity checks from registers; the read
// port is combinational on the registers. Handshakes: none of its own (the squeeze unit's).

`default_nettype none

module hce_squeeze_cap (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Capture from the core
    input wire logic cap_fire_i,  // capture handshake
    input wire logic [hce_core_pkg::JOB_LANES-1:0] cap_set_i,  // halves written
    input wire logic keccak_i,  // the state is Keccak lanes
    input wire logic w32_i,  // SHA-224/256: half l is job lane l's
    input wire logic [hce_pkg::LANE_IDX_W-1:0] rate_i,  // Keccak rate in lanes
    input wire logic [hce_core_pkg::JOB_LANES-1:0] perr_i,  // the core's parity error
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] state_i,
    input wire hce_core_pkg::par_arm_t inj_i,  // pending injection (group CAPTURE)
    output logic [1:0] inj_hit_o,  // {word1, word0} flip applied
    // Release and zeroization of halves
    input wire logic [hce_core_pkg::JOB_LANES-1:0] clr_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_i,
    // Register state
    output logic [hce_core_pkg::JOB_LANES-1:0] full_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] perr_o,  // the core reported a parity error
    output logic [hce_core_pkg::JOB_LANES-1:0] err_o,  // a parity error of the state or register
    output logic w32_o,
    output logic [hce_pkg::LANE_IDX_W-1:0] rate_o,
    // Parity report: halves with a failing word, and the first failing word of own_i
    input wire logic [hce_core_pkg::JOB_LANES-1:0] own_i,
    output logic [hce_core_pkg::JOB_LANES-1:0] bad_lane_o,
    output logic [15:0] bad_addr_o,  // bit 5: upper
    // Beat read
    input wire logic rd_keccak_i,
    input wire logic rd_w32_i,
    input wire logic rd_lane_i,  // SHA-224/256: the half read
    input wire logic [$clog2(hce_pkg::MAX_RATE_LANES)-1:0] rd_idx_i,  // SHA-2: word or pair
    input wire hce_pkg::sqz_pos_t rd_pos_i,  // Keccak: byte position
    input wire logic rd_cry_i,  // Keccak: the beat's low word is the carry word
    output logic [hce_pkg::LANE_W-1:0] rd_data_o,
    // Carry word: the word at rd_pos_i, kept while the next rate block is permuted
    input wire logic cry_take_i,  // load it (its stored parity with it)
    input wire logic cry_clr_i,  // zeroize it (also at any zero_i)
    output logic cry_bad_o  // its data and parity disagree
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  localparam int unsigned NL = JOB_LANES;
  localparam int unsigned HW = HALF_W;
  localparam int unsigned CAP_N = MAX_RATE_LANES;
  localparam int unsigned IDX_W = $clog2(CAP_N);

  if (CAP_N < CHAIN_WORDS) begin : gen_size_check
    $error("hce_squeeze_cap: the register must hold the SHA-2 chaining words");
  end

  logic [CAP_N-1:0][LANE_W-1:0] cap_q;
  logic [CAP_N-1:0][    NL-1:0] cap_par_q;
  logic [CAP_N-1:0][    NL-1:0] cap_bad;  // captured word halves whose parity disagrees
  logic [CAP_N-1:0]             cap_hit0;
  logic [CAP_N-1:0]             cap_hit1;
  logic                         cap_kec_q;  // the captured state is Keccak (every word written)

  // ---------------------------------------------------------------------------------------
  // Words: written per half at a capture (with the injected flip) or zeroized
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < CAP_N; i++) begin : gen_cap
    logic                                word_cap;  // this word is written by the capture
    logic                   [    NL-1:0] half_we;
    logic                   [LANE_W-1:0] entry_d;
    logic                   [LANE_W-1:0] cap_in;  // the captured word with an injected flip
    hce_core_pkg::par_hit_t              inj;
    logic                   [    NL-1:0] par_d;

    assign word_cap = cap_fire_i && (keccak_i || (i < CHAIN_WORDS));
    assign inj = hce_core_pkg::par_hit(inj_i, PAR_WORD_W'(i), word_cap ? cap_set_i : '0);
    assign cap_in = state_i[i] ^ inj.mask;
    assign cap_hit0[i] = inj.hit0;
    assign cap_hit1[i] = inj.hit1;

    always_comb begin
      half_we = word_cap ? cap_set_i : '0;
      entry_d = cap_in;
      par_d   = hce_core_pkg::par_halves(state_i[i]) ^ inj.pflip;
      for (int unsigned h = 0; h < NL; h++) begin
        if (zero_i[h]) begin
          half_we[h]        = 1'b1;
          entry_d[h*HW+:HW] = '0;
          par_d[h]          = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned h = 0; h < NL; h++) begin
        if (half_we[h]) begin
          cap_par_q[i][h] <= par_d[h];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (half_we[0]) begin
        cap_q[i][HW-1:0] <= entry_d[HW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (half_we[1]) begin
        cap_q[i][LANE_W-1:HW] <= entry_d[LANE_W-1:HW];
      end
    end

    assign cap_bad[i] = hce_core_pkg::par_halves(cap_q[i]) ^ cap_par_q[i];
  end : gen_cap

  assign inj_hit_o = {|cap_hit1, |cap_hit0};

  // ---------------------------------------------------------------------------------------
  // Flags and format
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_o <= '0;
      perr_o <= '0;
    end else begin
      full_o <= ((full_o & ~clr_i) | cap_set_i) & ~zero_i;
      for (int unsigned l = 0; l < NL; l++) begin
        if (zero_i[l]) begin
          perr_o[l] <= 1'b0;
        end else if (cap_set_i[l]) begin
          perr_o[l] <= perr_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_o    <= '0;
      w32_o     <= 1'b0;
      cap_kec_q <= 1'b0;
    end else if (cap_fire_i) begin
      w32_o     <= w32_i;
      cap_kec_q <= keccak_i;
      if (keccak_i) begin
        rate_o <= rate_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Parity report: the failing halves, and the first failing word of the halves own_i names
  // ---------------------------------------------------------------------------------------
  always_comb begin
    bad_lane_o = '0;
    bad_addr_o = '0;
    for (int i = CAP_N - 1; i >= 0; i--) begin
      for (int h = NL - 1; h >= 0; h--) begin
        if (cap_bad[i][h] && full_o[h] && (cap_kec_q || (i < int'(CHAIN_WORDS)))) begin
          bad_lane_o[h] = 1'b1;
          if (own_i[h]) begin
            bad_addr_o = 16'(unsigned'(i) + 32 * unsigned'(h));
          end
        end
      end
    end
  end

  assign err_o = perr_o | (w32_o ? bad_lane_o : {NL{bad_lane_o != '0}});

  // ---------------------------------------------------------------------------------------
  // Beat read
  // ---------------------------------------------------------------------------------------
  function automatic logic [HW-1:0] bswap32(logic [HW-1:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic logic [LANE_W-1:0] bswap64(logic [LANE_W-1:0] value);
    return {bswap32(value[HW-1:0]), bswap32(value[LANE_W-1:HW])};
  endfunction

  // Keccak: the 8 bytes from the position on, across two words when the position is not a
  // multiple of 8 (the bytes past the rate block are never counted in the beat's keep). The
  // beat that joins two rate blocks takes the carry word as its low word and word 0 of the
  // new block as its high word (the position is then below 8): a 2:1 word select ahead of
  // the one byte shift, so no second shifter follows it.
  logic [   IDX_W-1:0] kec_idx;
  logic [   IDX_W-1:0] kec_idx_hi;
  logic [  LANE_W-1:0] kec_lo;
  logic [  LANE_W-1:0] kec_hi;
  logic [2*LANE_W-1:0] kec_pair;
  logic [  LANE_W-1:0] kec_data;
  logic [  LANE_W-1:0] cry_q;  // carry word (the last rate word of the previous block)
  logic [      NL-1:0] cry_par_q;  // its parity bits, as stored with it in the capture
  logic                cry_we;
  logic                cry_zero;

  assign kec_idx = IDX_W'(rd_pos_i >> 3);
  assign kec_idx_hi = kec_idx + 1'b1;
  assign kec_lo = rd_cry_i ? cry_q : cap_q[kec_idx];
  assign kec_hi = rd_cry_i ? cap_q[kec_idx] : ((32'(kec_idx_hi) < CAP_N) ? cap_q[kec_idx_hi] : '0);
  assign kec_pair = {kec_hi, kec_lo};
  assign kec_data = LANE_W'(kec_pair >> {rd_pos_i[2:0], 3'b000});

  // The carry word is zeroized with the capture halves and when its request no longer needs
  // it; the squeeze unit never reads it before a take.
  assign cry_zero = cry_clr_i || (zero_i != '0);
  assign cry_we = cry_take_i || cry_zero;

  always_ff @(posedge clk_i) begin
    if (cry_we) begin
      cry_q     <= cry_zero ? '0 : cap_q[kec_idx];
      cry_par_q <= cry_zero ? '0 : cap_par_q[kec_idx];
    end
  end

  assign cry_bad_o = (hce_core_pkg::par_halves(cry_q) ^ cry_par_q) != '0;

  // SHA-224/256: beat i holds H[2i] and H[2i+1] of the lane's half, each big-endian.
  always_comb begin
    logic [IDX_W-1:0] lo_idx;
    logic [IDX_W-1:0] hi_idx;
    logic [   HW-1:0] lo_word;
    logic [   HW-1:0] hi_word;
    lo_idx  = {rd_idx_i[IDX_W-2:0], 1'b0};
    hi_idx  = {rd_idx_i[IDX_W-2:0], 1'b1};
    lo_word = rd_lane_i ? cap_q[lo_idx][LANE_W-1:HW] : cap_q[lo_idx][HW-1:0];
    hi_word = rd_lane_i ? cap_q[hi_idx][LANE_W-1:HW] : cap_q[hi_idx][HW-1:0];
    if (rd_keccak_i) begin
      rd_data_o = kec_data;
    end else if (rd_w32_i) begin
      rd_data_o = {bswap32(hi_word), bswap32(lo_word)};
    end else begin
      rd_data_o = bswap64(cap_q[rd_idx_i]);
    end
  end

endmodule

`default_nettype wire
