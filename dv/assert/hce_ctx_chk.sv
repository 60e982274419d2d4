// Context store checker, bound to every hce_ctx.
//
// Function: no slot held by two engines (a transfer or an open part, one comparison per pair of
// engines), at most one RAM operation per cycle, the port granted only while it is free and to one
// engine, RAM operations, flag updates and the done pulse only from the port holder (from its grant
// cycle on); per engine, the restore words of a transfer numbered 0, 1, ... with last on word 7
// (SHA-2) or 24 (Keccak) and no partial word while state words are still owed; an abort of the
// engine ends its restore (no word of it offered after the abort cycle); no write injection
// mask at the RAM on a zero fill write. Input-only. Latency
// and handshakes: none. No property is checked at the first clock edge, where a simulator may see
// the random initial values before the reset and the inputs are driven.

`default_nettype none

module hce_ctx_chk #(
    parameter int unsigned NumEng = 4,  // engines
    parameter int unsigned NumCtx = 64,  // slots
    localparam int unsigned EngW = hce_pkg::clog2_min1(NumEng)
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Slots held by each engine
    input wire logic [NumEng-1:0] hold_valid_i,
    input wire logic [NumEng-1:0][hce_pkg::CTX_W-1:0] hold_slot_i,
    // Port arbitration
    input wire logic [NumEng-1:0] port_req_i,
    input wire logic [NumEng-1:0] port_gnt_i,
    input wire logic [NumEng-1:0] port_done_i,
    input wire logic port_free_i,  // no holder, no scrub
    input wire logic busy_i,
    input wire logic [EngW-1:0] owner_i,
    // RAM operations of every source
    input wire logic [NumEng-1:0] eng_rd_i,
    input wire logic [NumEng-1:0] eng_wr_i,
    input wire logic zf_wr_i,
    input wire logic scr_rd_i,
    input wire logic scr_wb_i,
    input wire logic inj_wr_i,  // write injection level at the RAM
    // Valid flag updates
    input wire logic [NumEng-1:0] flag_set_i,
    input wire logic [NumEng-1:0] flag_clr_i,
    input wire logic [NumCtx-1:0] flags_i,
    // Restore words and partial-block words to each engine
    input wire logic [NumEng-1:0] state_valid_i,
    input wire logic [NumEng-1:0] state_ready_i,
    input wire hce_core_pkg::core_state_word_t [NumEng-1:0] state_word_i,
    input wire logic [NumEng-1:0] part_valid_i,
    input wire logic [NumEng-1:0] part_ready_i,
    input wire logic [NumEng-1:0] abort_i  // engine's abort of its open part
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  a_one_ram_op :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      {eng_rd_i, eng_wr_i, zf_wr_i, scr_rd_i, scr_wb_i}
  ))
  else $error("more than one context store RAM operation in a cycle");

  // The zero fill is the RAM's initialization, not a functional write: it never takes an
  // injection, which stays armed for the next commit, clear or scrub write-back.
  a_no_inj_fill :
  assert property (@(posedge clk_i) disable iff (chk_off) zf_wr_i |-> !inj_wr_i)
  else $error("context store zero fill write with an injection mask");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(port_gnt_i))
  else $error("context store port granted to two engines");

  a_gnt_free :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (port_gnt_i != '0) |-> port_free_i && ((port_gnt_i & port_req_i) == port_gnt_i))
  else $error("context store port granted while held, or to an engine that did not ask");

  // The other engines' resident slots are cleared from these pulses: one source at a time.
  a_flag_evt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(flag_set_i | flag_clr_i))
  else $error("two engines set or cleared context store valid flags in one cycle");

  for (genvar e = 0; e < NumEng; e++) begin : gen_eng
    a_op_holder :
    assert property (@(posedge clk_i) disable iff (chk_off)
        (eng_rd_i[e] || eng_wr_i[e] || flag_set_i[e] || flag_clr_i[e] || port_done_i[e]) |->
        port_gnt_i[e] || (busy_i && (32'(owner_i) == e)))
    else $error("engine %0d used the context store port without holding it", e);

    a_req_held :
    assert property (@(posedge clk_i) disable iff (chk_off)
        port_req_i[e] && !port_gnt_i[e] |=> port_req_i[e])
    else $error("engine %0d dropped its port request before the grant", e);

    // Restore word count: the next index expected, 0 between transfers. An abort ends the
    // restore (the store drops the words not yet taken, the core the pass they were for).
    logic [hce_pkg::LANE_IDX_W-1:0] exp_idx_q;
    logic                           st_fire;

    assign st_fire = state_valid_i[e] && state_ready_i[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin : exp_idx_reg
      if (!rst_ni) begin
        exp_idx_q <= '0;
      end else if (abort_i[e]) begin
        exp_idx_q <= '0;
      end else if (st_fire) begin
        exp_idx_q <= state_word_i[e].last ? '0 : (state_word_i[e].idx + 1'b1);
      end
    end

    a_state_idx :
    assert property (@(posedge clk_i) disable iff (chk_off)
        st_fire |-> (state_word_i[e].idx == exp_idx_q))
    else $error("engine %0d: restore word %0d, expected %0d", e, state_word_i[e].idx, exp_idx_q);

    a_state_last :
    assert property (@(posedge clk_i) disable iff (chk_off)
        st_fire && state_word_i[e].last |->
        (32'(state_word_i[e].idx) == hce_pkg::CTX_SHA2_STATE_WORDS - 1) ||
        (32'(state_word_i[e].idx) == hce_pkg::CTX_KECCAK_STATE_WORDS - 1))
    else $error("engine %0d: last restore word at index %0d", e, state_word_i[e].idx);

    // A restore word offered in an abort cycle is dropped (the core takes none in that cycle
    // and its pass is gone after it): the store drops the rest of the restore with it, so no
    // word of the aborted restore is offered after the abort.
    a_state_gone_after_abort :
    assert property (@(posedge clk_i) disable iff (chk_off) abort_i[e] |=> !state_valid_i[e])
    else $error("engine %0d: restore word offered after the abort of its restore", e);

    a_part_after_state :
    assert property (@(posedge clk_i) disable iff (chk_off)
        part_valid_i[e] && part_ready_i[e] |-> (exp_idx_q == '0))
    else $error("engine %0d: partial-block word before the last restore word", e);

    for (genvar f = e + 1; f < NumEng; f++) begin : gen_pair
      a_slot_once :
      assert property (@(posedge clk_i) disable iff (chk_off)
          !(hold_valid_i[e] && hold_valid_i[f] && (hold_slot_i[e] == hold_slot_i[f])))
      else $error("engines %0d and %0d hold context slot %0d", e, f, hold_slot_i[e]);
    end
  end

endmodule

`default_nettype wire
