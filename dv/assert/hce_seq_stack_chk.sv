// Node stack checker, bound to every hce_seq_stack.
//
// Function: the step control's push and pop pulses only while the stack is not busy and never
// together; no push on a stack without room for the node unless it spills, and no pop below the
// bottom; the spill, refill request and refill data handshakes (payload held), refill words only
// for a requested refill, a spill done only for a spill in flight, a refill request only with no
// spill in flight, a spill only with no refill outstanding; at most one
// RAM operation per cycle (node write, node read, scrub read, scrub write-back); the scrub request
// held until granted with its address stable (the RAS unit's side of the handshake), a grant only
// with a request, a write-back only after a corrected scrub read, the scrub read decoded two cycles
// after its grant; the error report one-hot (corrected or uncorrectable); the injection done pulse
// only while a mask is applied, at an access that the access strobes announce (a node write or
// pop read, never a scrub access). Input-only. Latency and handshakes: none. No property is
// checked at the first clock edge, where a simulator may see the random initial values before
// the reset and the inputs are driven.

`default_nettype none

module hce_seq_stack_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Operations of the step control
    input wire logic push_i,
    input wire logic pop_i,
    input wire logic busy_o,
    input wire logic push_go_i,  // a push starts
    input wire logic pop_go_i,  // a pop starts
    input wire logic [3:0] words_i,  // W, words of a node
    input wire logic [hce_pkg::STK_ADDR_W:0] sp_i,  // stack words in use
    input wire logic deep_i,  // the depth has reached the RAM's capacity: a push spills
    input wire logic [4:0] dep_i,  // depth in nodes
    // Spill and refill
    input wire logic spill_valid_o,
    input wire logic spill_ready_i,
    input wire hce_pkg::spill_beat_t spill_o,
    input wire logic spill_start_i,  // a spill's first word is sent
    input wire logic spill_done_valid_i,
    input wire logic [4:0] infl_i,  // spill writes without a response
    input wire logic rf_req_valid_o,
    input wire logic rf_req_ready_i,
    input wire hce_pkg::rf_req_t rf_req_o,
    input wire logic rf_dat_valid_i,
    input wire logic rf_dat_ready_o,
    input wire hce_pkg::rf_beat_t rf_dat_i,
    input wire logic [4:0] pend_i,  // refills queued and not landed
    input wire logic [4:0] unreq_i,  // of those, not yet requested
    // RAM operations of both sources
    input wire logic op_wr_i,
    input wire logic op_rd_i,
    input wire logic scr_rd_i,
    input wire logic scr_wb_i,
    input wire logic scr_dec_i,  // the scrubber's decode cycle
    input wire logic rd_valid_i,
    input wire logic rd_corr_i,
    // RAS ports
    input wire logic ras_stk_inj_wr_i,
    input wire logic ras_stk_inj_rd_i,
    input wire logic stk_ras_inj_done_o,
    input wire logic stk_ras_inj_wr_acc_o,
    input wire logic stk_ras_inj_rd_acc_o,
    input wire logic ras_stk_scrub_valid_i,
    input wire logic ras_stk_scrub_ready_o,
    input wire logic [hce_pkg::STK_ADDR_W-1:0] ras_stk_scrub_addr_i,
    input wire logic stk_ras_err_valid_o,
    input wire hce_pkg::stk_err_t stk_ras_err_o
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

  a_op_when_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) (push_i || pop_i) |-> !busy_o)
  else $error("node stack push or pop while the stack is busy");

  a_op_one :
  assert property (@(posedge clk_i) disable iff (chk_off) !(push_i && pop_i))
  else $error("node stack push and pop in one cycle");

  // A push below the capacity finds room for its node (a deeper one spills first); no pop below
  // the bottom.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (chk_off)
      push_go_i && !deep_i |-> 32'(sp_i) + 32'(words_i) <= hce_pkg::STK_WORDS)
  else $error("node stack push on a full stack: %0d words in use, node of %0d", sp_i, words_i);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (chk_off)
      pop_go_i |-> (dep_i != '0) && (32'(sp_i) >= 32'(words_i)))
  else $error("node stack pop below the bottom: %0d words in use, node of %0d", sp_i, words_i);

  hce_hs_chk #(
      .Width($bits(hce_pkg::spill_beat_t))
  ) u_spill_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(spill_valid_o),
      .ready_i(spill_ready_i),
      .data_i (spill_o)
  );

  hce_hs_chk #(
      .Width($bits(hce_pkg::rf_req_t))
  ) u_rf_req_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rf_req_valid_o),
      .ready_i(rf_req_ready_i),
      .data_i (rf_req_o)
  );

  hce_hs_chk #(
      .Width($bits(hce_pkg::rf_beat_t))
  ) u_rf_dat_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rf_dat_valid_i),
      .ready_i(rf_dat_ready_o),
      .data_i (rf_dat_i)
  );

  // Ordering of spills and refills (sequencer document, "Spill and refill interfaces"): a
  // refill is requested only when every spill has its response, so it never overtakes the write
  // of its node; a spill starts only when no refill is outstanding, so it never reads a slot
  // whose node has still to land.
  a_rf_req_after_spills :
  assert property (@(posedge clk_i) disable iff (chk_off) rf_req_valid_o |-> (infl_i == '0))
  else $error("node stack refill requested with %0d spill writes in flight", infl_i);

  a_spill_no_refill :
  assert property (@(posedge clk_i) disable iff (chk_off) spill_start_i |-> (pend_i == '0))
  else $error("node stack spill with %0d refills outstanding", pend_i);

  a_rf_dat_requested :
  assert property (@(posedge clk_i) disable iff (chk_off) rf_dat_valid_i |-> (pend_i != unreq_i))
  else $error("node stack refill word with no refill requested");

  a_spill_done_inflight :
  assert property (@(posedge clk_i) disable iff (chk_off) spill_done_valid_i |-> (infl_i != '0))
  else $error("node stack spill done with no spill write in flight");

  a_one_ram_op :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      {op_wr_i, op_rd_i, scr_rd_i, scr_wb_i}
  ))
  else $error("more than one node stack RAM operation in a cycle");

  a_scrub_valid_held :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   ras_stk_scrub_valid_i && !ras_stk_scrub_ready_o |=> ras_stk_scrub_valid_i)
  else $error("node stack scrub request withdrawn before its grant");

  a_scrub_addr_stable :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   ras_stk_scrub_valid_i && !ras_stk_scrub_ready_o |=>
                   $stable(
      ras_stk_scrub_addr_i
  ))
  else $error("node stack scrub address changed while the request waited");

  a_scrub_grant_req :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   ras_stk_scrub_ready_o |-> ras_stk_scrub_valid_i)
  else $error("node stack scrub granted with no request");

  a_scrub_read_decoded :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   scr_rd_i |-> ##2 (scr_dec_i && rd_valid_i))
  else $error("node stack scrub read not decoded two cycles after its grant");

  a_scrub_wb_corr :
  assert property (@(posedge clk_i) disable iff (chk_off) scr_wb_i |-> $past(
      scr_dec_i && rd_valid_i && rd_corr_i
  ))
  else $error("node stack scrub write-back without a corrected read");

  a_err_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) stk_ras_err_valid_o |-> $onehot(
      {stk_ras_err_o.corr, stk_ras_err_o.uncorr}
  ))
  else $error("node stack error report neither or both corrected and uncorrectable");

  a_inj_done_armed :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   stk_ras_inj_done_o |-> (ras_stk_inj_wr_i || ras_stk_inj_rd_i))
  else $error("node stack injection done with no injection mask applied");

  // The RAS unit enables one core's stack by these strobes: a masked access that they did not
  // announce could be taken by two cores in one cycle.
  a_inj_done_announced :
  assert property (@(posedge clk_i) disable iff (chk_off) stk_ras_inj_done_o |->
      (ras_stk_inj_wr_i && stk_ras_inj_wr_acc_o) || (ras_stk_inj_rd_i && stk_ras_inj_rd_acc_o))
  else $error("node stack injection taken at an access its strobes did not announce");

  a_inj_acc_ops :
  assert property (@(posedge clk_i) disable iff (chk_off)
      stk_ras_inj_wr_acc_o == op_wr_i && stk_ras_inj_rd_acc_o == op_rd_i)
  else $error("node stack access strobes differ from the node write and pop read");

endmodule

`default_nettype wire
