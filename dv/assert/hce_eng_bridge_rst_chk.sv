// Checker of the engine bridge's recovery from an engine reset alone, bound to every
// hce_eng_bridge_rst.
//
// Function: nothing crosses while the reset level is held (no header or beat written into a
// crossing FIFO, no return taken from it); the per-lane counts stay within the jobs a lane can
// hold; after the reset edge no job is counted in the crossing; a made status only with a
// job identity to give it; beats dropped only for lost streams; the unit busy while anything
// of a recovery is left. Written from the module's header and the dispatcher document,
// "Reset of one domain alone". Input-only. Latency and handshakes: none.

`default_nettype none

module hce_eng_bridge_rst_chk #(
    parameter int unsigned IdDepth = 4,  // jobs a lane can hold
    parameter int unsigned CntW    = 3   // width of the per-lane counts
) (
    input wire logic                 clk_i,          // aclk
    input wire logic                 rst_ni,         // aclk reset
    input wire logic                 hold_i,         // reset level held
    input wire logic                 lost_i,         // reset edge
    input wire logic                 jfifo_valid_i,  // header written
    input wire logic                 jfifo_ready_i,
    input wire logic [1:0]           dfifo_valid_i,  // beat written
    input wire logic [1:0]           dfifo_ready_i,
    input wire logic                 rfifo_valid_i,  // return taken
    input wire logic                 rfifo_ready_i,
    input wire logic [1:0][CntW-1:0] nosts_i,
    input wire logic [1:0][CntW-1:0] fab_i,
    input wire logic [1:0][CntW-1:0] swallow_i,
    input wire logic [1:0][CntW-1:0] drop_i,
    input wire logic [1:0]           fab_take_i,
    input wire logic [1:0]           id_valid_i,
    input wire logic [1:0]           beat_drop_i,
    input wire logic                 busy_i
);

  // The initial value is the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  a_hold_no_header :
  assert property (@(posedge clk_i) disable iff (chk_off)
      hold_i |-> !(jfifo_valid_i && jfifo_ready_i))
  else $error("job header written into the crossing while the engine reset level is held");
  a_hold_no_beat :
  assert property (@(posedge clk_i) disable iff (chk_off)
      hold_i |-> (dfifo_valid_i & dfifo_ready_i) == 2'b00)
  else $error("lane beat written into the crossing while the engine reset level is held");
  a_hold_no_return :
  assert property (@(posedge clk_i) disable iff (chk_off)
      hold_i |-> !(rfifo_valid_i && rfifo_ready_i))
  else $error("engine return taken while the engine reset level is held");
  a_lost_clears :
  assert property (@(posedge clk_i) disable iff (chk_off) lost_i |=> nosts_i == '0)
  else $error("jobs still counted in the crossing after the engine reset edge");

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    a_counts_bound :
    assert property (@(posedge clk_i) disable iff (chk_off)
        (32'(nosts_i[l]) + 32'(fab_i[l]) <= IdDepth) && (32'(swallow_i[l]) <= 1) &&
        (32'(drop_i[l]) <= IdDepth + 1))
    else $error("lane %0d recovery counts out of range", l);
    a_fab_has_id :
    assert property (@(posedge clk_i) disable iff (chk_off) fab_take_i[l] |-> id_valid_i[l])
    else $error("lane %0d status made with no job identity", l);
    a_drop_lost :
    assert property (@(posedge clk_i) disable iff (chk_off) beat_drop_i[l] |-> drop_i[l] != '0)
    else $error("lane %0d beat dropped with no lost stream", l);
  end

  a_busy :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (fab_i != '0 || swallow_i != '0 || drop_i != '0 || hold_i) |-> busy_i)
  else $error("recovery in progress but the unit reads idle");

  // Cover points: an engine reset seen with jobs in the crossing, a made status, a dropped
  // beat and a dropped header.
  c_lost_jobs :
  cover property (@(posedge clk_i) disable iff (chk_off) lost_i && nosts_i != '0);
  c_fab :
  cover property (@(posedge clk_i) disable iff (chk_off) fab_take_i != 2'b00);
  c_drop :
  cover property (@(posedge clk_i) disable iff (chk_off) beat_drop_i != 2'b00);
  c_swallow :
  cover property (@(posedge clk_i) disable iff (chk_off) swallow_i != '0);

endmodule

`default_nettype wire
