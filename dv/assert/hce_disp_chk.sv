// Checker of the dispatcher's engine, read command and completion ports.
//
// Function: valid/ready rules (hce_hs_chk) on every core's header port, every lane's read
// command port and the completion port; one header port at a time; each read command on its
// lane's client; the header rules of the engine job interface (a whole-core header in lane 0,
// a paired header only for SHA-224/256 OP_HASH or SHA-256 OP_CHAIN, and without LaneJobs a
// pair as two consecutive headers of one core, lane 0 first); per core lane at most MaxJobs
// jobs between header and status, every status and output beat for a lane that holds a job,
// and every status carrying the identity of its lane's oldest job (so a lane's result never
// mixes with its former partner's); every job taken from the queue manager completes exactly
// once; with InStages = 1, the input stage passes every job taken to the input register once,
// in order and unchanged, holds at most two, shows valid exactly while it holds one, and takes
// a job whenever it holds fewer than two (full throughput).
// Covers: a pair issued, a lone job sent after its wait, a lane ended in error while its
// partner runs, a lane reused beside a running job, a queue abort of a core running two
// lanes. CTRL.ABORT ends both lanes of a core, never one. Written from the
// architecture specification, "Engine job interface and dual-lane pairing". Input-only;
// bound by dv/assert/hce_disp_bind.sv. Latency, handshakes: none.

`default_nettype none

module hce_disp_chk #(
    parameter int unsigned NumCores = 4,
    parameter int unsigned MaxJobs  = 2,
    parameter bit          LaneJobs = 1'b0,
    parameter int unsigned InStages = 0      // register stages ahead of the check, 0 or 1
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // reset, active low
    // Jobs from the queue manager
    input wire logic job_valid_i,
    input wire logic job_ready_i,
    input wire hce_pkg::job_t job_i,
    // Jobs from the input stage to the check and the input register (the job port itself
    // with InStages = 0)
    input wire logic stg_valid_i,
    input wire logic stg_ready_i,
    input wire hce_pkg::job_t stg_job_i,
    // Engine headers
    input wire logic [NumCores-1:0] eng_job_valid_i,
    input wire logic [NumCores-1:0] eng_job_ready_i,
    input wire hce_pkg::eng_job_t eng_job_i,
    // Engine returns
    input wire logic [NumCores-1:0] eng_out_valid_i,
    input wire logic [NumCores-1:0] eng_out_ready_i,
    input wire hce_pkg::ebeat_t [NumCores-1:0] eng_out_i,
    input wire logic [NumCores-1:0] eng_sts_valid_i,
    input wire logic [NumCores-1:0] eng_sts_ready_i,
    input wire hce_pkg::eng_sts_t [NumCores-1:0] eng_sts_i,
    // Lane aborts
    input wire logic [NumCores-1:0][1:0] eng_abort_i,
    input wire logic [NumCores-1:0][hce_pkg::MAX_QUEUES-1:0] eng_qabort_i,  // queue aborts
    // Read commands
    input wire logic [NumCores-1:0][1:0] rd_cmd_valid_i,
    input wire logic [NumCores-1:0][1:0] rd_cmd_ready_i,
    input wire hce_pkg::rd_cmd_t [1:0] rd_cmd_i,
    // Completions
    input wire logic cpl_valid_i,
    input wire logic cpl_ready_i,
    input wire hce_pkg::job_id_t cpl_id_i,
    input wire hce_pkg::status_e cpl_status_i,
    // Internal: a lone dual-lane job leaves after its full wait
    input wire logic lone_timeout_i
);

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

  import hce_pkg::*;

  localparam int unsigned CntW = $clog2(MaxJobs + 2);
  localparam int unsigned SlotW = QUEUE_W + 4;  // queue and the low sq_index bits
  localparam int unsigned NumSlots = 1 << SlotW;

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumCores; c++) begin : gen_core_hs
    hce_hs_chk #(
        .Width($bits(eng_job_t))
    ) u_job_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(eng_job_valid_i[c]),
        .ready_i(eng_job_ready_i[c]),
        .data_i (eng_job_i)
    );

    for (genvar l = 0; l < 2; l++) begin : gen_lane_hs
      hce_hs_chk #(
          .Width($bits(rd_cmd_t))
      ) u_rd_hs_chk (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(rd_cmd_valid_i[c][l]),
          .ready_i(rd_cmd_ready_i[c][l]),
          .data_i (rd_cmd_i[l])
      );

      a_rd_client :
      assert property (@(posedge clk_i) disable iff (chk_off)
          rd_cmd_valid_i[c][l] |->
          32'(rd_cmd_i[l].client) == RD_CLIENT_CORE0 + RD_CLIENTS_PER_CORE * c + l)
      else $error("read command of core %0d lane %0d on client %0d", c, l, rd_cmd_i[l].client);
    end
  end

  hce_hs_chk #(
      .Width($bits(job_id_t) + $bits(status_e))
  ) u_cpl_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cpl_valid_i),
      .ready_i(cpl_ready_i),
      .data_i ({cpl_id_i, cpl_status_i})
  );

  a_one_header_port :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(eng_job_valid_i))
  else $error("headers offered to several cores at once: %b", eng_job_valid_i);

  // ---------------------------------------------------------------------------------------------
  // Header rules
  // ---------------------------------------------------------------------------------------------
  a_whole_in_lane0 :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (eng_job_valid_i != '0) && !eng_job_i.paired |-> !eng_job_i.lane)
  else $error("whole-core header in lane 1");

  a_paired_eligible :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (eng_job_valid_i != '0) && eng_job_i.paired |->
      ((eng_job_i.opcode == OP_HASH) && mode_is_sha256_family(
      eng_job_i.mode
  )) || ((eng_job_i.opcode == OP_CHAIN) && (eng_job_i.mode == MODE_SHA256)))
  else $error("paired header with opcode %0h mode %0h", eng_job_i.opcode, eng_job_i.mode);

  // Per core: lane 0's paired header waits for lane 1's (without LaneJobs).
  logic [NumCores-1:0] pair_open_q;
  logic [NumCores-1:0] hdr_fire;

  assign hdr_fire = eng_job_valid_i & eng_job_ready_i;

  for (genvar c = 0; c < NumCores; c++) begin : gen_pair_seq
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_open_q[c] <= 1'b0;
      end else if (hdr_fire[c]) begin
        pair_open_q[c] <= eng_job_i.paired && !eng_job_i.lane;
      end
    end

    if (!LaneJobs) begin : gen_pair_rules
      a_pair_lane1_next :
      assert property (@(posedge clk_i) disable iff (chk_off)
          hdr_fire[c] && pair_open_q[c] |-> eng_job_i.paired && eng_job_i.lane)
      else $error("core %0d: the header after a pair's lane 0 is not its lane 1", c);

      a_pair_lane1_after_lane0 :
      assert property (@(posedge clk_i) disable iff (chk_off)
          hdr_fire[c] && eng_job_i.paired && eng_job_i.lane |-> pair_open_q[c])
      else $error("core %0d: lane 1 header without a lane 0 header before it", c);
    end

    a_header_core :
    assert property (@(posedge clk_i) disable iff (chk_off)
        eng_job_valid_i[c] |-> 32'(eng_job_i.core) == c)
    else $error("header to core %0d names core %0d", c, eng_job_i.core);
  end

  // ---------------------------------------------------------------------------------------------
  // Jobs per lane, in header order: identities of the jobs between header and status
  // ---------------------------------------------------------------------------------------------
  logic [NumCores-1:0][1:0][CntW-1:0] lane_cnt_q;
  logic [NumCores-1:0][1:0] lane_paired_q;  // the lane's newest job is paired

  for (genvar c = 0; c < NumCores; c++) begin : gen_lane_track
    for (genvar l = 0; l < 2; l++) begin : gen_lane
      job_id_t [MaxJobs:0] ids_q;
      logic push;
      logic pop;

      assign push = hdr_fire[c] && (eng_job_i.lane == l[0]);
      assign pop  = eng_sts_valid_i[c] && eng_sts_ready_i[c] && (eng_sts_i[c].lane == l[0]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_cnt_q[c][l] <= '0;
          lane_paired_q[c][l] <= 1'b0;
        end else begin
          if (push != pop) begin
            lane_cnt_q[c][l] <= push ? lane_cnt_q[c][l] + CntW'(1) : lane_cnt_q[c][l] - CntW'(1);
          end
          if (push) begin
            lane_paired_q[c][l] <= eng_job_i.paired;
          end
        end
      end

      // Shift register, oldest at 0: a pop shifts down, a push writes behind the survivors.
      always_ff @(posedge clk_i) begin
        if (push || pop) begin
          for (int unsigned e = 0; e < MaxJobs; e++) begin
            if (pop) begin
              ids_q[e] <= ids_q[e+1];
            end
          end
          if (push) begin
            ids_q[32'(lane_cnt_q[c][l])-(pop?1 : 0)] <= eng_job_i.id;
          end
        end
      end

      a_lane_jobs_max :
      assert property (@(posedge clk_i) disable iff (chk_off) lane_cnt_q[c][l] <= CntW'(MaxJobs))
      else $error("core %0d lane %0d holds %0d jobs", c, l, lane_cnt_q[c][l]);

      a_sts_lane_holds_job :
      assert property (@(posedge clk_i) disable iff (chk_off)
          eng_sts_valid_i[c] && (eng_sts_i[c].lane == l[0]) |-> lane_cnt_q[c][l] != '0)
      else $error("core %0d lane %0d status without a job", c, l);

      a_sts_own_job :
      assert property (@(posedge clk_i) disable iff (chk_off) pop |-> eng_sts_i[c].id == ids_q[0])
      else
        $error(
            "core %0d lane %0d status of job %0d/%0d, oldest job is %0d/%0d",
            c,
            l,
            eng_sts_i[c].id.queue,
            eng_sts_i[c].id.sq_index,
            ids_q[0].queue,
            ids_q[0].sq_index
        );

      a_out_lane_holds_job :
      assert property (@(posedge clk_i) disable iff (chk_off)
          eng_out_valid_i[c] && (eng_out_i[c].lane == l[0]) |-> lane_cnt_q[c][l] != '0)
      else $error("core %0d lane %0d output beat without a job", c, l);
    end

    // Coverage of the pairing cases.
    c_pair_issued :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        hdr_fire[c] && eng_job_i.paired && eng_job_i.lane && pair_open_q[c]);

    c_unpair_on_error :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        eng_sts_valid_i[c] && eng_sts_ready_i[c] && (eng_sts_i[c].status != ST_OK) &&
        lane_paired_q[c][eng_sts_i[c].lane] && (lane_cnt_q[c][!eng_sts_i[c].lane] != '0));

    c_lane_reuse :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        hdr_fire[c] && eng_job_i.paired && !pair_open_q[c] &&
        (lane_cnt_q[c][!eng_job_i.lane] != '0));

    // A queue abort (queue disable) reaches a core whose two lanes both hold jobs.
    c_queue_abort_paired :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (eng_qabort_i[c] != '0) && (lane_cnt_q[c][0] != '0) && (lane_cnt_q[c][1] != '0));

    // CTRL.ABORT is the only lane abort: it ends both lanes.
    a_lane_abort_both :
    assert property (@(posedge clk_i) disable iff (chk_off) eng_abort_i[c] inside {2'b00, 2'b11})
    else $error("core %0d: one lane aborted alone (%b)", c, eng_abort_i[c]);
  end

  c_lone_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lone_timeout_i);

  // ---------------------------------------------------------------------------------------------
  // Every job completes exactly once. The queue manager keeps at most 16 jobs of a queue
  // outstanding, so the queue and the low 4 bits of sq_index name a job in flight.
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] open_q;
  logic [   SlotW-1:0] in_slot;
  logic [   SlotW-1:0] cpl_slot;
  logic                in_fire;
  logic                cpl_fire;

  assign in_slot  = {job_i.id.queue, job_i.id.sq_index[3:0]};
  assign cpl_slot = {cpl_id_i.queue, cpl_id_i.sq_index[3:0]};
  assign in_fire  = job_valid_i && job_ready_i;
  assign cpl_fire = cpl_valid_i && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (cpl_fire && (cpl_slot == SlotW'(s))) begin
          open_q[s] <= 1'b0;
        end
        if (in_fire && (in_slot == SlotW'(s))) begin
          open_q[s] <= 1'b1;
        end
      end
    end
  end

  a_job_once_in :
  assert property (@(posedge clk_i) disable iff (chk_off)
      in_fire |-> !open_q[in_slot] || (cpl_fire && cpl_slot == in_slot))
  else
    $error("job %0d/%0d taken while a job of that slot is open", job_i.id.queue, job_i.id.sq_index);

  a_job_once_out :
  assert property (@(posedge clk_i) disable iff (chk_off) cpl_fire |-> open_q[cpl_slot])
  else
    $error(
        "completion of job %0d/%0d that is not open (twice, or never taken)",
        cpl_id_i.queue,
        cpl_id_i.sq_index
    );

  // ---------------------------------------------------------------------------------------------
  // Input stage: a model of the slice's two entries (output and skid register), filled from
  // the job port and emptied at the input register. A job lost, duplicated, reordered or
  // changed in the stage fails a_stage_order or a_stage_valid at the latest when the next
  // job leaves it.
  // ---------------------------------------------------------------------------------------------
  if (InStages == 1) begin : gen_stage_chk
    localparam int unsigned StageDepth = 2;

    job_t [StageDepth-1:0] stg_mdl_q;  // jobs in the stage, oldest first
    logic [           1:0] stg_cnt_q;  // how many
    logic                  stg_out_fire;
    logic [           1:0] stg_wr_idx;  // model entry of a job taken now

    assign stg_out_fire = stg_valid_i && stg_ready_i;
    assign stg_wr_idx   = stg_cnt_q - 2'(stg_out_fire);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stg_cnt_q <= '0;
      end else begin
        stg_cnt_q <= stg_cnt_q + 2'(in_fire) - 2'(stg_out_fire);
      end
    end

    always_ff @(posedge clk_i) begin
      if (stg_out_fire) begin
        stg_mdl_q[0] <= stg_mdl_q[1];
      end
      if (in_fire && (stg_wr_idx < 2'(StageDepth))) begin
        stg_mdl_q[stg_wr_idx[0]] <= job_i;
      end
    end

    hce_hs_chk #(
        .Width($bits(job_t))
    ) u_stage_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(stg_valid_i),
        .ready_i(stg_ready_i),
        .data_i (stg_job_i)
    );

    a_stage_valid :
    assert property (@(posedge clk_i) disable iff (chk_off) stg_valid_i == (stg_cnt_q != '0))
    else
      $error("input stage valid %0b with %0d jobs taken and not passed on", stg_valid_i, stg_cnt_q);

    a_stage_room :
    assert property (@(posedge clk_i) disable iff (chk_off) in_fire |-> stg_cnt_q < 2'(StageDepth))
    else $error("job %0d/%0d taken into a full input stage", job_i.id.queue, job_i.id.sq_index);

    a_stage_rate :
    assert property (@(posedge clk_i) disable iff (chk_off)
        stg_cnt_q < 2'(StageDepth) |-> job_ready_i)
    else $error("input stage with room for a job does not take one");

    a_stage_order :
    assert property (@(posedge clk_i) disable iff (chk_off)
        stg_out_fire |-> stg_job_i == stg_mdl_q[0])
    else
      $error(
          "input stage passed job %0d/%0d, expected %0d/%0d (or its fields changed)",
          stg_job_i.id.queue,
          stg_job_i.id.sq_index,
          stg_mdl_q[0].id.queue,
          stg_mdl_q[0].id.sq_index
      );
  end else begin : gen_no_stage_chk
    // The stage's side is the job port itself.
    logic unused_stage;

    assign unused_stage = ^{stg_valid_i, stg_ready_i, stg_job_i};
  end

  // Fields not checked here.
  logic unused_fields;

  assign unused_fields = ^{job_i.desc, job_i.status, eng_out_i, eng_out_ready_i, eng_sts_i,
                           rd_cmd_i};

endmodule

`default_nettype wire
