// Checker of the framing unit's job sequencer (hce_pad_seq): per-lane header registers, lane
// jobs and the shared command ports.
//
// Function: a header register is loaded only while empty and taken only while full or passed
// by (never overwritten while it holds a header); a lane takes a header only while idle, so a
// lane never holds two jobs; a whole-core job never runs beside a lane-1 job; the core command
// names only lanes in their command state, and a command offered and not taken keeps its
// lanes (an aborted lane excepted); the squeeze command is offered only by a lane in its
// squeeze state and keeps its lane until taken. Written from the framing unit specification
// (doc/pad.rst, "Job sequencer"). Input-only; bound by dv/assert/hce_pad_bind.sv.
// Latency, handshakes: none.

`default_nettype none

module hce_pad_seq_chk (
    input wire logic       clk_i,             // eclk
    input wire logic       rst_ni,            // reset, active low
    input wire logic [1:0] abort_i,           // lane aborts
    input wire logic [1:0] hd_valid_q,        // header registers full
    input wire logic [1:0] hd_load,           // header register loaded
    input wire logic [1:0] hdr_take,          // lane takes its offered header
    input wire logic [1:0] lane_idle,         // lane state machine idle
    input wire logic [1:0] lane_cmd,          // lane in its command state
    input wire logic [1:0] lane_sqz,          // lane in its squeeze state
    input wire logic       whole_q,           // lane 0 runs a whole-core job
    input wire logic [1:0] lane_busy,         // lane runs a job
    input wire logic       core_cmd_valid_o,  // core command offered
    input wire logic       core_cmd_ready_i,  // core command taken
    input wire logic [1:0] core_cmd_lanes,    // its lanes
    input wire logic       sqz_valid_o,       // squeeze command offered
    input wire logic       sqz_ready_i,       // squeeze command taken
    input wire logic       sqz_lane           // its lane
);

  // The simulation starts from random state: nothing is checked before the first reset.
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_rst_n;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign chk_rst_n = rst_ni && reset_seen;

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    a_hd_load_empty :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n) hd_load[l] |-> !hd_valid_q[l])
    else $error("lane %0d header register loaded while it holds a header", l);

    a_take_idle :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n) hdr_take[l] |-> lane_idle[l])
    else $error("lane %0d took a header while it holds a job", l);

    a_cmd_lane_ready :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n)
        core_cmd_valid_o && core_cmd_lanes[l] |-> lane_cmd[l])
    else $error("core command names lane %0d, which is not in its command state", l);
  end : gen_lane

  a_whole_alone :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) whole_q |-> !lane_busy[1])
  else $error("a lane-1 job runs beside a whole-core job");

  a_cmd_lanes_held :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      core_cmd_valid_o && !core_cmd_ready_i && (abort_i == '0) |=>
      (core_cmd_lanes & ~$past(
      core_cmd_lanes
  )) == '0)
  else $error("an offered core command gained a lane before it was taken");

  a_sqz_lane_state :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) sqz_valid_o |-> lane_sqz[sqz_lane])
  else $error("squeeze command of lane %0d offered outside its squeeze state", sqz_lane);

  a_sqz_lane_held :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sqz_valid_o && !sqz_ready_i |=> sqz_valid_o && (sqz_lane == $past(
      sqz_lane
  )))
  else $error("offered squeeze command changed its lane before it was taken");

  c_cmd_two_lanes :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      core_cmd_valid_o && core_cmd_ready_i && (core_cmd_lanes == 2'b11));

  c_lane1_beside_lane0 :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n) hdr_take[1] && lane_busy[0]);

endmodule

`default_nettype wire
