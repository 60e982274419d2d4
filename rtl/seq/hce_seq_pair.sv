// Pass pairing of the chain and tree sequencer: joins the two job lanes' step controls on the
// core's one command, block, midstate and final-state ports.
//
// Function: a lane's command goes together with the other lane's as one dual-lane SHA-256
// command (lanes 2'b11) when both offer one with the same start; a lane goes alone when the
// other lane offers none and has none coming on its own (cmd_soon_i: no pass in flight and no
// command due without this lane's), or offers one with another start (lane 0 first). A
// whole-core job (lane 0 only, lane 1 idle) passes straight through. Midstates follow their
// commands in order (a two-entry queue of the lane masks of the CINIT_MIDSTATE commands sent):
// the head command's lanes give one midstate load, taken when each of them offers its
// midstate. Blocks go together when both lanes offer one in the same cycle, else lane 0's
// first; in a dual-lane pass a lane's second block waits for the other lane's first block to
// be loaded (the pass starts only with both). The final state goes to the lanes whose halves
// the core offers (lane 1's half moved to bits 31:0), and the halves taken are those whose
// lane is ready. Lane 1's words are the lower halves of its step control's block and midstate.
// Latency: combinational, but for the midstate queue and the owed-block flags (one register
// stage each).
// Handshakes: valid/ready on every port; a command is sent only while the midstate queue has
// room.

`default_nettype none

module hce_seq_pair (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Lane step controls
    input wire logic whole_i,  // lane 0 runs a whole-core job (lane 1 is idle)
    input wire logic [1:0] cmd_soon_i,  // per lane: a command of its own follows
    input wire logic [1:0] cmd_valid_i,
    output logic [1:0] cmd_ready_o,
    input wire hce_pkg::core_cmd_t [1:0] cmd_i,
    input wire logic [1:0] blk_valid_i,
    output logic [1:0] blk_ready_o,
    input wire hce_pkg::core_blk_t [1:0] blk_i,
    input wire logic [1:0] blk_second_i,  // per lane: the offered block is its pass's second
    input wire logic [1:0] mid_valid_i,
    output logic [1:0] mid_ready_o,
    input wire hce_pkg::core_mid_t [1:0] mid_i,
    output logic [1:0] sqz_valid_o,
    input wire logic [1:0] sqz_ready_i,
    output logic [1:0] sqz_err_o,
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] sqz_state1_o,  // lane 1's
    // Core ports
    output logic core_cmd_valid_o,
    input wire logic core_cmd_ready_i,
    output hce_pkg::core_cmd_t core_cmd_o,
    output logic core_blk_valid_o,
    input wire logic core_blk_ready_i,
    output hce_pkg::core_blk_t core_blk_o,
    output logic core_mid_valid_o,
    input wire logic core_mid_ready_i,
    output hce_pkg::core_mid_t core_mid_o,
    input wire logic core_sqz_valid_i,
    output logic core_sqz_ready_o,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_err_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_lanes_i,
    output logic [hce_core_pkg::JOB_LANES-1:0] core_sqz_taken_o,
    input wire logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] core_sqz_state_i
);

  import hce_pkg::*;

  localparam int unsigned Half = LANE_W / 2;
  localparam int unsigned BlkWords = 16;  // SHA-256 block words in the buffer's entries

  if (hce_core_pkg::JOB_LANES != 2) begin : gen_lanes_check
    $error("hce_seq_pair: the pairing joins exactly two job lanes");
  end

  // ---------------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------------
  logic [1:0] cmd_pick;  // lanes of the command that may go now
  logic [1:0] cmd_sel;  // lanes of the command offered (held once offered)
  logic       both_cmd;
  logic       mq_full;
  logic       cmd_fire;

  assign both_cmd = !whole_i && (cmd_valid_i == 2'b11) && (cmd_i[0].init == cmd_i[1].init);

  always_comb begin : cmd_select
    cmd_pick = 2'b00;
    if (whole_i) begin
      cmd_pick = {1'b0, cmd_valid_i[0]};
    end else if (both_cmd) begin
      cmd_pick = 2'b11;
    end else if (cmd_valid_i[0] && (cmd_valid_i[1] || !cmd_soon_i[1])) begin
      cmd_pick = 2'b01;
    end else if (cmd_valid_i[1] && !cmd_valid_i[0] && !cmd_soon_i[0]) begin
      cmd_pick = 2'b10;
    end
  end

  // An offered command keeps its lanes until taken (a lane's abort withdraws it).
  hce_seq_hold u_cmd_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .pick_i (cmd_pick),
      .valid_i(cmd_valid_i),
      .offer_i(core_cmd_valid_o),
      .ready_i(core_cmd_ready_i),
      .sel_o  (cmd_sel)
  );

  always_comb begin : cmd_build
    core_cmd_o = cmd_i[0];
    if (!whole_i) begin
      core_cmd_o.lanes = cmd_sel;
      if (cmd_sel == 2'b10) begin
        core_cmd_o = cmd_i[1];
        core_cmd_o.lanes = 2'b10;
      end
      core_cmd_o.alg_hi = core_cmd_o.alg;
    end
  end

  assign core_cmd_valid_o = (cmd_sel != 2'b00) && !mq_full;
  assign cmd_fire         = core_cmd_valid_o && core_cmd_ready_i;
  assign cmd_ready_o      = (core_cmd_ready_i && !mq_full) ? cmd_sel : 2'b00;

  // ---------------------------------------------------------------------------------------------
  // Midstate queue: lane masks of the CINIT_MIDSTATE commands sent and not yet loaded.
  // ---------------------------------------------------------------------------------------------
  logic [1:0][1:0] mq_q;  // entry 0 is the head
  logic [1:0][1:0] mq_d;
  logic [1:0]      mq_cnt_q;
  logic [1:0]      mq_cnt_d;
  logic            mq_push;
  logic            mq_pop;
  logic [1:0]      mq_head;

  assign mq_full = mq_cnt_q == 2'd2;
  assign mq_push = cmd_fire && (core_cmd_o.init == CINIT_MIDSTATE);
  assign mq_head = mq_q[0];
  assign mq_pop  = core_mid_valid_o && core_mid_ready_i;

  always_comb begin : mq_next
    mq_d     = mq_q;
    mq_cnt_d = mq_cnt_q;
    if (mq_pop) begin
      mq_d[0]  = mq_q[1];
      mq_cnt_d = mq_cnt_d - 2'd1;
    end
    if (mq_push) begin
      mq_d[mq_cnt_d[0]] = whole_i ? 2'b01 : cmd_sel;
      mq_cnt_d = mq_cnt_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mq_reg
    if (!rst_ni) begin
      mq_q     <= '0;
      mq_cnt_q <= '0;
    end else begin
      mq_q     <= mq_d;
      mq_cnt_q <= mq_cnt_d;
    end
  end

  // One load per command, when every lane of the head command offers its midstate.
  always_comb begin : mid_build
    core_mid_o = mid_i[0];
    if (!whole_i) begin
      for (int unsigned k = 0; k < CORE_CHAIN_WORDS; k++) begin
        core_mid_o.h[k] = {
          mq_head[1] ? mid_i[1].h[k][Half-1:0] : {Half{1'b0}},
          mq_head[0] ? mid_i[0].h[k][Half-1:0] : {Half{1'b0}}
        };
      end
      core_mid_o.lanes = mq_head;
    end
  end

  assign core_mid_valid_o = (mq_cnt_q != '0) && (mq_head != 2'b00) &&
                            ((mid_valid_i & mq_head) == mq_head);
  assign mid_ready_o = (core_mid_valid_o && core_mid_ready_i) ? mq_head : 2'b00;

  // ---------------------------------------------------------------------------------------------
  // Blocks: both lanes in one load when both offer, else lane 0 first.
  // ---------------------------------------------------------------------------------------------
  logic [1:0] blk_pick;
  logic [1:0] blk_sel;  // lanes of the block offered (held once offered)
  logic [1:0] blk_may;  // lanes whose offered block may go now
  logic [1:0] blk_take;  // lanes whose block the core takes
  logic [1:0] owed_q;  // lanes of the last dual-lane command whose first block is not loaded
  logic [1:0] owed_d;

  // A dual-lane pass starts only when the first blocks of both lanes are in the core's buffer,
  // and a lane's second block waits for its half of the buffer to empty at that start. Offered
  // (and so held) before the other lane's first block is loaded, it would keep that block out
  // for good: the lane whose command joined the pass early from its capture state loads its
  // first block only after that capture, and the other lane may have loaded its first block by
  // then. A lane that leaves the pass (an abort: no pass of its own in flight or coming) owes
  // no block.
  assign blk_take = blk_ready_o & blk_valid_i;

  always_comb begin : owed_next
    owed_d = owed_q & ~blk_take & cmd_soon_i;
    if (cmd_fire && !whole_i && (cmd_sel == 2'b11)) begin
      owed_d = 2'b11;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : owed_reg
    if (!rst_ni) begin
      owed_q <= 2'b00;
    end else begin
      owed_q <= owed_d;
    end
  end

  assign blk_may[0] = blk_valid_i[0] && (whole_i || !(blk_second_i[0] && owed_q[1]));
  assign blk_may[1] = blk_valid_i[1] && !(blk_second_i[1] && owed_q[0]);

  always_comb begin : blk_select
    if (whole_i || blk_may[0]) begin
      blk_pick = (!whole_i && blk_may[1]) ? 2'b11 : {1'b0, blk_may[0]};
    end else begin
      blk_pick = {blk_may[1], 1'b0};
    end
  end

  hce_seq_hold u_blk_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .pick_i (blk_pick),
      .valid_i(blk_valid_i),
      .offer_i(core_blk_valid_o),
      .ready_i(core_blk_ready_i),
      .sel_o  (blk_sel)
  );

  always_comb begin : blk_build
    core_blk_o = blk_i[0];
    if (!whole_i) begin
      // The halves of a lane that the load does not name are zero, so that the payload holds
      // still while the load waits.
      core_blk_o.data = '0;
      for (int unsigned k = 0; k < BlkWords; k++) begin
        core_blk_o.data[k] = {
          blk_sel[1] ? blk_i[1].data[k][Half-1:0] : {Half{1'b0}},
          blk_sel[0] ? blk_i[0].data[k][Half-1:0] : {Half{1'b0}}
        };
      end
      core_blk_o.lanes    = blk_sel;
      core_blk_o.msg_last = blk_sel & {blk_i[1].msg_last[0], blk_i[0].msg_last[0]};
    end
  end

  assign core_blk_valid_o = blk_sel != 2'b00;
  assign blk_ready_o      = core_blk_ready_i ? blk_sel : 2'b00;

  // ---------------------------------------------------------------------------------------------
  // Final state: each lane sees the halves offered for it; the halves of ready lanes are taken.
  // ---------------------------------------------------------------------------------------------
  logic [1:0] sqz_for;  // lanes whose state is offered

  assign sqz_for          = whole_i ? 2'b01 : core_sqz_lanes_i;
  assign sqz_valid_o      = core_sqz_valid_i ? sqz_for : 2'b00;
  assign sqz_err_o        = whole_i ? {1'b0, core_sqz_err_i[0]} : core_sqz_err_i;
  assign core_sqz_ready_o = (sqz_for & sqz_ready_i) != 2'b00;
  assign core_sqz_taken_o = whole_i ? core_sqz_lanes_i : (core_sqz_lanes_i & sqz_ready_i);

  always_comb begin : sqz_lane1
    for (int unsigned k = 0; k < MAX_RATE_LANES; k++) begin
      sqz_state1_o[k] = {{Half{1'b0}}, core_sqz_state_i[k][LANE_W-1:Half]};
    end
  end

  // Block fields of lane 1 above its SHA-256 words, and the upper halves of each lane's
  // SHA-256 words and midstate, are not used.
  logic unused_pair;

  assign unused_pair = ^{blk_i[1].lanes, blk_i[1].msg_last[1], blk_i[0].msg_last[1],
                         mid_i[1].lanes, cmd_i[1].lanes, cmd_i[1].alg_hi};

endmodule

`default_nettype wire
