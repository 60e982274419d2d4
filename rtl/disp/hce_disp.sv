// Dispatcher: assigns checked jobs to cores and collects their completions (aclk).
//
// Function: takes jobs from the queue manager in order, checks their descriptors
// (hce_desc_check), completes failed or empty jobs at once, and gives every other job to a
// core with room (an idle core first, then one with a job in flight, round-robin among equals):
// the job header to the core's bridge, the read commands of the job's N/S strings and message
// to the read DMA client of the core's lane 0, and the job record to the core's retire path
// (hce_disp_retire). Completions of all cores and of the direct path are arbitrated
// round-robin to the queue manager.
// The core choice sits in its own stage (pick, then issue) so that context affinity and
// dual-lane pairing can later replace the choice without touching the issue logic.
// Latency: job in to job header and read command out 2 cycles on a free core (input register,
// then check and pick together); completion request to cpl_valid_o 0 cycles: cpl_ready_i
// must come from a register (the queue manager's completion input slice).
// Handshakes: valid/ready on every port.

`default_nettype none

module hce_disp #(
    parameter int unsigned NumCores = 4,   // engines, 1..4
    parameter int unsigned NumKeys  = 16,  // key slots, for the descriptor check
    parameter int unsigned MaxJobs  = 2    // jobs in flight per core
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Jobs from the queue manager
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::job_t job_i,
    // Job headers to the engine bridges
    output logic [NumCores-1:0] eng_job_valid_o,
    input wire logic [NumCores-1:0] eng_job_ready_i,
    output hce_pkg::eng_job_t eng_job_o,  // shared by all cores
    // Engine returns from the bridges
    input wire logic [NumCores-1:0] eng_out_valid_i,
    output logic [NumCores-1:0] eng_out_ready_o,
    input wire hce_pkg::ebeat_t [NumCores-1:0] eng_out_i,
    input wire logic [NumCores-1:0] eng_sts_valid_i,
    output logic [NumCores-1:0] eng_sts_ready_o,
    input wire hce_pkg::eng_sts_t [NumCores-1:0] eng_sts_i,
    input wire logic [NumCores-1:0] rderr_valid_i,  // lane 0 read errors
    output logic [NumCores-1:0] rderr_ready_o,
    input wire hce_pkg::status_e [NumCores-1:0] rderr_status_i,
    // Read DMA commands, one port per core lane 0
    output logic [NumCores-1:0] rd_cmd_valid_o,
    input wire logic [NumCores-1:0] rd_cmd_ready_i,
    output hce_pkg::rd_cmd_t rd_cmd_o,  // shared by all cores
    // Write DMA source ports, one per core
    output logic [NumCores-1:0] wr_cmd_valid_o,
    input wire logic [NumCores-1:0] wr_cmd_ready_i,
    output hce_pkg::wr_cmd_t [NumCores-1:0] wr_cmd_o,
    output logic [NumCores-1:0] wr_src_valid_o,
    input wire logic [NumCores-1:0] wr_src_ready_i,
    output logic [NumCores-1:0][hce_pkg::EBEAT_W-1:0] wr_src_data_o,
    output logic [NumCores-1:0][hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_o,
    output logic [NumCores-1:0] wr_src_last_o,
    input wire logic [NumCores-1:0] wr_done_valid_i,
    output logic [NumCores-1:0] wr_done_ready_o,
    input wire hce_pkg::wr_done_t [NumCores-1:0] wr_done_i,
    // Completions to the queue manager
    output logic cpl_valid_o,
    input wire logic cpl_ready_i,
    output hce_pkg::job_id_t cpl_id_o,
    output hce_pkg::status_e cpl_status_o,
    output logic [hce_pkg::LEN_W-1:0] cpl_out_bytes_o,
    output logic [hce_pkg::TAG_W-1:0] cpl_tag_o,
    output logic [7:0] cpl_opcode_o,
    output logic [31:0] cpl_detail_o,
    // Status
    output logic idle_o  // no job anywhere here
);

  import hce_pkg::*;

  localparam int unsigned PickIdxW = clog2_min1(NumCores);  // core choice index
  localparam int unsigned NumSrc = NumCores + 1;  // completion sources: cores, direct path
  localparam int unsigned SrcIdxW = clog2_min1(NumSrc);

  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_disp: NumCores must be 1 to %0d, got %0d", MAX_CORES, NumCores);
  end
  if (MaxJobs < 1 || MaxJobs > 4) begin : gen_jobs_check
    $error("hce_disp: MaxJobs must be 1 to 4, got %0d", MaxJobs);
  end

  // Completion request of one source.
  typedef struct packed {
    job_id_t          id;
    status_e          status;
    logic [LEN_W-1:0] out_bytes;
    logic [TAG_W-1:0] tag;
    logic [7:0]       opcode;
  } cpl_req_t;

  // ---------------------------------------------------------------------------------------------
  // Input register: cuts the path from the queue manager's prefetch buffer read and SECDED
  // decode (its job FIFO may pass a job through in the cycle it is read).
  // ---------------------------------------------------------------------------------------------
  logic in_valid;
  logic in_ready;
  job_t in_job;

  hce_reg_slice #(
      .Width($bits(job_t))
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_job)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage 1: check and pick. The registered job's descriptor check and, for a job that runs on
  // a core, the core choice below are registered together into the issue stage.
  // ---------------------------------------------------------------------------------------------
  status_e             chk_status;
  logic                chk_needs_core;
  logic    [LEN_W-1:0] chk_out_len;
  logic    [     16:0] chk_cust_len;

  hce_desc_check #(
      .NumKeys(NumKeys)
  ) u_check (
      .job_i       (in_job),
      .status_o    (chk_status),
      .needs_core_o(chk_needs_core),
      .out_len_o   (chk_out_len),
      .cust_len_o  (chk_cust_len)
  );

  logic                iss_valid_q;  // a checked job is held in the issue stage
  /* verilator lint_off UNUSEDSIGNAL */  // the job status is used in the check stage only
  job_t                iss_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  status_e             iss_status_q;
  logic                iss_core_job_q;  // it runs on a core
  logic    [LEN_W-1:0] iss_out_len_q;
  logic    [     16:0] iss_cust_len_q;
  logic                iss_done;  // the issue stage finishes its job this cycle

  assign in_ready = !iss_valid_q || iss_done;

  // ---------------------------------------------------------------------------------------------
  // Fence: a job with FLAG_FENCE waits in the issue stage until every earlier job of its queue
  // has left the dispatcher's completion port. Jobs are counted per queue from the end of
  // their issue to their completion. A fenced job holds the issue stage, so jobs of other
  // queues wait behind it (the programming model says so).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QCntW = $clog2(NumCores * MaxJobs + 4);
  localparam logic [QCntW-1:0] QCNT_ONE = 1;

  logic [MAX_QUEUES-1:0][QCntW-1:0] q_jobs_q;
  logic                             fence_wait;
  logic [MAX_QUEUES-1:0]            q_inc;
  logic [MAX_QUEUES-1:0]            q_dec;

  always_comb begin
    q_inc = '0;
    q_dec = '0;
    if (iss_done) begin
      q_inc[iss_job_q.id.queue] = 1'b1;
    end
    if (cpl_valid_o && cpl_ready_i) begin
      q_dec[cpl_id_o.queue] = 1'b1;
    end
  end

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : gen_queue_jobs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        q_jobs_q[q] <= '0;
      end else if (q_inc[q] != q_dec[q]) begin
        q_jobs_q[q] <= q_inc[q] ? q_jobs_q[q] + QCNT_ONE : q_jobs_q[q] - QCNT_ONE;
      end
    end
  end

  assign fence_wait = iss_valid_q && iss_job_q.desc.flags[FLAG_FENCE] &&
                      (q_jobs_q[iss_job_q.id.queue] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (in_ready) begin
      iss_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready && in_valid) begin
      iss_job_q      <= in_job;
      iss_status_q   <= chk_status;
      iss_core_job_q <= chk_needs_core;
      iss_out_len_q  <= chk_out_len;
      iss_cust_len_q <= chk_cust_len;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core choice (pick), locked for the rest of the issue. A job is picked as it enters the issue
  // stage (entry pick) unless it carries FLAG_FENCE or no core has room; it is then picked
  // from the issue stage once its fence clears and a core has room (held pick). A core that
  // takes a job header in this cycle is not yet counted by its retire path: the entry pick
  // leaves it out, so two jobs never go to one core while another core is idle, and a core
  // never gets more than MaxJobs.
  // ---------------------------------------------------------------------------------------------
  logic [NumCores-1:0] core_busy;
  logic [NumCores-1:0] core_full;
  logic [NumCores-1:0] core_taking;  // takes a job header this cycle
  logic [NumCores-1:0] core_idle;
  logic [NumCores-1:0] core_room;
  logic                entry_pick;
  logic                held_pick;
  logic [NumCores-1:0] pick_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the index output is used
  logic [NumCores-1:0] pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PickIdxW-1:0] pick_idx;
  logic                pick_valid;
  logic                pick_lock;
  logic                locked_q;
  logic [PickIdxW-1:0] core_q;

  assign core_idle  = ~core_busy & ~core_full & ~core_taking;
  assign core_room  = ~core_full & ~core_taking;
  assign entry_pick = in_valid && in_ready && chk_needs_core && !in_job.desc.flags[FLAG_FENCE];
  assign held_pick  = iss_valid_q && iss_core_job_q && !locked_q && !fence_wait;

  // An idle core is preferred so that a lone job starts at once.
  always_comb begin
    if (core_idle != '0) begin
      pick_req = core_idle;
    end else begin
      pick_req = core_room;
    end
    if (!(entry_pick || held_pick)) begin
      pick_req = '0;
    end
  end

  hce_arb_rr #(
      .N(NumCores)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_req),
      .ack_i      (pick_lock),
      .gnt_o      (pick_gnt),
      .gnt_idx_o  (pick_idx),
      .gnt_valid_o(pick_valid)
  );

  assign pick_lock = pick_valid;

  // An entry pick can coincide with the end of the previous job's issue: the new lock wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      core_q   <= '0;
    end else if (pick_lock) begin
      locked_q <= 1'b1;
      core_q   <= pick_idx;
    end else if (iss_done) begin
      locked_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: issue to the locked core: job header with retire record, then read commands
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // fields of other opcodes
  desc_t                     iss_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bytes
  desc_cust_t                iss_cust;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      sent_job_q;
  logic                      sent_cust_q;
  logic                      sent_msg_q;
  logic                      job_fire;
  logic                      rd_fire;
  logic                      send_cust;
  logic                      job_port_ready;
  logic       [NumCores-1:0] ret_job_ready;
  logic                      direct_push;
  logic                      direct_ready;

  assign iss_desc  = iss_job_q.desc;
  assign iss_cust  = desc_cust_t'(iss_desc.spec);
  assign send_cust = iss_cust_len_q != '0 && !sent_cust_q;

  always_comb begin
    eng_job_o          = '0;
    eng_job_o.core     = CORE_W'(core_q);
    eng_job_o.id       = iss_job_q.id;
    eng_job_o.opcode   = opcode_e'(iss_desc.opcode);
    eng_job_o.mode     = mode_e'(iss_desc.mode);
    eng_job_o.lane     = 1'b0;
    eng_job_o.paired   = 1'b0;
    eng_job_o.keep_ctx = iss_desc.flags[FLAG_KEEP_CTX];
    eng_job_o.key_slot = iss_desc.key_slot[KEY_SLOT_W-1:0];
    eng_job_o.ctx_slot = iss_desc.ctx_slot[CTX_W-1:0];
    eng_job_o.msg_len  = iss_desc.src_len;
    eng_job_o.out_len  = iss_out_len_q;
    if (mode_has_cust(mode_e'(iss_desc.mode))) begin
      eng_job_o.n_len = iss_cust.n_len;
      eng_job_o.s_len = iss_cust.s_len;
    end
  end

  always_comb begin
    rd_cmd_o        = '0;
    rd_cmd_o.client = $bits(rd_cmd_o.client)'(RD_CLIENT_CORE0 + RD_CLIENTS_PER_CORE * 32'(core_q));
    if (send_cust) begin
      rd_cmd_o.addr = iss_cust.cust_addr;
      rd_cmd_o.len  = LEN_W'(iss_cust_len_q);
      rd_cmd_o.last = 1'b0;
    end else begin
      rd_cmd_o.addr = iss_desc.src_addr;
      rd_cmd_o.len  = iss_desc.src_len;
      rd_cmd_o.last = 1'b1;
    end
  end

  assign job_port_ready = eng_job_ready_i[core_q] && ret_job_ready[core_q];

  always_comb begin
    eng_job_valid_o = '0;
    rd_cmd_valid_o  = '0;
    if (iss_valid_q && iss_core_job_q && locked_q) begin
      eng_job_valid_o[core_q] = !sent_job_q && ret_job_ready[core_q];
      rd_cmd_valid_o[core_q]  = !sent_msg_q;
    end
  end

  assign job_fire = eng_job_valid_o[core_q] && job_port_ready;
  assign rd_fire  = rd_cmd_valid_o[core_q] && rd_cmd_ready_i[core_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_job_q  <= 1'b0;
      sent_cust_q <= 1'b0;
      sent_msg_q  <= 1'b0;
    end else if (iss_done) begin
      sent_job_q  <= 1'b0;
      sent_cust_q <= 1'b0;
      sent_msg_q  <= 1'b0;
    end else begin
      if (job_fire) begin
        sent_job_q <= 1'b1;
      end
      if (rd_fire && send_cust) begin
        sent_cust_q <= 1'b1;
      end
      if (rd_fire && !send_cust) begin
        sent_msg_q <= 1'b1;
      end
    end
  end

  assign direct_push = iss_valid_q && !iss_core_job_q && !fence_wait;

  always_comb begin
    iss_done = 1'b0;
    if (iss_valid_q && !iss_core_job_q) begin
      iss_done = direct_ready && !fence_wait;
    end else if (iss_valid_q && locked_q) begin
      iss_done = (sent_job_q || job_fire) && (sent_msg_q || (rd_fire && !send_cust));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retire paths, one per core
  // ---------------------------------------------------------------------------------------------
  logic     [NumSrc-1:0] src_cpl_valid;
  logic     [NumSrc-1:0] src_cpl_ready;
  cpl_req_t [NumSrc-1:0] src_cpl;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    logic job_to_retire;

    assign job_to_retire  = eng_job_valid_o[c] && eng_job_ready_i[c];
    assign core_taking[c] = job_to_retire;

    hce_disp_retire #(
        .MaxJobs(MaxJobs)
    ) u_retire (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_valid_i    (job_to_retire),
        .job_ready_o    (ret_job_ready[c]),
        .job_id_i       (iss_job_q.id),
        .job_tag_i      (iss_desc.tag),
        .job_opcode_i   (iss_desc.opcode),
        .job_dst_i      (iss_desc.dst_addr),
        .job_out_len_i  (iss_out_len_q),
        .out_valid_i    (eng_out_valid_i[c]),
        .out_ready_o    (eng_out_ready_o[c]),
        .out_beat_i     (eng_out_i[c]),
        .sts_valid_i    (eng_sts_valid_i[c]),
        .sts_ready_o    (eng_sts_ready_o[c]),
        .sts_i          (eng_sts_i[c]),
        .rderr_valid_i  (rderr_valid_i[c]),
        .rderr_ready_o  (rderr_ready_o[c]),
        .rderr_status_i (rderr_status_i[c]),
        .wr_cmd_valid_o (wr_cmd_valid_o[c]),
        .wr_cmd_ready_i (wr_cmd_ready_i[c]),
        .wr_cmd_o       (wr_cmd_o[c]),
        .wr_src_valid_o (wr_src_valid_o[c]),
        .wr_src_ready_i (wr_src_ready_i[c]),
        .wr_src_data_o  (wr_src_data_o[c]),
        .wr_src_keep_o  (wr_src_keep_o[c]),
        .wr_src_last_o  (wr_src_last_o[c]),
        .wr_done_valid_i(wr_done_valid_i[c]),
        .wr_done_ready_o(wr_done_ready_o[c]),
        .wr_done_i      (wr_done_i[c]),
        .cpl_valid_o    (src_cpl_valid[c]),
        .cpl_ready_i    (src_cpl_ready[c]),
        .cpl_id_o       (src_cpl[c].id),
        .cpl_status_o   (src_cpl[c].status),
        .cpl_out_bytes_o(src_cpl[c].out_bytes),
        .cpl_tag_o      (src_cpl[c].tag),
        .cpl_opcode_o   (src_cpl[c].opcode),
        .busy_o         (core_busy[c]),
        .full_o         (core_full[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Direct completions: descriptor errors, failed checks, NOP
  // ---------------------------------------------------------------------------------------------
  cpl_req_t direct_req;

  always_comb begin
    direct_req.id        = iss_job_q.id;
    direct_req.status    = iss_status_q;
    direct_req.out_bytes = '0;
    direct_req.tag       = iss_desc.tag;
    direct_req.opcode    = iss_desc.opcode;
  end

  hce_fifo_sync #(
      .Width($bits(cpl_req_t)),
      .Depth(2)
  ) u_direct_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(direct_push),
      .wr_ready_o(direct_ready),
      .wr_data_i (direct_req),
      .rd_valid_o(src_cpl_valid[NumCores]),
      .rd_ready_i(src_cpl_ready[NumCores]),
      .rd_data_o (src_cpl[NumCores]),
      .level_o   ()
  );

  // ---------------------------------------------------------------------------------------------
  // Completion arbitration. The granted request goes to the queue manager without a register:
  // its completion port is an input slice (valid, ready and payload registered there). A grant
  // that is not accepted is held (the arbiter sees only the held source) so that valid stays
  // high and the payload stable until ready; every source holds its request until taken.
  // ---------------------------------------------------------------------------------------------
  logic     [ NumSrc-1:0] cpl_req;
  logic     [ NumSrc-1:0] cpl_gnt;
  logic     [SrcIdxW-1:0] cpl_idx;
  logic                   cpl_any;
  logic                   cpl_hold_q;  // the last cycle's grant was not accepted
  logic     [SrcIdxW-1:0] cpl_hold_idx_q;  // its source
  cpl_req_t               cpl_out;

  always_comb begin
    cpl_req = src_cpl_valid;
    if (cpl_hold_q) begin
      cpl_req = '0;
      cpl_req[cpl_hold_idx_q] = src_cpl_valid[cpl_hold_idx_q];
    end
  end

  hce_arb_rr #(
      .N(NumSrc)
  ) u_cpl_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cpl_req),
      .ack_i      (cpl_any && cpl_ready_i),
      .gnt_o      (cpl_gnt),
      .gnt_idx_o  (cpl_idx),
      .gnt_valid_o(cpl_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_hold_q <= 1'b0;
    end else begin
      cpl_hold_q <= cpl_any && !cpl_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_any && !cpl_ready_i) begin
      cpl_hold_idx_q <= cpl_idx;
    end
  end

  assign src_cpl_ready   = cpl_ready_i ? cpl_gnt : '0;
  assign cpl_valid_o     = cpl_any;
  assign cpl_out         = src_cpl[cpl_idx];

  assign cpl_id_o        = cpl_out.id;
  assign cpl_status_o    = cpl_out.status;
  assign cpl_out_bytes_o = cpl_out.out_bytes;
  assign cpl_tag_o       = cpl_out.tag;
  assign cpl_opcode_o    = cpl_out.opcode;
  assign cpl_detail_o    = '0;

  assign idle_o          = !in_valid && !iss_valid_q && (core_busy == '0) && (src_cpl_valid == '0);

endmodule

`default_nettype wire
