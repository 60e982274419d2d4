// Node stack checker, bound to every hce_seq_stack.
//
// Function: the step control's push and pop pulses only while the stack is not busy and never
// together; at most one RAM operation per cycle (node write, node read, scrub read, scrub
// write-back); the scrub request held until granted with its address stable (the RAS unit's
// side of the handshake), a grant only with a request, a write-back only after a corrected
// scrub read, the scrub read decoded two cycles after its grant; the error report one-hot
// (corrected or uncorrectable); the injection done pulse only while a mask is
// applied. Input-only. Latency and handshakes: none.
// No property is checked at time 0, where a simulator may see a clock edge on the random
// initial values before the reset and the inputs are driven.

`default_nettype none

module hce_seq_stack_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Operations of the step control
    input wire logic push_i,
    input wire logic pop_i,
    input wire logic busy_o,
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
    input wire logic ras_stk_scrub_valid_i,
    input wire logic ras_stk_scrub_ready_o,
    input wire logic [hce_pkg::STK_ADDR_W-1:0] ras_stk_scrub_addr_i,
    input wire logic stk_ras_err_valid_o,
    input wire hce_pkg::stk_err_t stk_ras_err_o
);

  a_op_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) (push_i || pop_i) |->
                   !busy_o)
  else $error("node stack push or pop while the stack is busy");

  a_op_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) !(push_i && pop_i))
  else $error("node stack push and pop in one cycle");

  a_one_ram_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) $onehot0(
      {op_wr_i, op_rd_i, scr_rd_i, scr_wb_i}
  ))
  else $error("more than one node stack RAM operation in a cycle");

  a_scrub_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   ras_stk_scrub_valid_i && !ras_stk_scrub_ready_o |=> ras_stk_scrub_valid_i)
  else $error("node stack scrub request withdrawn before its grant");

  a_scrub_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   ras_stk_scrub_valid_i && !ras_stk_scrub_ready_o |=>
                   $stable(
      ras_stk_scrub_addr_i
  ))
  else $error("node stack scrub address changed while the request waited");

  a_scrub_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   ras_stk_scrub_ready_o |-> ras_stk_scrub_valid_i)
  else $error("node stack scrub granted with no request");

  a_scrub_read_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   scr_rd_i |-> ##2 (scr_dec_i && rd_valid_i))
  else $error("node stack scrub read not decoded two cycles after its grant");

  a_scrub_wb_corr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0)) scr_wb_i |-> $past(
      scr_dec_i && rd_valid_i && rd_corr_i
  ))
  else $error("node stack scrub write-back without a corrected read");

  a_err_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   stk_ras_err_valid_o |-> $onehot(
      {stk_ras_err_o.corr, stk_ras_err_o.uncorr}
  ))
  else $error("node stack error report neither or both corrected and uncorrectable");

  a_inj_done_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || ($time == 0))
                   stk_ras_inj_done_o |-> (ras_stk_inj_wr_i || ras_stk_inj_rd_i))
  else $error("node stack injection done with no injection mask applied");

endmodule

`default_nettype wire
