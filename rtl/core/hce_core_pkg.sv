// Types shared by the unified hash core, its submodules and the squeeze unit.
//
// Function: the per-cycle datapath controls of the core, the state word used by the midstate
// and context restore ports, and the working-variable lane map of SHA-2 mode. The lane map
// follows the reference architecture (SHARMONY, section 4.2): lanes 0 to 15 are the message
// schedule window, lanes 16 to 23 the working variables a to h, lane 24 is unused by SHA-2;
// Keccak uses lane x + 5y for A[x, y] (FIPS 202, section 3.1.4).
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_core_pkg;

  import hce_pkg::*;

  localparam int unsigned HALF_W = LANE_W / 2;  // one SHA-224/256 job lane
  localparam int unsigned JOB_LANES = 2;  // lower and upper dual-lane halves
  localparam int unsigned SCHED_LANES = 16;  // message schedule window
  localparam int unsigned CHAIN_WORDS = 8;  // SHA-2 chaining words H0..H7
  localparam int unsigned CHAIN_HALF = 4;  // words per chaining shift register
  localparam int unsigned RND_W = 7;  // round counter bits (up to 80 rounds)
  // Copies of the SHA-224/256 flag for the datapath (round Sigma, round adders, schedule sigma,
  // schedule adders, chaining adders), so that no one register drives every split.
  localparam int unsigned W32_COPIES = 5;
  localparam int unsigned W32_RND_SIG = 0;
  localparam int unsigned W32_RND_ADD = 1;
  localparam int unsigned W32_SCH_SIG = 2;
  localparam int unsigned W32_SCH_ADD = 3;
  localparam int unsigned W32_CHAIN = 4;

  // SHA-2 working variables in the state bank (d is lane 19, h is lane 23).
  localparam int unsigned LANE_A = 16;
  localparam int unsigned LANE_B = 17;
  localparam int unsigned LANE_C = 18;
  localparam int unsigned LANE_E = 20;
  localparam int unsigned LANE_F = 21;
  localparam int unsigned LANE_G = 22;
  localparam int unsigned SHA2_LANES = 24;  // lanes with data in SHA-2 mode

  localparam int unsigned SHA256_ROUNDS = 64;
  localparam int unsigned SHA512_ROUNDS = 80;
  localparam int unsigned KECCAK_ROUNDS = 24;

  // One midstate or context word: chaining word H[idx] (SHA-2) or lane idx (Keccak).
  typedef struct packed {
    logic [LANE_IDX_W-1:0] idx;
    logic [LANE_W-1:0]     data;
    logic                  last;  // last word of the state
  } core_state_word_t;

  // Datapath operations of one cycle, from the core sequencer to the datapath.
  typedef struct packed {
    logic zero_bank;   // clear every state bank lane
    logic zero_chain;  // clear the SHA-2 chaining registers
    logic kec_round;   // one Keccak-f[1600] round on the bank
    logic absorb;      // with kec_round: xor the rate block into the round input
    logic sha_start;   // load the schedule window and working variables, precompute round 0
    logic start_next;  // with sha_start: chaining update of the previous block ends this cycle
    logic kec_clear;   // with kec_round and absorb: the round input is the block alone
    logic sha_round;   // one SHA-2 round, schedule step and precompute of the next round
    logic chain_upd;   // one step of the serial chaining update (two adders)
    logic iv_load;     // load the initial hash value into the chaining registers
    logic state_wr;    // write one midstate or restore word
  } dp_ctl_t;

  // Register parity (RAS unit specification, "Parity of the core's registers"): one even
  // parity bit per 32-bit half of each protected word. An injection (hce_pkg::par_inj_t) is
  // applied at the next write of the chosen word (half) whose value its job lane reads;
  // hce_core_par_inj hands each group its pending flips.
  localparam int unsigned PAR_GROUPS = 6;  // hce_pkg::par_grp_e values 0..5

  typedef struct packed {
    logic                           arm0;     // word0's flip is pending
    logic                           arm1;     // word1's flip is pending (PAR_INJ_TWO)
    logic [hce_pkg::PAR_WORD_W-1:0] word0;
    logic [hce_pkg::PAR_WORD_W-1:0] word1;
    logic                           check;    // invert the parity bit, else data bit bit_idx
    logic [hce_pkg::PAR_BIT_W-1:0]  bit_idx;  // bit 5 names the half
  } par_arm_t;

  // What a write of word w (halves we) does with the pending flips: which ones it applies,
  // the data bit it inverts and the parity bits it inverts.
  typedef struct packed {
    logic                 hit0;
    logic                 hit1;
    logic [LANE_W-1:0]    mask;   // data bits to invert (parity is of the data before)
    logic [JOB_LANES-1:0] pflip;  // parity bits to invert
  } par_hit_t;

  function automatic par_hit_t par_hit(par_arm_t a, logic [hce_pkg::PAR_WORD_W-1:0] w,
                                       logic [JOB_LANES-1:0] we);
    par_hit_t r;
    logic h;
    h       = a.bit_idx[hce_pkg::PAR_BIT_W-1];
    r.hit0  = a.arm0 && (a.word0 == w) && we[h];
    r.hit1  = a.arm1 && (a.word1 == w) && we[h];
    r.mask  = '0;
    r.pflip = '0;
    if (r.hit0 || r.hit1) begin
      if (a.check) begin
        r.pflip[h] = 1'b1;
      end else begin
        r.mask[a.bit_idx] = 1'b1;
      end
    end
    return r;
  endfunction

  // The pending flips with none left to apply in this cycle (hold): a group then takes none.
  function automatic par_arm_t par_held(par_arm_t a, logic hold);
    par_arm_t r;
    r      = a;
    r.arm0 = a.arm0 && !hold;
    r.arm1 = a.arm1 && !hold;
    return r;
  endfunction

  // Even parity of each 32-bit half.
  function automatic logic [JOB_LANES-1:0] par_halves(logic [LANE_W-1:0] x);
    return {^x[LANE_W-1:HALF_W], ^x[HALF_W-1:0]};
  endfunction

  // What the block buffer collects (hce_core_seq): the running pass's blocks until its final
  // blocks have all been taken, then the waiting pass's first block in its format; a job lane
  // of a waiting SHA-224/256 pass also collects beside a running SHA-224/256 pass once that
  // lane has no block left to send in it (per-lane jobs).
  typedef struct packed {
    logic                 w32;    // word format of the block being collected
    logic [JOB_LANES-1:0] lanes;  // job lanes whose words the buffer takes
    logic [JOB_LANES-1:0] need;   // lanes of the running pass still to send blocks
    logic                 nxt;    // the waiting pass's lanes are collected
  } buf_wr_t;

  // Arguments: the running pass's job lanes, those of them whose final block has been taken,
  // the waiting pass (valid, lanes, word format) and the running pass's word format.
  function automatic buf_wr_t buf_wr_sel(logic [JOB_LANES-1:0] lane_act,
                                         logic [JOB_LANES-1:0] fin_taken, logic nxt_valid,
                                         logic [JOB_LANES-1:0] nxt_lanes, logic nxt_w32, logic w32);
    buf_wr_t r;
    logic in_done;
    r.need  = lane_act & ~fin_taken;
    in_done = r.need == '0;
    r.nxt   = nxt_valid && (in_done || (w32 && nxt_w32 && ((nxt_lanes & r.need) == '0)));
    r.w32   = (in_done && nxt_valid) ? nxt_w32 : w32;
    r.lanes = r.need | (r.nxt ? nxt_lanes : '0);
    return r;
  endfunction

  // Job lanes whose half of the block buffer takes a word: a lane being collected whose block
  // is not complete; lane 1 only in SHA-224/256 format (a 64-bit block is lane 0's).
  function automatic logic [JOB_LANES-1:0] buf_open(logic w32, logic [JOB_LANES-1:0] lanes,
                                                    logic [JOB_LANES-1:0] full);
    logic [JOB_LANES-1:0] r;
    for (int unsigned l = 0; l < JOB_LANES; l++) begin
      r[l] = ((l == 0) || w32) && lanes[l] && !full[l];
    end
    return r;
  endfunction

  // Static configuration of the running pass.
  typedef struct packed {
    logic                  keccak;    // Keccak pass
    logic [JOB_LANES-1:0]  half_act;  // halves whose job lane still runs (both in 64-bit modes)
    logic [LANE_IDX_W-1:0] rate;      // Keccak rate in lanes
  } dp_cfg_t;

  // Sequencer state of the running pass (hce_core_seq); read by the core's other control
  // modules.
  typedef enum logic [2:0] {
    ST_IDLE,     // no pass: a waiting command starts one
    ST_INIT,     // initial value or zero state
    ST_LOAD,     // midstate or restore words
    ST_WAIT,     // waiting for a complete block (Keccak: round 0 runs here)
    ST_SHA_RUN,  // SHA-2 rounds
    ST_SHA_UPD,  // last chaining update step (the next block or pass may start in this cycle)
    ST_KEC_RUN,  // Keccak rounds 1..23
    ST_PRESENT   // final state offered to the squeeze unit (Keccak: round 0 of a squeeze
                 // permutation or of the next pass runs here)
  } core_seq_e;

endpackage

`default_nettype wire
