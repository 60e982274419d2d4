// Squeeze command port of the framing unit's job sequencer.
//
// Function: one sqz_cmd_t for a lane waiting in its squeeze-command state (wait_i), lane 0
// first when both wait; an offered command keeps its lane until taken. The command is built
// from the lane's registers: function, lane, feedback (the HMAC inner digest), suppression of
// the output (a failed lane, OP_NOP, a session's OP_INIT or OP_UPDATE pass, which only
// captures the state for its commit), the start offset of an OP_SQUEEZE part, no_state for an
// aborted lane, the job's identity, status (ST_ABORTED for a lane cut by a queue abort) and
// output length.
// Latency: combinational on registers; the held lane is registered.
// Handshakes: sqz valid/ready; fire_o is the taken command's lane.

`default_nettype none

module hce_pad_sqz_cmd
  import hce_pad_pkg::*;
(
    input  wire logic                     clk_i,        // eclk
    input  wire logic                     rst_ni,       // eclk reset, active low
    input  wire logic               [1:0] wait_i,       // lanes offering a command
    input  wire hce_pkg::eng_job_t  [1:0] job_i,        // lanes' job headers
    input  wire hce_pkg::core_alg_e [1:0] alg_i,        // lanes' core functions
    input  wire hce_pkg::status_e   [1:0] status_i,     // lanes' statuses
    input  wire logic               [1:0] nop_i,        // lanes run an OP_NOP
    input  wire logic               [1:0] abort_i,      // lanes' jobs aborted
    input  wire logic               [1:0] qcut_i,       // cut by a queue abort
    input  wire logic                     feedback_i,   // lane 0: HMAC inner pass
    input  wire sess_cfg_t                sess_i,       // lane 0's session control
    output logic                          sqz_valid_o,
    input  wire logic                     sqz_ready_i,
    output hce_pkg::sqz_cmd_t             sqz_o,
    output logic                          sel_o,        // lane of the offered one
    output logic                          hold_o,       // offered and not taken
    output logic                          hold_lane_o,  // its lane
    output logic                    [1:0] fire_o        // per lane: taken
);

  logic sel;
  logic hold_q;
  logic hold_lane_q;

  assign sel         = hold_q ? hold_lane_q : !wait_i[0];
  assign sqz_valid_o = wait_i[sel];

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      fire_o[l] = sqz_valid_o && sqz_ready_i && (sel == l[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_lane_q <= 1'b0;
    end else begin
      hold_q      <= sqz_valid_o && !sqz_ready_i;
      hold_lane_q <= sel;
    end
  end

  assign sel_o       = sel;
  assign hold_o      = hold_q;
  assign hold_lane_o = hold_lane_q;

  always_comb begin
    // Routing and length fields of the header; the rest is used by the decoder.
    /* verilator lint_off UNUSEDSIGNAL */
    hce_pkg::eng_job_t sj;
    /* verilator lint_on UNUSEDSIGNAL */
    hce_pkg::status_e  ss;
    sj = job_i[sel];
    ss = status_i[sel];
    sqz_o = '0;
    sqz_o.alg = alg_i[sel];
    sqz_o.lane = sel;
    sqz_o.feedback = feedback_i && !sel;
    // INIT and UPDATE passes only capture the state for the commit; OP_SQUEEZE starts at the
    // slot's squeeze offset.
    sqz_o.suppress = (ss != hce_pkg::ST_OK) || nop_i[sel] || ((sel == 1'b0) &&
                     sess_i.nopad && !sess_i.sqz);
    sqz_o.start = ((sel == 1'b0) && sess_i.sqz && (ss == hce_pkg::ST_OK)) ? sess_i.sqz_off : '0;
    sqz_o.no_state = abort_i[sel] || (ss == hce_pkg::ST_ABORTED);
    sqz_o.id = sj.id;
    sqz_o.core = sj.core;
    sqz_o.status = qcut_i[sel] ? hce_pkg::ST_ABORTED : ss;
    if (sqz_o.suppress) begin
      sqz_o.out_len = '0;
    end else if (sqz_o.feedback || (sj.out_len == '0)) begin
      sqz_o.out_len = LEN_W'(hce_pkg::mode_digest_bytes(sj.mode));
    end else begin
      sqz_o.out_len = sj.out_len;
    end
  end

  // Session control fields the squeeze command does not use.
  logic unused_sess;

  assign unused_sess = ^{sess_i.sess, sess_i.nocore, sess_i.init, sess_i.cust, sess_i.len_base,
                         sess_i.msg_len, sess_i.err, sess_i.key, sess_i.key_hold, sess_i.key_sess,
                         sess_i.key_gen, sess_i.hmac};

endmodule

`default_nettype wire
