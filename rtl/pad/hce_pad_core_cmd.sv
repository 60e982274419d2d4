// The core command port of the framing unit's job sequencer: lanes and fields of a pass's
// core_cmd_t.
//
// Function: offers one command for the lanes whose state machine is in its command state
// (cmd_i) and whose job is not aborted. Two lanes that get there together, with none offered
// yet, share one command (lanes = 11); a command offered and not taken keeps its lanes (less
// an aborted one: the core takes no command in an abort cycle). With LaneJobs a lane job whose
// partner has just taken its header (dec_i, at most two cycles) waits for it, so that the two
// share their first compression. The fields come from the lanes' registered configuration; a
// session part that passed its checks starts where its restore left the core (an HMAC outer
// pass from the IV), an OP_SQUEEZE part's pass takes no block.
// Latency: combinational from the lanes' states; hold register one cycle.
// Handshakes: core_cmd valid/ready (an abort withdraws valid or changes the lanes).

`default_nettype none

module hce_pad_core_cmd
  import hce_pad_pkg::*;
#(
    parameter bit LaneJobs = 1'b0  // a lane starts beside a job
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Lane states
    input wire logic [1:0] cmd_i,  // lanes in their command state
    input wire logic [1:0] dec_i,  // lanes that just took a header
    input wire logic [1:0] abort_i,  // lanes' jobs aborted
    input wire logic whole_i,  // lane 0 runs a whole-core job
    input wire hce_pkg::core_alg_e [1:0] alg_i,  // lanes' core functions
    input wire logic [1:0][BLKW_W-1:0] blk_words_i,  // lanes' rate words
    // Session part of lane 0
    input wire logic sess_ok_i,  // a part that passed its checks
    input wire logic outer_i,  // its HMAC outer pass
    input wire sess_cfg_t sess_i,  // its session control
    // Core command
    output logic core_cmd_valid_o,
    input wire logic core_cmd_ready_i,
    output hce_pkg::core_cmd_t core_cmd_o,
    output logic [1:0] lanes_o,  // lanes of the offered command
    output logic fire_o  // it is taken
);

  logic [1:0] cmd_want;  // lanes offering their pass's command
  logic [1:0] cmd_sync;  // the lane waits for the other lane's command
  logic [1:0] cmd_lanes;  // lanes of the offered command
  logic [1:0] cmd_hold_q;  // lanes of a command offered and not taken

  always_comb begin : lane_pick
    for (int unsigned l = 0; l < 2; l++) begin
      cmd_sync[l] = LaneJobs && (cmd_hold_q == '0) && !whole_i && !abort_i[1-l] && dec_i[1-l];
      cmd_want[l] = cmd_i[l] && !abort_i[l] && !cmd_sync[l];
    end
    if (cmd_hold_q != '0) begin
      cmd_lanes = cmd_hold_q & cmd_want;
    end else if (cmd_want[0] && !whole_i) begin
      cmd_lanes = cmd_want;
    end else begin
      cmd_lanes = cmd_want[0] ? 2'b01 : cmd_want;
    end
  end

  assign core_cmd_valid_o = (cmd_lanes != '0);
  assign fire_o           = core_cmd_valid_o && core_cmd_ready_i;
  assign lanes_o          = cmd_lanes;

  // A session part's start applies to lane 0's command of its first pass only.
  logic sess_first;

  assign sess_first = sess_ok_i && cmd_lanes[0] && !outer_i;

  always_comb begin : cmd_fields
    core_cmd_o            = '0;
    core_cmd_o.alg        = cmd_lanes[0] ? alg_i[0] : alg_i[1];
    core_cmd_o.alg_hi     = cmd_lanes[1] ? alg_i[1] : alg_i[0];
    core_cmd_o.lanes      = cmd_lanes;
    // A lane-1 command takes nothing from lane 0, whose next job may start while it is offered.
    core_cmd_o.rate_lanes = cmd_lanes[0] ? blk_words_i[0] : blk_words_i[1];
    core_cmd_o.init       = sess_first ? sess_i.init : hce_pkg::CINIT_IV;
    core_cmd_o.noblk      = sess_first && sess_i.sqz;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : hold_reg
    if (!rst_ni) begin
      cmd_hold_q <= '0;
    end else begin
      cmd_hold_q <= fire_o ? '0 : cmd_lanes;
    end
  end

  // Session control fields the core command does not use.
  logic unused_sess;

  assign unused_sess = ^{sess_i.sess, sess_i.nopad, sess_i.nocore, sess_i.cust, sess_i.sqz_off,
                         sess_i.len_base, sess_i.msg_len, sess_i.err, sess_i.key, sess_i.key_hold,
                         sess_i.key_sess, sess_i.key_gen, sess_i.hmac};

endmodule

`default_nettype wire
