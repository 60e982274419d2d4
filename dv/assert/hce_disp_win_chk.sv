// Checker of the dispatcher window's lane fill, bound to hce_disp_win (with LaneJobs).
//
// Function: an eligible window job (SHA-224/256 OP_HASH that may pair, not a chain, no
// FLAG_FENCE, no older job of its queue in the window) could run in any lane. While such a
// job is in the window and a lane is empty beside a busy one, a dual-lane job (lone, the first
// of a split pair, or a pair) is picked within Depth cycles of a free issue stage: only older
// window jobs go before it. While such a job is in the window and any lane has room (fewer
// than MaxJobs jobs, on a core that no tree job which may spill holds), one is picked within
// PairWaitFetchCycles + Depth such cycles: the longest
// lone wait for a partner, then the older window jobs (a pair that finds no core with room in
// both lanes sends one of its jobs alone to a lane with room). Written from the dispatcher
// microarchitecture, "Pick rules". Also: every window job's cust_rd is its cust_len not zero.
// Covers: the first job of a pair sent alone as a lane job.
// Input-only; bound by dv/assert/hce_disp_bind.sv. Latency and handshakes: none. No property
// is checked at the first clock edge, where a simulator may see the random initial values
// before the reset and the inputs are driven.

`default_nettype none

module hce_disp_win_chk #(
    parameter int unsigned NumCores = 4,  // engines
    parameter int unsigned MaxJobs = 2,  // jobs in flight per lane
    parameter int unsigned PairWaitFetchCycles = 320,  // longest lone wait
    parameter bit LaneJobs = 1'b0,  // the engine runs a lone paired header
    parameter int unsigned Depth = 4,  // window entries
    localparam int unsigned OccW = $clog2(MaxJobs + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Window and lane occupancy registers
    input wire logic [Depth-1:0] win_valid_i,
    input wire hce_disp_pkg::disp_job_t [Depth-1:0] win_job_i,
    input wire logic [NumCores-1:0][1:0][OccW-1:0] occ_i,
    input wire logic [NumCores-1:0] hold_i,  // a tree job that may spill holds the core
    // Issue stage and pick
    input wire logic iss_valid_i,  // the issue stage is full (no pick)
    input wire logic pick_iss_i,  // a job is picked into the issue stage
    input wire hce_disp_pkg::iss_kind_e pick_kind_i,
    input wire hce_disp_pkg::disp_job_t pick_job_i,  // the (first) job picked
    input wire logic first_picked_i,  // the picked job is the oldest eligible one
    input wire logic has_pair_i  // the oldest eligible job has a partner
);

  import hce_disp_pkg::*;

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

  localparam int unsigned ReuseBound = Depth;
  localparam int unsigned RoomBound = PairWaitFetchCycles + Depth;
  localparam int unsigned CntW = $clog2(RoomBound + 2);

  // Lanes: with room (fewer than MaxJobs jobs reserved), and empty beside a busy one; a core
  // held by a tree job that may spill has no room ("Core and lane choice").
  logic lane_room_any;
  logic lane_reuse_any;

  always_comb begin : lanes
    lane_room_any  = 1'b0;
    lane_reuse_any = 1'b0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        if ((32'(occ_i[c][l]) < MaxJobs) && !hold_i[c]) begin
          lane_room_any = 1'b1;
        end
        if ((occ_i[c][l] == '0) && (occ_i[c][1-l] != '0) && !hold_i[c]) begin
          lane_reuse_any = 1'b1;
        end
      end
    end
  end

  // An eligible window job that may go by queue order and has no fence.
  logic elig_any;

  always_comb begin : eligible
    elig_any = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      logic older;
      older = 1'b0;
      for (int unsigned j = 0; j < k; j++) begin
        if (win_valid_i[j] && (win_job_i[j].id.queue == win_job_i[k].id.queue)) begin
          older = 1'b1;
        end
      end
      if (win_valid_i[k] && win_job_i[k].pairable && !win_job_i[k].seq_pair &&
          !win_job_i[k].fence && !older) begin
        elig_any = 1'b1;
      end
    end
  end

  // Free issue cycles without a dual-lane pick while an eligible job and a lane empty beside a
  // busy one (a lane with room) are there.
  logic            lane_pick;
  logic [CntW-1:0] reuse_cnt_q;
  logic [CntW-1:0] room_cnt_q;

  assign lane_pick = pick_iss_i && pick_job_i.pairable && !pick_job_i.seq_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
    if (!rst_ni) begin
      reuse_cnt_q <= '0;
      room_cnt_q  <= '0;
    end else begin
      if (!(lane_reuse_any && elig_any) || lane_pick) begin
        reuse_cnt_q <= '0;
      end else if (!iss_valid_i && (reuse_cnt_q != '1)) begin
        reuse_cnt_q <= reuse_cnt_q + CntW'(1);
      end
      if (!(lane_room_any && elig_any) || lane_pick) begin
        room_cnt_q <= '0;
      end else if (!iss_valid_i && (room_cnt_q != '1)) begin
        room_cnt_q <= room_cnt_q + CntW'(1);
      end
    end
  end

  // Every window job's read flag is its N/S (or template) length not zero: the issue stage
  // reads the flag, not the length.
  logic cust_rd_bad;

  always_comb begin : cust_rd_check
    cust_rd_bad = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (win_valid_i[k] && (win_job_i[k].cust_rd != (win_job_i[k].cust_len != '0))) begin
        cust_rd_bad = 1'b1;
      end
    end
  end

  a_cust_rd :
  assert property (@(posedge clk_i) disable iff (chk_off) !cust_rd_bad)
  else $error("disp window: a job's cust_rd does not match its cust_len");

  if (LaneJobs) begin : gen_lane_fill
    a_reuse_lane_filled :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(reuse_cnt_q) < ReuseBound)
    else
      $error("disp window: an empty lane beside a busy one waited %0d issue cycles", reuse_cnt_q);

    a_lane_room_used :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(room_cnt_q) < RoomBound)
    else $error("disp window: a lane with room waited %0d issue cycles", room_cnt_q);

    c_pair_split :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        pick_iss_i && first_picked_i && has_pair_i && (pick_kind_i == ISS_LANE));
  end

endmodule

`default_nettype wire
