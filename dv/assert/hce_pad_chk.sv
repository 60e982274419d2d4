// Protocol checker of the framing unit's ports (hce_pad), bound to every instance of hce_pad.
//
// Function: valid/ready rules (hce_hs_chk) on the job, both message lanes, the key request, the
// core command, the block word, the squeeze command and the inner digest ports; on the core
// command, block word, squeeze command and inner digest ports the abort cycle is exempt (an abort
// withdraws a command or word offered in its cycle, changes an offered squeeze command to
// ST_ABORTED and drops the inner digest). Key requests for lane 0 only, one at a time: no request
// offered while a response is owed, no response without a request. A lane holds at most its running
// job and one waiting header (a lane never holds two running jobs); exactly one non-feedback
// squeeze command per accepted job lane (none for a session part with no core pass), for that lane,
// and none owed while idle_o is high (two cycles after a header excepted); a feedback command only
// for lane 0 of an open job. No block word offered without an accepted pass command whose final
// words (one per lane of the pass, msg_last; none for a pass with no block) have not all been
// taken; an abort ends every pass; idle_o never high while final words are owed, and high
// within a bound once no job, header or final word is left (the sequencer's idle); a word offered
// only while the core's ready of its lane (a core register) is high, and taken. Written from
// the port comments of hce_pad and the shared package. Input-only; bound by
// dv/assert/hce_pad_bind.sv. A squeeze command with ST_ABORTED suppressed. Latency,
// handshakes: none.

`default_nettype none

module hce_pad_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Job headers
    input wire logic job_valid_i,  // job header valid
    input wire logic job_ready_o,  // job header ready
    input wire hce_pkg::eng_job_t job_i,  // job header
    // Message streams
    input wire logic sess_nocore_i,  // session part: no core pass
    input wire logic [1:0] dat_valid_i,  // message beat valid per lane
    input wire logic [1:0] dat_ready_o,  // message beat ready per lane
    input wire hce_pkg::ebeat_t [1:0] dat_i,  // message beat per lane
    // Key store
    input wire logic key_req_valid_o,  // key request valid
    input wire logic key_req_ready_i,  // key request ready
    input wire hce_pkg::key_req_t key_req_o,  // key request
    input wire logic key_rsp_valid_i,  // key response pulse
    /* verilator lint_off UNUSEDSIGNAL */  // only its handshake is checked here
    input wire hce_pkg::key_rsp_t key_rsp_i,  // key response
    /* verilator lint_on UNUSEDSIGNAL */
    // Core
    input wire logic pad_core_cmd_valid_o,  // pass command valid
    input wire logic pad_core_cmd_ready_i,  // pass command ready
    input wire hce_pkg::core_cmd_t pad_core_cmd_o,  // pass command
    input wire logic pad_core_word_valid_o,  // block word valid
    input wire logic pad_core_word_ready_i,  // block word ready
    input wire hce_pkg::blk_word_t pad_core_word_o,  // block word
    input wire logic [1:0] core_pad_word_rdy_i,  // a word of lane l is taken now (register)
    // Squeeze unit
    input wire logic pad_sqz_cmd_valid_o,  // squeeze command valid
    input wire logic pad_sqz_cmd_ready_i,  // squeeze command ready
    input wire hce_pkg::sqz_cmd_t pad_sqz_cmd_o,  // squeeze command
    input wire logic sqz_pad_fb_valid_i,  // inner digest beat valid
    input wire logic sqz_pad_fb_ready_o,  // inner digest beat ready
    input wire hce_pkg::ebeat_t sqz_pad_fb_i,  // inner digest beat
    // Control
    input wire logic [1:0] abort_i,  // abort pulse per lane
    input wire logic [hce_pkg::MAX_QUEUES-1:0] qabort_i,  // queue abort pulse per queue
    input wire logic idle_o,  // framing unit idle
    input wire logic seq_idle_i  // job sequencer idle: no job running, no header held
);

  import hce_pkg::*;

  // The simulation starts from random state, and a first clock edge can come before the
  // testbench drives reset: no property is checked until rst_ni has been low once. This flag is
  // testbench state, the only one here with an initial value.
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_rst_n;  // checker reset: the unit's, and low until the first reset
  logic hs_rst_n;  // handshake checker reset of the ports an abort may withdraw

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign chk_rst_n = rst_ni && reset_seen;
  assign hs_rst_n  = chk_rst_n && (abort_i == '0);

  localparam int unsigned NumLanes = 2;  // job lanes of one engine
  localparam int unsigned OwedW = 3;  // final words owed: two passes of two lanes at most
  localparam int unsigned IdleLagCycles = 2;  // cycles after a header that idle_o may lag
  // Cycles that idle_o may stay low with no job, no header and no final word owed.
  localparam int unsigned IdleBoundCycles = 64;
  localparam int unsigned IdleCntW = $clog2(IdleBoundCycles + 1);

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width($bits(eng_job_t))
  ) u_job_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(job_valid_i),
      .ready_i(job_ready_o),
      .data_i (job_i)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : gen_dat_chk
    hce_hs_chk #(
        .Width($bits(ebeat_t))
    ) u_dat_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (chk_rst_n),
        .valid_i(dat_valid_i[l]),
        .ready_i(dat_ready_o[l]),
        .data_i (dat_i[l])
    );
  end : gen_dat_chk

  // A key request already out is held through an abort until taken.
  hce_hs_chk #(
      .Width($bits(key_req_t))
  ) u_key_req_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(key_req_valid_o),
      .ready_i(key_req_ready_i),
      .data_i (key_req_o)
  );

  hce_hs_chk #(
      .Width($bits(core_cmd_t))
  ) u_core_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(pad_core_cmd_valid_o),
      .ready_i(pad_core_cmd_ready_i),
      .data_i (pad_core_cmd_o)
  );

  hce_hs_chk #(
      .Width($bits(blk_word_t))
  ) u_core_word_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(pad_core_word_valid_o),
      .ready_i(pad_core_word_ready_i),
      .data_i (pad_core_word_o)
  );

  hce_hs_chk #(
      .Width($bits(sqz_cmd_t))
  ) u_sqz_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(pad_sqz_cmd_valid_o),
      .ready_i(pad_sqz_cmd_ready_i),
      .data_i (pad_sqz_cmd_o)
  );

  hce_hs_chk #(
      .Width($bits(ebeat_t))
  ) u_fb_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (hs_rst_n),
      .valid_i(sqz_pad_fb_valid_i),
      .ready_i(sqz_pad_fb_ready_o),
      .data_i (sqz_pad_fb_i)
  );

  // -----------------------------------------------------------------------------------------
  // Bookkeeping: job lanes that still owe their squeeze command, the key response owed, and
  // the final words owed by the accepted pass commands.
  // -----------------------------------------------------------------------------------------
  logic job_acc;
  logic key_req_acc;
  logic cmd_acc;
  logic word_acc;
  logic sqz_acc;
  logic job_lane;
  logic [NumLanes-1:0] job_lane_bit;
  logic [NumLanes-1:0] sqz_lane_bit;
  logic [1:0] lane_open_q[NumLanes];  // job lanes accepted, squeeze command owed
  logic key_owed_q;  // key request taken, response owed
  logic key_owed_d;
  logic [OwedW-1:0] fin_owed_q[NumLanes];  // final words (msg_last) owed per lane
  logic [NumLanes-1:0] ab_seen_q;  // lane aborted since the last pass command
  logic word_lane;  // lane of the offered block word
  logic [IdleLagCycles-1:0] job_hist_q;  // a header was taken in the last cycles

  assign job_acc      = job_valid_i && job_ready_o;
  assign key_req_acc  = key_req_valid_o && key_req_ready_i;
  assign cmd_acc      = pad_core_cmd_valid_o && pad_core_cmd_ready_i;
  assign word_acc     = pad_core_word_valid_o && pad_core_word_ready_i;
  assign sqz_acc      = pad_sqz_cmd_valid_o && pad_sqz_cmd_ready_i;
  assign job_lane     = job_i.paired ? job_i.lane : 1'b0;
  assign job_lane_bit = job_lane ? 2'b10 : 2'b01;
  assign sqz_lane_bit = pad_sqz_cmd_o.lane ? 2'b10 : 2'b01;
  assign word_lane    = pad_core_word_o.lane;


  // The key port is not flushed by an abort: a response owed is still awaited.
  always_comb begin
    key_owed_d = key_owed_q;
    if (key_rsp_valid_i) begin
      key_owed_d = 1'b0;
    end
    if (key_req_acc) begin
      key_owed_d = 1'b1;
    end
  end

  // Final words owed per lane. An abort of a lane ends its passes: words of that lane still
  // offered after it (left in the output buffer, dropped by the core) owe nothing.
  for (genvar l = 0; l < NumLanes; l++) begin : gen_owed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fin_owed_q[l] <= '0;
        ab_seen_q[l]  <= 1'b0;
      end else if (abort_i[l]) begin
        fin_owed_q[l] <= '0;
        ab_seen_q[l]  <= 1'b1;
      end else begin
        // A pass with no block (OP_SQUEEZE, noblk) owes no final word.
        fin_owed_q[l] <= fin_owed_q[l] +
                         OwedW'(cmd_acc && pad_core_cmd_o.lanes[l] && !pad_core_cmd_o.noblk) -
                         OwedW'(word_acc && pad_core_word_o.msg_last && (word_lane == l[0]));
        if (cmd_acc) begin
          ab_seen_q[l] <= 1'b0;
        end
      end
    end
  end : gen_owed

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_owed_q <= 1'b0;
      job_hist_q <= '0;
    end else begin
      key_owed_q <= key_owed_d;
      job_hist_q <= {job_hist_q[IdleLagCycles-2:0], job_acc};
    end
  end

  // A job lane is open from its header to its non-feedback squeeze command; counted per lane.
  for (genvar l = 0; l < NumLanes; l++) begin : gen_open
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_open_q[l] <= '0;
      end else begin
        // A session part with no core pass (hce_pad_sess) owes no squeeze command.
        lane_open_q[l] <= lane_open_q[l] + 2'(job_acc && job_lane_bit[l] && !sess_nocore_i) -
                          2'(sqz_acc && !pad_sqz_cmd_o.feedback && sqz_lane_bit[l]);
      end
    end
  end : gen_open

  // Identities of each lane's open jobs, oldest first (at most two: a running job and a held
  // header). A lane's squeeze command names its oldest open job: a lane's result never mixes
  // with the other lane's, nor with a later job of its own lane.
  for (genvar l = 0; l < NumLanes; l++) begin : gen_ids
    job_id_t [1:0] ids_q;
    logic          push;
    logic          pop;
    logic          slot;  // entry the pushed identity goes to

    assign push = job_acc && job_lane_bit[l];
    assign pop  = sqz_acc && !pad_sqz_cmd_o.feedback && sqz_lane_bit[l];
    assign slot = 1'(lane_open_q[l] - 2'(pop));

    always_ff @(posedge clk_i) begin
      if (pop) begin
        ids_q[0] <= ids_q[1];
      end
      if (push) begin
        ids_q[slot] <= job_i.id;
      end
    end

    a_sqz_oldest_job :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n)
        pop && (lane_open_q[l] != '0) |-> pad_sqz_cmd_o.id == ids_q[0])
    else
      $error(
          "lane %0d squeeze command for job %0h, the lane's oldest open job is %0h",
          l,
          pad_sqz_cmd_o.id,
          ids_q[0]
      );
  end : gen_ids

  // -----------------------------------------------------------------------------------------
  // Key requests and responses
  // -----------------------------------------------------------------------------------------
  a_key_req_lane0 :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) key_req_valid_o |-> !key_req_o.lane)
  else $error("key request for lane 1");

  a_key_req_one :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) key_req_valid_o |-> !key_owed_q)
  else $error("key request offered while the previous request's response is owed");

  a_key_rsp_requested :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) key_rsp_valid_i |-> key_owed_q)
  else $error("key response with no request owing one");

  // -----------------------------------------------------------------------------------------
  // Job lanes and squeeze commands
  // -----------------------------------------------------------------------------------------
  a_job_lane_room :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      job_acc |-> lane_open_q[job_lane] < 2'd2)
  else
    $error(
        "job header for lane %0d taken while that lane holds a job and a waiting header", job_lane
    );

  a_sqz_for_open_lane :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sqz_acc && !pad_sqz_cmd_o.feedback |-> lane_open_q[pad_sqz_cmd_o.lane] != '0)
  else $error("squeeze command for lane %0d, which has no job lane owing one", pad_sqz_cmd_o.lane);

  a_sqz_feedback_lane0 :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sqz_acc && pad_sqz_cmd_o.feedback |-> !pad_sqz_cmd_o.lane && (lane_open_q[0] != '0))
  else $error("feedback squeeze command not for an open lane-0 job");

  a_idle_no_open_lane :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      idle_o && job_hist_q == '0 |-> (lane_open_q[0] == '0) && (lane_open_q[1] == '0))
  else $error("idle_o high while job lanes still owe their squeeze command");

  // -----------------------------------------------------------------------------------------
  // Core commands and block words
  // -----------------------------------------------------------------------------------------
  a_word_after_cmd :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      pad_core_word_valid_o && (abort_i == '0) && !ab_seen_q[word_lane] |->
      fin_owed_q[word_lane] != '0)
  else $error("block word offered with no accepted pass command owing words");

  // A lane's word is offered only while the core's ready of that lane is high (a register: the
  // core promised a cycle ahead to take a word of that lane now), and is then taken: no word
  // goes without the promise, and the lanes' words never wait for each other at the one port.
  a_word_lane_rdy :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      pad_core_word_valid_o |-> core_pad_word_rdy_i[word_lane] && pad_core_word_ready_i)
  else $error("block word of lane %0d offered while the core takes none of that lane", word_lane);

  // The sequencer hands the core to its step control only while this unit is idle: a pass
  // whose final words are still owed must keep idle_o low.
  a_idle_no_word_owed :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      idle_o |-> (fin_owed_q[0] == '0) && (fin_owed_q[1] == '0))
  else
    $error(
        "idle_o high while a pass's final words are owed (%0d, %0d)", fin_owed_q[0], fin_owed_q[1]
    );

  // With no job, no header and no final word owed, nothing is left for the unit to send or
  // wait for: whatever keeps idle_o low then (a lane segment or packer byte left by a pass
  // that never ran) would keep it low for ever, and the engine waits for idle_o before a
  // session part.
  logic [IdleCntW-1:0] idle_wait_q;  // cycles of not idle with nothing in the unit

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_wait_q <= '0;
    end else if (idle_o || !seq_idle_i || (fin_owed_q[0] != '0) || (fin_owed_q[1] != '0)) begin
      idle_wait_q <= '0;
    end else if (idle_wait_q != IdleCntW'(IdleBoundCycles)) begin
      idle_wait_q <= idle_wait_q + 1'b1;
    end
  end

  a_idle_when_empty :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      idle_wait_q != IdleCntW'(IdleBoundCycles))
  else
    $error(
        "idle_o low for %0d cycles with no job, no header and no final word owed", IdleBoundCycles
    );

  // Covers of the per-lane job cases.
  c_lone_lane1 :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      job_acc && job_i.paired && job_i.lane && (lane_open_q[0] == '0));
  c_header_waits :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      job_acc && ((lane_open_q[0] != '0) || (lane_open_q[1] != '0)));
  c_lane_abort_other_open :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      (abort_i == 2'b01 && lane_open_q[1] != '0) || (abort_i == 2'b10 && lane_open_q[0] != '0));
  c_two_passes_owed :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      (fin_owed_q[0] == OwedW'(2)) || (fin_owed_q[1] == OwedW'(2)));

  // A squeeze command that reports ST_ABORTED produces nothing.
  a_aborted_suppressed :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      pad_sqz_cmd_valid_o && (pad_sqz_cmd_o.status == ST_ABORTED) |->
      pad_sqz_cmd_o.suppress && !pad_sqz_cmd_o.feedback && (pad_sqz_cmd_o.out_len == '0))
  else $error("squeeze command with ST_ABORTED that is not suppressed");

  c_queue_abort_two_open :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n)
      (qabort_i != '0) && (lane_open_q[0] != '0) && (lane_open_q[1] != '0));

  a_fin_owed_bound :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      (fin_owed_q[0] <= OwedW'(2)) && (fin_owed_q[1] <= OwedW'(2)))
  else $error("more than two passes of a lane accepted and not finished");

endmodule

`default_nettype wire
