// Block-order checker of the chain and tree sequencer's pass pairing (hce_seq), bound to every
// instance.
//
// Function: a dual-lane pass (a command naming lanes 2'b11) starts only when the first block
// of both lanes is in the core's buffer, and a lane's second block waits for its half of the
// buffer to empty at that start. So a block load offered to the core while the step control
// owns it never names a lane whose next block is the second of a dual-lane pass while the
// other lane's first block of that pass is not loaded: the offer could never be taken, and
// held at the port it keeps the other lane's first block out (the engine stops). Each lane's
// blocks are counted from the core's own ports: from a command naming the lane to its first
// block load. An abort of either lane ends the pass's wait for the other.
// Written from the core's block buffer rules (core microarchitecture, "Block buffer" and
// "Per-lane jobs") and the sequencer specification ("In-flight pairing"). Input-only.
// Latency and handshakes: none.

`default_nettype none

module hce_seq_pair_chk (
    input wire logic                     clk_i,             // eclk
    input wire logic                     rst_ni,            // eclk reset, active low
    input wire logic                     own_seq_q,         // the step control owns the core
    input wire logic                     whole_run,         // lane 0 runs a whole-core job
    input wire logic                     core_cmd_valid_o,  // pass command to the core
    input wire logic                     core_cmd_ready_i,
    input wire hce_pkg::core_cmd_t       core_cmd_o,
    input wire logic                     core_blk_valid_o,  // one-cycle block load to the core
    input wire logic                     core_blk_ready_i,
    input wire hce_pkg::core_blk_t       core_blk_o,
    input wire logic               [1:0] ctl_abort          // abort pulse per job lane
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  logic       cmd_fire;
  logic       blk_fire;
  logic       paired;  // the step controls share the core (not a whole-core job)
  logic [1:0] dual_q;  // per lane: its last command was a dual-lane one
  logic [1:0] loaded_q;  // per lane: a block was loaded since its last command
  logic [1:0] second;  // per lane: the offered block is the second of a dual-lane pass
  logic [1:0] owes;  // per lane: its first block of a dual-lane pass is not loaded

  assign paired   = own_seq_q && !whole_run;
  assign cmd_fire = paired && core_cmd_valid_o && core_cmd_ready_i;
  assign blk_fire = paired && core_blk_valid_o && core_blk_ready_i;

  always_ff @(posedge clk_i) begin
    if (chk_off || (ctl_abort != 2'b00)) begin
      dual_q   <= 2'b00;
      loaded_q <= 2'b00;
    end else begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (cmd_fire && core_cmd_o.lanes[l]) begin
          dual_q[l]   <= core_cmd_o.lanes == 2'b11;
          loaded_q[l] <= 1'b0;
        end else if (blk_fire && core_blk_o.lanes[l]) begin
          loaded_q[l] <= 1'b1;
        end
      end
    end
  end

  assign second = dual_q & loaded_q & ((dual_q == 2'b11) ? 2'b11 : 2'b00);
  assign owes   = dual_q & ~loaded_q & ((dual_q == 2'b11) ? 2'b11 : 2'b00);

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    a_second_after_first :
    assert property (@(posedge clk_i) disable iff (chk_off)
        !(paired && core_blk_valid_o && core_blk_o.lanes[l] && second[l] && owes[1-l]))
    else
      $error(
          "lane %0d offers the second block of a dual-lane pass before lane %0d's first block",
          l,
          1 - l
      );
  end

  c_second_waits :
  cover property (@(posedge clk_i) disable iff (chk_off)
      paired && (second != 2'b00) && (owes != 2'b00));

endmodule

`default_nettype wire
