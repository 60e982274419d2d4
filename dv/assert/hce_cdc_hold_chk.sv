// Checker of the word crossing cell (hce_cdc_hold), bound to every instance.
//
// Function: source side: no word is taken while one is in flight; the hold register does not
// change while its word is in flight; an acknowledge ends a word in flight; a taken word is
// valid in the hold register. Destination side: a word is shown for one cycle; a word shown
// while its hold register still holds it is that word; a word is shown only where the hold
// register had one. Cover points: a word delivered, a source waiting for the acknowledge.
// Input-only. Latency and handshakes: none. Every property uses |-> or |=> only.

`default_nettype none

module hce_cdc_hold_chk #(
    parameter int unsigned Width = 8  // data bits
) (
    input wire logic             src_clk_i,
    input wire logic             src_rst_ni,
    input wire logic             src_take_i,    // source handshake
    input wire logic             src_pend_i,    // a word in flight
    input wire logic             src_ack_i,     // acknowledge pulse
    input wire logic             src_valid_i,   // source valid
    input wire logic             src_ready_i,   // source ready
    input wire logic             hold_valid_i,  // hold register's valid bit
    input wire logic [Width-1:0] hold_data_i,   // hold register's word
    input wire logic             dst_clk_i,
    input wire logic             dst_rst_ni,
    input wire logic             dst_valid_i,   // word shown
    input wire logic [Width-1:0] dst_data_i     // its data
);

  // The checks of each side start at the first reset of its domain, armed at its falling edge
  // or at a clock edge of the domain while it is low: a reset low from time 0 (a synchronized
  // reset whose flop starts at 0) has no falling edge, and before the first reset the state is
  // random. The initial values are the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   src_armed = 1'b0;
  bit   dst_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic src_off;
  logic dst_off;

  always @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) src_armed <= 1'b1;
  end

  always @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) dst_armed <= 1'b1;
  end

  assign src_off = !src_rst_ni || !src_armed;
  assign dst_off = !dst_rst_ni || !dst_armed || src_off;

  a_no_take_in_flight :
  assert property (@(posedge src_clk_i) disable iff (src_off) src_take_i |-> !src_pend_i)
  else $error("hce_cdc_hold: word taken while another is in flight");

  a_hold_stable :
  assert property (@(posedge src_clk_i) disable iff (src_off) src_pend_i && !src_ack_i |=> $stable(
      {hold_valid_i, hold_data_i}
  ))
  else $error("hce_cdc_hold: hold register changed while its word was in flight");

  a_ack_in_flight :
  assert property (@(posedge src_clk_i) disable iff (src_off) src_ack_i |-> src_pend_i)
  else $error("hce_cdc_hold: acknowledge without a word in flight");

  a_take_loads :
  assert property (@(posedge src_clk_i) disable iff (src_off) src_take_i |=>
      hold_valid_i && src_pend_i)
  else $error("hce_cdc_hold: a taken word is not held");

  a_src_valid_held :
  assert property (@(posedge src_clk_i) disable iff (src_off) src_valid_i && !src_ready_i |=>
      src_valid_i)
  else $error("hce_cdc_hold: source valid dropped before ready");

  a_dst_pulse :
  assert property (@(posedge dst_clk_i) disable iff (dst_off) dst_valid_i |=> !dst_valid_i)
  else $error("hce_cdc_hold: a word shown for more than one cycle");

  a_dst_word :
  assert property (@(posedge dst_clk_i) disable iff (dst_off) dst_valid_i && hold_valid_i |->
      (dst_data_i == hold_data_i))
  else $error("hce_cdc_hold: shown word differs from the held word");

  a_dst_from_word :
  assert property (@(posedge dst_clk_i) disable iff (dst_off) dst_valid_i |-> $past(hold_valid_i))
  else $error("hce_cdc_hold: a word shown where none was held");

  c_delivered :
  cover property (@(posedge dst_clk_i) disable iff (dst_off) dst_valid_i);
  c_src_waits :
  cover property (@(posedge src_clk_i) disable iff (src_off) src_valid_i && !src_ready_i);

endmodule

`default_nettype wire
