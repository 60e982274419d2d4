// Dispatcher: assigns checked jobs to core lanes, pairs dual-lane jobs and collects their
// completions (aclk).
//
// Function: takes jobs from the queue manager in order (with InStages = 1 through an input stage,
// hce_reg_slice), checks their descriptors (hce_desc_check, ahead of the input register) into a
// window of checked jobs (hce_disp_win), which picks the next issue: a failed or empty job
// completes at once; a whole-core job goes to a core with room; two eligible SHA-224/256 hash
// jobs go as a pair into one core's lanes; a lone eligible job waits a bounded time for a
// partner. The issue stage sends the engine header(s) to the core's bridge, the read commands of
// each job's N/S strings and message to the read DMA client of its lane, and the job records to
// the core's retire path (hce_disp_retire). Completions of all cores and of the direct path are
// arbitrated round-robin to the queue manager. CTRL.ABORT aborts every lane; a queue disable
// goes, as a queue abort, to the cores that hold a job of it.
// Latency: job in to engine header and read command out 2 + InStages cycles on a free core
// (input stage; check and input register; window pick and issue register); completion request
// to cpl_valid_o 0 cycles: cpl_ready_i must come from registers (the queue manager's
// completion input slice and the key store's acceptance slice, ANDed).
// Handshakes: valid/ready on every port (job_ready_o from a flop); abort_i, queue_disable_i and
// eng_abort_o are pulses.

`default_nettype none

module hce_disp #(
    parameter int unsigned NumCores = 4,  // engines, 1..4
    parameter int unsigned NumQueues = 8,  // queues, 1..8 (park registers)
    parameter int unsigned NumKeys = 16,  // key slots, for the descriptor check
    parameter int unsigned NumCtx = 64,  // context slots, for the checks M1 and S4
    parameter int unsigned MaxJobs = 2,  // jobs in flight per core lane
    parameter int unsigned PairWaitCycles = 64,  // PAIR_WAIT_CYCLES (doc/disp.rst)
    parameter int unsigned PairWaitFetchCycles = 320,  // PAIR_WAIT_FETCH_CYCLES
    parameter bit LaneJobs = 1'b0,  // the engine runs a lone paired header
    parameter int unsigned InStages = 0  // register stages ahead of the check, 0 or 1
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
    input wire logic [NumCores-1:0][1:0] rderr_valid_i,  // first read error per job and lane
    output logic [NumCores-1:0][1:0] rderr_ready_o,
    input wire hce_pkg::status_e [NumCores-1:0][1:0] rderr_status_i,
    input wire logic [NumCores-1:0][1:0][hce_pkg::RD_ERR_ADDR_W-1:0] rderr_addr_i,  // its address
    // Engine aborts, one pulse per core lane (CTRL.ABORT) and per core and queue (disable)
    output logic [NumCores-1:0][1:0] eng_abort_o,
    output logic [NumCores-1:0][hce_pkg::MAX_QUEUES-1:0] eng_qabort_o,
    // Read DMA commands, one port per core lane (client 1 + 2c + l)
    output logic [NumCores-1:0][1:0] rd_cmd_valid_o,
    input wire logic [NumCores-1:0][1:0] rd_cmd_ready_i,
    output hce_pkg::rd_cmd_t [1:0] rd_cmd_o,  // per lane, shared by all cores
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
    // Node stack spill words of each core's tree job (hce_disp_spill) and their responses
    input wire logic [NumCores-1:0] spill_valid_i,
    output logic [NumCores-1:0] spill_ready_o,
    input wire logic [NumCores-1:0][hce_pkg::ADDR_W-1:0] spill_addr_i,
    input wire hce_pkg::spill_beat_t [NumCores-1:0] spill_i,
    output logic [NumCores-1:0] spill_done_valid_o,
    input wire logic [NumCores-1:0] spill_done_ready_i,
    output hce_pkg::status_e [NumCores-1:0] spill_done_sts_o,
    input wire logic [NumCores-1:0] spill_busy_i,  // spill paths recovering from an eclk reset
    // Completions to the queue manager
    output logic cpl_valid_o,
    input wire logic cpl_ready_i,
    output hce_pkg::job_id_t cpl_id_o,
    output hce_pkg::status_e cpl_status_o,
    output logic [hce_pkg::LEN_W-1:0] cpl_out_bytes_o,
    output logic [hce_pkg::TAG_W-1:0] cpl_tag_o,
    output logic [7:0] cpl_opcode_o,
    output logic [31:0] cpl_detail_o,
    // RAS unit: the error event of a completion whose detail is ERESET (registered pulse)
    output logic ras_ereset_valid_o,
    output hce_pkg::ras_event_t ras_ereset_o,
    // Control
    input wire logic abort_i,  // CTRL.ABORT: every lane of every core
    input wire logic [hce_pkg::MAX_QUEUES-1:0] queue_disable_i,  // the queue was disabled
    input wire logic ring_more_i,  // descriptors wait in a ring, not yet handed on
    output logic [NumQueues-1:0] ctx_hold_o,  // the queue waits for a context slot
    // Performance counter events (CSR periphery specification, "Performance counters")
    output logic perf_stall_o,  // a checked job is held and no issue finishes
    output logic [1:0] perf_elig_o,  // pairable jobs whose issue finishes, 0 to 2
    output logic [1:0] perf_paired_o,  // jobs whose issue as a pair finishes, 0 or 2
    // Context affinity counters (saturating), read through the CSR block
    output logic [31:0] ctx_multi_o,  // multi-part jobs dispatched
    output logic [31:0] ctx_resident_o,  // of those, sent to their resident core
    // Status
    output logic idle_o  // no job anywhere here
);

  import hce_pkg::*;
  import hce_disp_pkg::*;

  localparam int unsigned CoreW = clog2_min1(NumCores);
  localparam int unsigned NumSrc = NumCores + 1;  // completion sources: cores, direct path
  localparam int unsigned SrcIdxW = clog2_min1(NumSrc);

  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_disp: NumCores must be 1 to %0d, got %0d", MAX_CORES, NumCores);
  end
  if (MaxJobs < 1 || MaxJobs > 4) begin : gen_jobs_check
    $error("hce_disp: MaxJobs must be 1 to 4, got %0d", MaxJobs);
  end
  if (InStages > 1) begin : gen_in_stages_check
    $error("hce_disp: InStages must be 0 or 1, got %0d", InStages);
  end

  // Completion request of one source.
  typedef struct packed {
    job_id_t          id;
    status_e          status;
    logic [LEN_W-1:0] out_bytes;
    logic [TAG_W-1:0] tag;
    logic [7:0]       opcode;
    logic [31:0]      detail;     // ras_err_word_t of a RAS status, else 0
  } cpl_req_t;

  // ---------------------------------------------------------------------------------------------
  // Input stage (InStages = 1): the job as offered, registered in a register slice, so that the
  // check starts from flops. The queue manager's job port is its FIFO output or, with the FIFO
  // empty, its prefetch buffer's read registers through the FIFO's bypass multiplexer; that
  // path then ends at the stage, and the check has a cycle of its own into the input register.
  // The slice takes a job in every cycle in which it holds fewer than two (job_ready_o from a
  // flop), so the stage adds one cycle of latency and no bubble. A job in the stage has been
  // handed on by the queue manager and counts as behind the window's jobs (more_i) and in
  // idle_o; for every other rule it is a job not yet in the window, as one in the input
  // register is. With InStages = 0 the check runs on the job port, in the queue manager's
  // offer cycle.
  // ---------------------------------------------------------------------------------------------
  logic stg_valid;  // the job the check reads is there
  logic stg_ready;  // the input register takes it
  job_t stg_job;
  logic stg_held;  // the input stage holds a job (InStages = 1 only)

  if (InStages == 1) begin : gen_in_stage
    hce_reg_slice #(
        .Width($bits(job_t))
    ) u_stage_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (job_valid_i),
        .in_ready_o (job_ready_o),
        .in_data_i  (job_i),
        .out_valid_o(stg_valid),
        .out_ready_i(stg_ready),
        .out_data_o (stg_job)
    );

    assign stg_held = stg_valid;
  end else begin : gen_no_in_stage
    assign stg_valid   = job_valid_i;
    assign job_ready_o = stg_ready;
    assign stg_job     = job_i;
    assign stg_held    = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Check: the descriptor check and class of the job the input stage holds (InStages = 1) or the
  // queue manager offers (InStages = 0), ahead of the input register, so that the window's pick
  // reads only registered check results. The descriptor comes as read also with an error
  // status, which selects the record's fields last (entry_build).
  // ---------------------------------------------------------------------------------------------
  status_e                chk_status;
  logic                   chk_needs_core;
  logic       [LEN_W-1:0] chk_out_len;
  logic       [     16:0] chk_cust_len;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bytes, checked in hce_desc_check
  desc_cust_t             job_cust;
  /* verilator lint_on UNUSEDSIGNAL */
  mode_e                  job_mode;
  disp_job_t              job_ent;

  hce_desc_check #(
      .NumKeys(NumKeys),
      .NumCtx (NumCtx)
  ) u_check (
      .job_i       (stg_job),
      .status_o    (chk_status),
      .needs_core_o(chk_needs_core),
      .out_len_o   (chk_out_len),
      .cust_len_o  (chk_cust_len)
  );

  assign job_cust = desc_cust_t'(stg_job.desc.spec);
  assign job_mode = mode_e'(stg_job.desc.mode);

  // Chain and tree jobs: their own check, and the template read in place of N and S.
  logic                job_seq;
  status_e             seq_status;
  logic                seq_ok;
  logic    [     16:0] seq_tmpl_len;
  logic    [LEN_W-1:0] seq_out_len;
  logic                seq_spill;

  assign job_seq = (opcode_e'(stg_job.desc.opcode) == OP_CHAIN) ||
                   (opcode_e'(stg_job.desc.opcode) == OP_TREE);

  /* verilator lint_off UNUSEDSIGNAL */  // its ctl.xmss and ctl.pre_src fields alone are read here
  desc_chain_t seq_view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seq_view = desc_chain_t'(stg_job.desc.spec);

  hce_disp_seq_check #(
      .NumCtx(NumCtx)
  ) u_seq_check (
      .job_i        (stg_job),
      .status_o     (seq_status),
      .ok_o         (seq_ok),
      .tmpl_rd_len_o(seq_tmpl_len),
      .out_len_o    (seq_out_len),
      .spill_o      (seq_spill)
  );

  always_comb begin : entry_build
    job_ent = '0;
    job_ent.id = stg_job.id;
    job_ent.status = chk_status;
    job_ent.core_job = chk_needs_core;
    job_ent.pairable  = chk_needs_core && (opcode_e'(stg_job.desc.opcode) == OP_HASH) &&
                        mode_is_sha256_family(job_mode) && !stg_job.desc.flags[FLAG_NO_PAIR];
    job_ent.part = chk_needs_core && opcode_is_part(opcode_e'(stg_job.desc.opcode));
    job_ent.fence = stg_job.desc.flags[FLAG_FENCE];
    job_ent.keep_ctx = stg_job.desc.flags[FLAG_KEEP_CTX];
    job_ent.hmac = stg_job.desc.flags[FLAG_HMAC] && (opcode_e'(stg_job.desc.opcode) == OP_INIT);
    job_ent.opcode = stg_job.desc.opcode;
    job_ent.mode = stg_job.desc.mode;
    job_ent.key_slot = stg_job.desc.key_slot[KEY_SLOT_W-1:0];
    job_ent.ctx_slot = stg_job.desc.ctx_slot[CTX_W-1:0];
    job_ent.src_addr = stg_job.desc.src_addr;
    job_ent.src_len = stg_job.desc.src_len;
    job_ent.dst_addr = stg_job.desc.dst_addr;
    job_ent.out_len = chk_out_len;
    job_ent.tag = stg_job.desc.tag;
    job_ent.cust_addr = job_cust.cust_addr;
    job_ent.cust_len = chk_cust_len;
    job_ent.cust_rd = mode_has_cust(job_mode) && ((job_cust.n_len != '0) || (job_cust.s_len != '0));
    if (mode_has_cust(job_mode)) begin
      job_ent.n_len = job_cust.n_len;
      job_ent.s_len = job_cust.s_len;
    end
    if (job_seq) begin
      job_ent.status   = seq_status;
      job_ent.core_job = seq_ok;
      // A SEQ_PRE_CTX job reads its slot's chaining value: the slot table serializes it
      // against the slot's parts in flight as it does a part (context store
      // microarchitecture, "Serialization against jobs in flight").
      job_ent.part     = seq_ok && (seq_view.ctl.pre_src == SEQ_PRE_CTX);
      job_ent.seq_ctx  = seq_ok && (seq_view.ctl.pre_src == SEQ_PRE_CTX);
      job_ent.out_len  = seq_out_len;
      job_ent.cust_len = seq_tmpl_len;
      job_ent.cust_rd  = seq_tmpl_len != '0;
      job_ent.view     = stg_job.desc.spec;
      job_ent.spill    = seq_spill && seq_ok;
    end
    // A SHA-256 plain-form chain job pairs with another one in one core's two lanes; a tree
    // job of that form runs in both lanes of its core (a whole-core job). A SEQ_PRE_CTX job
    // runs in lane 0 alone, on the core the slot table names.
    if (job_seq && seq_ok && (job_mode == MODE_SHA256) && !seq_view.ctl.xmss &&
        (seq_view.ctl.pre_src != SEQ_PRE_CTX) && !stg_job.desc.flags[FLAG_NO_PAIR]) begin
      job_ent.seq_pair = 1'b1;
      job_ent.pairable = opcode_e'(stg_job.desc.opcode) == OP_CHAIN;
    end
    // A job that arrives with an error status (a descriptor read or prefetch buffer error)
    // keeps only its identity and status: its descriptor is not usable, and its record has tag
    // and opcode 0. The status selects this last, so the check above runs on the descriptor
    // as read, in parallel with the queue manager's error flags.
    if (stg_job.status != ST_OK) begin
      job_ent        = '0;
      job_ent.id     = stg_job.id;
      job_ent.status = stg_job.status;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Input register: the checked job record. Cuts the path from the check to the window's pick.
  // ---------------------------------------------------------------------------------------------
  logic      in_valid;
  logic      in_ready;
  disp_job_t in_ent;
  logic      in_busy;  // a job in the input stage or the input register

  assign in_busy = stg_held || in_valid;

  hce_reg_slice #(
      .Width($bits(disp_job_t))
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stg_valid),
      .in_ready_o (stg_ready),
      .in_data_i  (job_ent),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_ent)
  );

  // ---------------------------------------------------------------------------------------------
  // Window and pick
  // ---------------------------------------------------------------------------------------------
  logic                          iss_valid;
  logic                          iss_done;
  iss_kind_e                     iss_kind;
  logic      [   CoreW-1:0]      iss_core;
  logic                          iss_lane;
  disp_job_t [         1:0]      iss_job;
  logic      [NumCores-1:0][1:0] ret_lane_free;
  logic      [NumCores-1:0]      ret_whole_free;
  logic                          lone_timeout;
  logic                          win_idle;
  // Context affinity: the lane 0 job a retire path frees ended ST_OK, or ended its session (an
  // OP_FINAL wrote its digest).
  logic      [NumCores-1:0]      ret_ok;
  logic      [NumCores-1:0]      ret_ends;
  for (genvar c = 0; c < NumCores; c++) begin : gen_ret_ctx
    assign ret_ok[c]   = (eng_sts_i[c].status == ST_OK) && (rderr_status_i[c][0] == ST_OK);
    assign ret_ends[c] = (eng_sts_i[c].out_bytes != '0);
  end

  hce_disp_win #(
      .NumCores           (NumCores),
      .MaxJobs            (MaxJobs),
      .PairWaitCycles     (PairWaitCycles),
      .PairWaitFetchCycles(PairWaitFetchCycles),
      .LaneJobs           (LaneJobs),
      .NumCtx             (NumCtx),
      .NumQueues          (NumQueues)
  ) u_win (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_job_i      (in_ent),
      .more_i        (stg_held || job_valid_i || ring_more_i),
      .iss_valid_o   (iss_valid),
      .iss_done_i    (iss_done),
      .iss_kind_o    (iss_kind),
      .iss_core_o    (iss_core),
      .iss_lane_o    (iss_lane),
      .iss_job_o     (iss_job),
      .lane_free_i   (ret_lane_free),
      .whole_free_i  (ret_whole_free),
      .ret_ok_i      (ret_ok),
      .ret_ends_i    (ret_ends),
      .cpl_fire_i    (cpl_valid_o && cpl_ready_i),
      .cpl_queue_i   (cpl_id_o.queue),
      .lone_timeout_o(lone_timeout),
      .ctx_hold_o    (ctx_hold_o),
      .ctx_multi_o   (ctx_multi_o),
      .ctx_resident_o(ctx_resident_o),
      .idle_o        (win_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue stage: engine headers with retire records (a pair's two headers back to back, lane 0
  // first), and each lane's read commands (N and S, then the message), in parallel per lane.
  // ---------------------------------------------------------------------------------------------
  logic      [         1:0] sent_hdr_q;  // header of job slot 0 / 1 accepted
  logic      [         1:0] sent_cust_q;  // N/S read command of lane 0 / 1 accepted
  logic      [         1:0] sent_msg_q;  // message read command of lane 0 / 1 accepted
  logic      [         1:0] hdr_need;  // job slots that need a header
  logic      [         1:0] rd_need;  // lanes that get read commands
  logic                     hdr_slot;  // job slot whose header goes now
  logic                     hdr_lane;  // its lane
  /* verilator lint_off UNUSEDSIGNAL */  // the class and read fields are not in the header
  disp_job_t                hdr_job;
  /* verilator lint_on UNUSEDSIGNAL */
  disp_job_t [         1:0] rd_job;  // job of each lane
  logic      [         1:0] send_cust;
  logic                     hdr_fire;
  logic      [         1:0] rd_fire;
  logic      [NumCores-1:0] ret_job_ready;
  logic                     direct_push;
  logic                     direct_ready;

  always_comb begin : issue_plan
    hdr_need = 2'b00;
    rd_need  = 2'b00;
    rd_job   = '{default: iss_job[0]};
    unique case (iss_kind)
      ISS_WHOLE: begin
        hdr_need = 2'b01;
        rd_need  = 2'b01;
      end
      ISS_PAIR: begin
        hdr_need  = 2'b11;
        rd_need   = 2'b11;
        rd_job[1] = iss_job[1];
      end
      ISS_LANE: begin
        hdr_need          = 2'b01;
        rd_need[iss_lane] = 1'b1;
      end
      default: begin
        hdr_need = 2'b00;
        rd_need  = 2'b00;
      end
    endcase
  end

  assign hdr_slot = sent_hdr_q[0] && hdr_need[1];
  assign hdr_lane = (iss_kind == ISS_LANE) ? iss_lane : hdr_slot;
  assign hdr_job  = iss_job[hdr_slot];

  always_comb begin : header_build
    eng_job_o          = '0;
    eng_job_o.core     = CORE_W'(iss_core);
    eng_job_o.id       = hdr_job.id;
    eng_job_o.opcode   = opcode_e'(hdr_job.opcode);
    eng_job_o.mode     = mode_e'(hdr_job.mode);
    eng_job_o.lane     = hdr_lane;
    eng_job_o.paired   = (iss_kind == ISS_PAIR) || (iss_kind == ISS_LANE);
    eng_job_o.keep_ctx = hdr_job.keep_ctx;
    eng_job_o.hmac     = hdr_job.hmac;
    eng_job_o.key_slot = hdr_job.key_slot;
    eng_job_o.ctx_slot = hdr_job.ctx_slot;
    eng_job_o.msg_len  = hdr_job.src_len;
    eng_job_o.out_len  = hdr_job.out_len;
    eng_job_o.n_len    = hdr_job.n_len;
    eng_job_o.s_len    = hdr_job.s_len;
    eng_job_o.view     = hdr_job.view;
    eng_job_o.split    = hdr_job.seq_pair && (opcode_e'(hdr_job.opcode) == OP_TREE);
  end

  // Core select, one-hot: no port is indexed by the issue register, which is a datapath
  // register (with one core, an index register could hold a value past the last core).
  logic [NumCores-1:0] core_sel;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_sel
    assign core_sel[c] = iss_valid && (iss_core == CoreW'(unsigned'(c)));
  end

  assign eng_job_valid_o = ((hdr_need & ~sent_hdr_q) != '0) ? (core_sel & ret_job_ready) : '0;
  assign hdr_fire        = (eng_job_valid_o & eng_job_ready_i) != '0;

  for (genvar l = 0; l < 2; l++) begin : gen_rd
    // cust_rd is cust_len != 0, kept with the record so that the issue stage's first cycle
    // (the record read where the picked job is) has no wide compare in front of the selects.
    assign send_cust[l] = rd_job[l].cust_rd && !sent_cust_q[l];

    always_comb begin : rd_build
      rd_cmd_o[l]           = '0;
      rd_cmd_o[l].client    = 4'(RD_CLIENT_CORE0 + RD_CLIENTS_PER_CORE * 32'(iss_core) + l);
      rd_cmd_o[l].job_valid = 1'b1;
      rd_cmd_o[l].job       = rd_job[l].id;
      if (send_cust[l]) begin
        rd_cmd_o[l].addr = rd_job[l].cust_addr;
        rd_cmd_o[l].len  = LEN_W'(rd_job[l].cust_len);
        rd_cmd_o[l].last = 1'b0;
      end else begin
        rd_cmd_o[l].addr = rd_job[l].src_addr;
        rd_cmd_o[l].len  = rd_job[l].src_len;
        rd_cmd_o[l].last = 1'b1;
      end
    end

    logic [NumCores-1:0] rd_hs;  // per core: the lane's command is offered and taken

    always_comb begin : rd_valid
      for (int unsigned c = 0; c < NumCores; c++) begin
        rd_cmd_valid_o[c][l] = core_sel[c] && rd_need[l] && !sent_msg_q[l];
        rd_hs[c]             = rd_cmd_valid_o[c][l] && rd_cmd_ready_i[c][l];
      end
    end

    assign rd_fire[l] = rd_hs != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : issue_progress
    if (!rst_ni) begin
      sent_hdr_q  <= '0;
      sent_cust_q <= '0;
      sent_msg_q  <= '0;
    end else if (iss_done) begin
      sent_hdr_q  <= '0;
      sent_cust_q <= '0;
      sent_msg_q  <= '0;
    end else begin
      if (hdr_fire) begin
        sent_hdr_q[hdr_slot] <= 1'b1;
      end
      for (int unsigned l = 0; l < 2; l++) begin
        if (rd_fire[l] && send_cust[l]) begin
          sent_cust_q[l] <= 1'b1;
        end
        if (rd_fire[l] && !send_cust[l]) begin
          sent_msg_q[l] <= 1'b1;
        end
      end
    end
  end

  assign direct_push = iss_valid && (iss_kind == ISS_DIRECT);

  always_comb begin : issue_end
    logic [1:0] hdr_done;
    logic [1:0] rd_done;
    hdr_done = sent_hdr_q | ~hdr_need;
    if (hdr_fire) begin
      hdr_done[hdr_slot] = 1'b1;
    end
    for (int unsigned l = 0; l < 2; l++) begin
      rd_done[l] = !rd_need[l] || sent_msg_q[l] || (rd_fire[l] && !send_cust[l]);
    end
    if (iss_kind == ISS_DIRECT) begin
      iss_done = iss_valid && direct_ready;
    end else begin
      iss_done = iss_valid && (hdr_done == 2'b11) && (rd_done == 2'b11);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retire paths, one per core, and the lane aborts
  // ---------------------------------------------------------------------------------------------
  logic     [  NumSrc-1:0]                                 src_cpl_valid;
  logic     [  NumSrc-1:0]                                 src_cpl_ready;
  cpl_req_t [  NumSrc-1:0]                                 src_cpl;
  logic     [NumCores-1:0]                                 core_busy;
  logic     [NumCores-1:0][           1:0][MAX_QUEUES-1:0] lane_queues;
  logic     [NumCores-1:0][           1:0]                 eng_abort_q;
  logic     [NumCores-1:0][MAX_QUEUES-1:0]                 eng_qabort_q;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    logic job_to_retire;
    logic job_ready;

    assign job_to_retire = eng_job_valid_o[c] && eng_job_ready_i[c];
    assign ret_job_ready[c] = job_ready;

    hce_disp_retire #(
        .MaxJobs(MaxJobs)
    ) u_retire (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .job_valid_i       (job_to_retire),
        .job_ready_o       (job_ready),
        .job_lane_i        (hdr_lane),
        .job_whole_i       (iss_kind == ISS_WHOLE),
        .job_id_i          (hdr_job.id),
        .job_tag_i         (hdr_job.tag),
        .job_opcode_i      (hdr_job.opcode),
        .job_dst_i         (hdr_job.dst_addr),
        .job_out_len_i     (hdr_job.out_len),
        .out_valid_i       (eng_out_valid_i[c]),
        .out_ready_o       (eng_out_ready_o[c]),
        .out_beat_i        (eng_out_i[c]),
        .sts_valid_i       (eng_sts_valid_i[c]),
        .sts_ready_o       (eng_sts_ready_o[c]),
        .sts_i             (eng_sts_i[c]),
        .rderr_valid_i     (rderr_valid_i[c]),
        .rderr_ready_o     (rderr_ready_o[c]),
        .rderr_status_i    (rderr_status_i[c]),
        .rderr_addr_i      (rderr_addr_i[c]),
        .wr_cmd_valid_o    (wr_cmd_valid_o[c]),
        .wr_cmd_ready_i    (wr_cmd_ready_i[c]),
        .wr_cmd_o          (wr_cmd_o[c]),
        .wr_src_valid_o    (wr_src_valid_o[c]),
        .wr_src_ready_i    (wr_src_ready_i[c]),
        .wr_src_data_o     (wr_src_data_o[c]),
        .wr_src_keep_o     (wr_src_keep_o[c]),
        .wr_src_last_o     (wr_src_last_o[c]),
        .wr_done_valid_i   (wr_done_valid_i[c]),
        .wr_done_ready_o   (wr_done_ready_o[c]),
        .wr_done_i         (wr_done_i[c]),
        .spill_valid_i     (spill_valid_i[c]),
        .spill_ready_o     (spill_ready_o[c]),
        .spill_addr_i      (spill_addr_i[c]),
        .spill_i           (spill_i[c]),
        .spill_done_valid_o(spill_done_valid_o[c]),
        .spill_done_ready_i(spill_done_ready_i[c]),
        .spill_done_sts_o  (spill_done_sts_o[c]),
        .spill_busy_i      (spill_busy_i[c]),
        .cpl_valid_o       (src_cpl_valid[c]),
        .cpl_ready_i       (src_cpl_ready[c]),
        .cpl_id_o          (src_cpl[c].id),
        .cpl_status_o      (src_cpl[c].status),
        .cpl_out_bytes_o   (src_cpl[c].out_bytes),
        .cpl_tag_o         (src_cpl[c].tag),
        .cpl_opcode_o      (src_cpl[c].opcode),
        .cpl_detail_o      (src_cpl[c].detail),
        .lane_free_o       (ret_lane_free[c]),
        .whole_free_o      (ret_whole_free[c]),
        .lane_queues_o     (lane_queues[c]),
        .busy_o            (core_busy[c])
    );

    // CTRL.ABORT aborts every lane. A queue disable is a queue abort to the cores that hold a
    // job of that queue (a job whose header went to the bridge and whose status has not been
    // taken): the engine ends only that queue's jobs, so a job of another queue in the same
    // lane is never ended by it. Registered, so that the pulse synchronizers are driven by
    // flops.
    always_ff @(posedge clk_i or negedge rst_ni) begin : abort_reg
      if (!rst_ni) begin
        eng_abort_q[c]  <= '0;
        eng_qabort_q[c] <= '0;
      end else begin
        eng_abort_q[c]  <= {2{abort_i}};
        eng_qabort_q[c] <= queue_disable_i & (lane_queues[c][0] | lane_queues[c][1]);
      end
    end
  end

  assign eng_abort_o  = eng_abort_q;
  assign eng_qabort_o = eng_qabort_q;

  // ---------------------------------------------------------------------------------------------
  // Direct completions: descriptor errors, failed checks, NOP
  // ---------------------------------------------------------------------------------------------
  cpl_req_t direct_req;

  always_comb begin
    direct_req.id        = iss_job[0].id;
    direct_req.status    = iss_job[0].status;
    direct_req.out_bytes = '0;
    direct_req.tag       = iss_job[0].tag;
    direct_req.opcode    = iss_job[0].opcode;
    // A descriptor-phase error: the error word without the failing address (in the log).
    direct_req.detail    = ras_status_word(iss_job[0].status, iss_job[0].id.queue, '0, '0);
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
  assign cpl_detail_o    = cpl_out.detail;

  assign idle_o          = !in_busy && win_idle && (core_busy == '0) && (src_cpl_valid == '0);

  // ERESET events: a job that the bridge took as lost to a reset of the engine domain alone
  // has its error word in the detail (ras_status_word); its completion, one per cycle at most,
  // gives the RAS unit the event with the job's sq_index, a cycle later from a register.
  ras_err_word_t cpl_out_word;
  logic          ereset_take;

  assign cpl_out_word = ras_err_word_t'(cpl_out.detail);
  assign ereset_take  = cpl_any && cpl_ready_i && (cpl_out_word.src == RAS_SRC_ERESET);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ereset_regs
    if (!rst_ni) begin
      ras_ereset_valid_o <= 1'b0;
      ras_ereset_o       <= '0;
    end else begin
      ras_ereset_valid_o <= ereset_take;
      if (ereset_take) begin
        ras_ereset_o.err      <= cpl_out_word;
        ras_ereset_o.sq_index <= cpl_out.id.sq_index;
        ras_ereset_o.scrub    <= 1'b0;
      end
    end
  end

  // Performance counter events, at the end of an issue. A pair's two jobs are both pairable.
  always_comb begin : perf_events
    perf_stall_o  = (in_valid || !win_idle) && !iss_done;
    perf_elig_o   = 2'd0;
    perf_paired_o = 2'd0;
    if (iss_done) begin
      unique case (iss_kind)
        ISS_PAIR: begin
          perf_elig_o   = 2'd2;
          perf_paired_o = 2'd2;
        end
        ISS_WHOLE, ISS_LANE: perf_elig_o = {1'b0, iss_job[0].pairable};
        default: ;
      endcase
    end
  end

  // The lone-timeout strobe is for the bound checker's coverage only.
  logic unused_cover;

  assign unused_cover = lone_timeout;

endmodule

`default_nettype wire
