// Register parity checks and error report of the unified hash core.
//
// Function: takes the parity mismatches of the core's groups (bank lanes, chaining words,
// block buffer entries, precompute and constant registers, each from registers) and checks
// them where they are used: the chaining head words at each update step and every word of an
// offered state (offer_bad_o, to the offer's error flags at once), the taken block's entries,
// the precompute registers in each round, the constant register at each use. chain_err_o: the
// job lanes that this cycle's chaining checks end (the last update step's check belongs to the
// final state offered in the next cycle). reg_err_o: the job lanes that this cycle's checks
// end, one cycle later. par_err_*: the first failing word of a pass and job lane (group,
// lanes, address as the RAS unit's error sources; the bank's lowest failing lane, the chaining
// word or block entry with bit 4 or 5 for the upper half, pre_q 0 and dpre_q 1, the constant
// 0 with bit 8), one report per job lane and pass.
// Latency: reg_err_o, err_valid_o and par_err_* one cycle after the check; offer_bad_o and
// chain_err_o combinational. Handshakes: none.

`default_nettype none

module hce_core_par_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Pass configuration and events
    input wire logic w32_i,  // the running pass is SHA-224/256
    input wire logic keccak_i,  // ... Keccak
    input wire logic [hce_core_pkg::JOB_LANES-1:0] half_act_i,  // halves that run
    input wire logic pass_start_i,  // a pass starts: every lane may report again
    input wire logic [hce_core_pkg::JOB_LANES-1:0] join_lanes_i,  // lanes that join: ditto
    // Uses
    input wire logic [hce_core_pkg::JOB_LANES-1:0] take_i,  // lanes whose block is taken
    input wire logic take_w32_i,  // format of the taken block
    input wire logic take_kec_i,  // the taken block is a Keccak block
    input wire logic [hce_pkg::LANE_IDX_W-1:0] take_rate_i,  // its rate in lanes
    input wire logic chain_upd_i,  // a chaining update step reads the head words
    input wire logic sha_round_i,  // a round reads the precompute registers
    input wire logic const_use_i,  // the constant register is used
    input wire logic [hce_core_pkg::JOB_LANES-1:0] offer_lanes_i,  // offered halves
    input wire logic offer_keccak_i,  // the offered state is Keccak lanes
    input wire logic [hce_core_pkg::JOB_LANES-1:0] offer_in_set_i,  // ... held in the set
    input wire logic sqz_fire_i,  // the offered state is captured
    input wire logic [hce_core_pkg::JOB_LANES-1:0] sqz_taken_i,  // ... these halves
    // Mismatches of the groups
    input wire logic bank_err_i,  // a used bank lane is bad
    input wire logic [hce_pkg::LANES-1:0] lane_bad_i,
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_core_pkg::JOB_LANES-1:0] chain_bad_i,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_core_pkg::JOB_LANES-1:0] blk_bad_i,
    input wire logic [1:0][hce_core_pkg::JOB_LANES-1:0] pre_bad_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] const_bad_i,
    // Results
    output logic [hce_core_pkg::JOB_LANES-1:0] offer_bad_o,  // offered halves with a bad word
    output logic [hce_core_pkg::JOB_LANES-1:0] chain_err_o,  // job lanes a chaining check ends
    output logic [hce_core_pkg::JOB_LANES-1:0] reg_err_o,  // job lanes ended (registered)
    output logic err_valid_o,  // a check failed (registered)
    output logic par_err_valid_o,  // pulse: first failing word of a pass and lane
    output hce_pkg::core_par_err_t par_err_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  logic [CHAIN_WORDS-1:0][JOB_LANES-1:0] chain_chk;
  logic [MAX_RATE_LANES-1:0][JOB_LANES-1:0] blk_chk;
  logic [JOB_LANES-1:0] blk_chk_any;
  logic [JOB_LANES-1:0] pre_chk;
  logic [JOB_LANES-1:0] const_chk;
  logic [JOB_LANES-1:0] take_halves;
  logic [JOB_LANES-1:0] reg_err_d;
  core_par_err_t err_now;
  logic err_now_any;
  core_par_err_t err_q;
  logic [JOB_LANES-1:0] rep_done_q;  // lanes whose error this pass has been reported

  assign take_halves = take_w32_i ? take_i : {JOB_LANES{take_i[0]}};
  // Halves checked this cycle, per group.
  always_comb begin
    blk_chk = '0;
    for (int unsigned i = 0; i < MAX_RATE_LANES; i++) begin
      if (((take_kec_i ? 32'(take_rate_i) : 32'(SCHED_LANES))) > i) begin
        blk_chk[i] = blk_bad_i[i] & take_halves;
      end
    end
  end

  always_comb begin
    chain_chk = '0;
    if (chain_upd_i) begin
      chain_chk[CHAIN_HALF-1]  = chain_bad_i[CHAIN_HALF-1] & half_act_i;
      chain_chk[CHAIN_WORDS-1] = chain_bad_i[CHAIN_WORDS-1] & half_act_i;
    end
  end
  // Every word of an offered SHA-2 state, in the halves offered.
  always_comb begin
    offer_bad_o = '0;
    if (!offer_keccak_i) begin
      for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
        offer_bad_o = offer_bad_o | (chain_bad_i[k] & offer_lanes_i & ~offer_in_set_i);
      end
    end
  end
  assign pre_chk = sha_round_i ? ((pre_bad_i[0] | pre_bad_i[1]) & half_act_i) : '0;
  assign const_chk = (const_use_i && !keccak_i) ? (const_bad_i & half_act_i) :
                     (const_use_i ? const_bad_i : '0);

  function automatic logic [JOB_LANES-1:0] lanes_of(logic [JOB_LANES-1:0] halves, logic w32);
    return w32 ? halves : {JOB_LANES{halves != '0}};
  endfunction

  // The first failing word of this cycle, by group: bank, chaining, block buffer,
  // precompute, constant (RAS unit specification, "Error sources": the address fields).
  always_comb begin
    logic found;
    err_now     = '0;
    err_now_any = 1'b1;
    found       = 1'b0;
    if (bank_err_i) begin
      err_now.group = 3'(PAR_GRP_BANK);
      err_now.lanes = 2'b11;
      for (int unsigned i = 0; i < LANES; i++) begin
        if (lane_bad_i[i] && !found) begin
          err_now.addr = 16'(i);
          found        = 1'b1;
        end
      end
    end else if ((chain_chk != '0) || (sqz_fire_i && ((offer_bad_o & sqz_taken_i) != '0))) begin
      err_now.group = 3'(PAR_GRP_CHAIN);
      for (int unsigned h = 0; h < JOB_LANES; h++) begin
        for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
          if (!found && (chain_chk[k][h] || (sqz_fire_i && chain_bad_i[k][h] && sqz_taken_i[h] &&
                                             !offer_keccak_i))) begin
            err_now.addr  = 16'(k + 16 * h);
            err_now.lanes = lanes_of(JOB_LANES'(2'b01 << h), w32_i);
            found         = 1'b1;
          end
        end
      end
    end else if (blk_chk != '0) begin
      err_now.group = 3'(PAR_GRP_BLKBUF);
      for (int unsigned h = 0; h < JOB_LANES; h++) begin
        for (int unsigned i = 0; i < MAX_RATE_LANES; i++) begin
          if (!found && blk_chk[i][h]) begin
            err_now.addr  = 16'(i + 32 * h);
            err_now.lanes = lanes_of(JOB_LANES'(2'b01 << h), take_w32_i);
            found         = 1'b1;
          end
        end
      end
    end else if (pre_chk != '0) begin
      err_now.group = 3'(PAR_GRP_PRECOMP);
      for (int unsigned h = 0; h < JOB_LANES; h++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          if (!found && pre_bad_i[w][h] && half_act_i[h]) begin
            err_now.addr  = 16'(w + 16 * h);
            err_now.lanes = lanes_of(JOB_LANES'(2'b01 << h), w32_i);
            found         = 1'b1;
          end
        end
      end
    end else if (const_chk != '0) begin
      err_now.group = 3'(PAR_GRP_CONST);
      err_now.addr  = const_chk[0] ? 16'd0 : 16'd256;
      err_now.lanes = lanes_of(const_chk[0] ? 2'b01 : 2'b10, w32_i && !keccak_i);
    end else begin
      err_now_any = 1'b0;
    end
    // The report names job lanes: lane 0 for a whole-core pass.
    if (err_now_any && !(w32_i && !keccak_i)) begin
      err_now.lanes = 2'b01;
    end
  end

  // Lanes whose error of this cycle ends them (all checked groups but the bank, whose error
  // is taken at once through bank_err_i). The chaining checks' lanes also leave at once: the
  // check of a lane's last update step is the final state's, which may be offered and
  // captured in the next cycle, before reg_err_o.
  assign chain_err_o = lanes_of(chain_chk[CHAIN_HALF-1] | chain_chk[CHAIN_WORDS-1], w32_i);
  assign reg_err_d = chain_err_o | lanes_of(
      blk_chk_any, take_w32_i
  ) | lanes_of(
      pre_chk, w32_i
  ) | lanes_of(
      const_chk, w32_i && !keccak_i
  );
  always_comb begin
    blk_chk_any = '0;
    for (int unsigned i = 0; i < MAX_RATE_LANES; i++) begin
      blk_chk_any = blk_chk_any | blk_chk[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_err_o   <= '0;
      err_q       <= '0;
      err_valid_o <= 1'b0;
      rep_done_q  <= '0;
    end else begin
      reg_err_o   <= reg_err_d;
      err_q       <= err_now;
      err_valid_o <= err_now_any;
      if (pass_start_i) begin
        rep_done_q <= '0;
      end else begin
        rep_done_q <= (rep_done_q | (err_valid_o ? err_q.lanes : '0)) & ~join_lanes_i;
      end
    end
  end

  // One report per job lane and pass: its first failing word.
  assign par_err_valid_o = err_valid_o && ((err_q.lanes & ~rep_done_q) != '0);
  always_comb begin
    par_err_o       = err_q;
    par_err_o.lanes = err_q.lanes & ~rep_done_q;
  end

endmodule

`default_nettype wire
