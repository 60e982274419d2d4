// Constant stream and initial values of the unified hash core.
//
// Function: delivers the round constants in the order the core uses them: one per SHA-2 block
// start and round but the last (whose precompute is not used), one per Keccak round, wrapping
// to the function's first ROM entry (hce_core_const_pkg::const_rom). const_o (the constant of
// this cycle's use) and the next constant are registers, and the ROM is read from a registered
// address as the stream moves on (adv_i), so no add or compare lies between a register and the
// ROM decoder. prime_i restarts the stream for a pass of another function: its first two
// constants come from a choice of three constant pairs, not from a ROM read. iv_o is the SHA-2
// initial value of a pass: the function's H(0), SHA-224/256 values in the half of each job
// lane (the other half zero).
// Latency: const_o one cycle after prime_i or adv_i; iv_o combinational. Handshakes: none.

`default_nettype none

module hce_core_const (
    input wire logic clk_i,  // eclk
    // Constant stream
    input wire logic prime_i,  // restart for the function below
    input wire logic prime_keccak_i,  // ... Keccak
    input wire logic prime_w32_i,  // ... SHA-224/256 (else SHA-384/512)
    input wire logic adv_i,  // the present constant is used: move on
    input wire logic keccak_i,  // function of the stream: Keccak
    input wire logic w32_i,  // ... SHA-224/256 (else SHA-384/512)
    output logic [hce_pkg::LANE_W-1:0] const_o,  // constant of this cycle's use
    input wire hce_core_pkg::par_arm_t inj_i,  // pending injection (group CONST, word 0)
    input wire logic [hce_core_pkg::JOB_LANES-1:0] inj_half_i,  // halves that may take it now
    output logic inj_hit0_o,
    output logic inj_hit1_o,
    output logic [hce_core_pkg::JOB_LANES-1:0] bad_o,  // const_o's halves disagree with parity
    // Initial value
    input wire hce_pkg::core_alg_e iv_alg_i,  // lane 0's function (a whole-core function)
    input wire hce_pkg::core_alg_e iv_alg_hi_i,  // lane 1's function
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_lanes_i,  // job lanes of the pass
    input wire logic iv_w32_i,  // SHA-224/256: one value per half
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] iv_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;
  import hce_core_const_pkg::*;

  localparam logic [ROM_ADDR_W-1:0] ROM_SHA256 = ROM_ADDR_W'(ROM_BASE_SHA256);
  localparam logic [ROM_ADDR_W-1:0] ROM_SHA512 = ROM_ADDR_W'(ROM_BASE_SHA512);
  localparam logic [ROM_ADDR_W-1:0] ROM_KECCAK = ROM_ADDR_W'(ROM_BASE_KECCAK);
  localparam logic [ROM_ADDR_W-1:0] ROM_LAST_SHA256 = ROM_ADDR_W'(ROM_BASE_SHA256 +
                                                                   SHA256_ROUNDS - 1);
  localparam logic [ROM_ADDR_W-1:0] ROM_LAST_SHA512 = ROM_ADDR_W'(ROM_BASE_SHA512 +
                                                                   SHA512_ROUNDS - 1);
  localparam logic [ROM_ADDR_W-1:0] ROM_LAST_KECCAK = ROM_ADDR_W'(ROM_BASE_KECCAK +
                                                                   KECCAK_ROUNDS - 1);

  if (ROM_BASE_KECCAK + KECCAK_ROUNDS != ROM_DEPTH) begin : gen_rom_check
    $error("hce_core_const: the constant ROM does not end with the 24 Keccak round constants");
  end
  if (ROM_BASE_SHA512 != ROM_BASE_SHA256 + SHA256_ROUNDS) begin : gen_rom_sha_check
    $error("hce_core_const: the constant ROM layout does not match the SHA-2 round counts");
  end

  logic [LANE_W-1:0] const_q;  // constant of this cycle's use
  logic [LANE_W-1:0] const_nx_q;  // the constant after it
  logic [ROM_ADDR_W-1:0] rom_ptr_q;  // ROM address of the constant after that
  logic [ROM_ADDR_W-1:0] rom_ptr_d;
  logic [ROM_ADDR_W-1:0] rom_first;  // the stream's first and last entries
  logic [ROM_ADDR_W-1:0] rom_last;
  logic [LANE_W-1:0] prime_c0;  // first two constants of the primed function
  logic [LANE_W-1:0] prime_c1;
  logic [ROM_ADDR_W-1:0] prime_ptr;  // and the address of its third
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] iv_lo;
  logic [CHAIN_WORDS-1:0][LANE_W-1:0] iv_hi;

  // ---------------------------------------------------------------------------------------
  // Constant stream
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (prime_keccak_i) begin
      prime_c0  = const_rom(ROM_KECCAK);
      prime_c1  = const_rom(ROM_KECCAK + 1'b1);
      prime_ptr = ROM_KECCAK + ROM_ADDR_W'(2);
    end else if (prime_w32_i) begin
      prime_c0  = const_rom(ROM_SHA256);
      prime_c1  = const_rom(ROM_SHA256 + 1'b1);
      prime_ptr = ROM_SHA256 + ROM_ADDR_W'(2);
    end else begin
      prime_c0  = const_rom(ROM_SHA512);
      prime_c1  = const_rom(ROM_SHA512 + 1'b1);
      prime_ptr = ROM_SHA512 + ROM_ADDR_W'(2);
    end
  end

  always_comb begin
    if (keccak_i) begin
      rom_first = ROM_KECCAK;
      rom_last  = ROM_LAST_KECCAK;
    end else if (w32_i) begin
      rom_first = ROM_SHA256;
      rom_last  = ROM_LAST_SHA256;
    end else begin
      rom_first = ROM_SHA512;
      rom_last  = ROM_LAST_SHA512;
    end
  end

  assign rom_ptr_d = (rom_ptr_q == rom_last) ? rom_first : rom_ptr_q + 1'b1;

  // Datapath registers: written only through prime_i and adv_i; a pass primes them before use.
  // Parity (group CONST): generated from the ROM word into const_nx_q and moved with it into
  // const_q, so that a flip in either register is found when const_q is used. A pending
  // injection is applied at a move of the stream (not at a prime) in the halves inj_half_i
  // names: those whose job lanes use the constant written (the core decides it).
  logic [JOB_LANES-1:0] const_par_q;
  logic [JOB_LANES-1:0] const_nx_par_q;
  par_hit_t inj;
  assign inj = par_hit(inj_i, PAR_WORD_W'(0), (adv_i && !prime_i) ? inj_half_i : '0);
  assign inj_hit0_o = inj.hit0;
  assign inj_hit1_o = inj.hit1;

  always_ff @(posedge clk_i) begin
    if (prime_i) begin
      const_q        <= prime_c0 ^ inj.mask;
      const_par_q    <= par_halves(prime_c0) ^ inj.pflip;
      const_nx_q     <= prime_c1;
      const_nx_par_q <= par_halves(prime_c1);
      rom_ptr_q      <= prime_ptr;
    end else if (adv_i) begin
      const_q        <= const_nx_q ^ inj.mask;
      const_par_q    <= const_nx_par_q ^ inj.pflip;
      const_nx_q     <= const_rom(rom_ptr_q);
      const_nx_par_q <= par_halves(const_rom(rom_ptr_q));
      rom_ptr_q      <= rom_ptr_d;
    end
  end

  assign const_o = const_q;
  assign bad_o   = par_halves(const_q) ^ const_par_q;

  // ---------------------------------------------------------------------------------------
  // Initial value
  // ---------------------------------------------------------------------------------------
  always_comb begin
    iv_lo = '0;
    iv_hi = '0;
    if (iv_lanes_i[0] || !iv_w32_i) begin
      iv_lo = sha2_iv(iv_alg_i);
    end
    if (iv_lanes_i[1]) begin
      iv_hi = sha2_iv(iv_alg_hi_i);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
      iv_o[k] = iv_w32_i ? {iv_hi[k][HALF_W-1:0], iv_lo[k][HALF_W-1:0]} : iv_lo[k];
    end
  end

endmodule

`default_nettype wire
