// Abacus-HCE queue manager.
//
// Function: NumQueues submission and completion rings in memory. Doorbells (SQ_TAIL) start
// the prefetch of up to PrefetchDepth descriptors per queue through read DMA client 0 into a
// SECDED prefetch buffer; weighted round robin hands buffered descriptors to the dispatcher as
// jobs, in submission order per queue; completions from the dispatcher become completion ring
// records written through the completion writer, in arrival order; CQ_TAIL advances when the
// writer reports the record written. Halt-or-continue per queue, RESTART, and the interrupt
// status (IRQ_STATUS) with its outputs. A job is handed on only with a completion ring slot
// reserved for it, so a completion never waits for software. An error strobe (a job's error
// decided by the dispatcher, a descriptor error at dispatch, or an error completion) halts a
// HALT_ON_ERR queue one cycle later. Register storage for configuration sits in hce_csr.
// Latency: SQ_TAIL to descriptor read command 2 cycles; last descriptor beat to job valid
// 2 + PrefetchReads cycles; completion to record valid 2 cycles; IRQ_STATUS to the interrupt
// outputs 1 cycle.
// Handshakes: valid/ready on every interface (valid held until ready, payload stable); the
// read DMA stream and the writer's done are always accepted.

`default_nettype none

module hce_qmgr #(
    parameter int unsigned NumQueues = 8,  // queues, 1 to 8
    parameter int unsigned DataWidth = 128,  // read DMA stream bits, 64 or 128
    parameter int unsigned PrefetchDepth = 4,  // descriptors per queue in flight or buffered
    parameter int unsigned PrefetchReads = 1,  // prefetch buffer reads per descriptor: 1 to 8
    // Derived
    localparam int unsigned KEEP_W = $clog2(DataWidth / 8 + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // CSR block
    input wire hce_csr_pkg::csr_ctrl_t csr_qmgr_ctrl_i,  // global, pulses
    input wire hce_csr_pkg::csr_queue_cfg_t [NumQueues-1:0] csr_qmgr_cfg_i,  // queue registers
    input wire hce_csr_pkg::csr_queue_cmd_t [NumQueues-1:0] csr_qmgr_cmd_i,  // queue pulses
    output hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] qmgr_csr_sts_o,  // queue read-back
    output hce_csr_pkg::qmgr_glb_sts_t qmgr_csr_glb_o,  // IRQ_STATUS
    // Descriptor fetch: read DMA client 0 command
    output logic rdma_cmd_valid_o,  // command valid
    input wire logic rdma_cmd_ready_i,  // accepted
    output hce_pkg::rd_cmd_t rdma_cmd_o,  // command
    // Descriptor fetch: read DMA client 0 stream
    input wire logic rdma_valid_i,  // beat valid
    output logic rdma_ready_o,  // always 1
    input wire logic [DataWidth-1:0] rdma_data_i,  // beat data
    input wire logic [KEEP_W-1:0] rdma_keep_i,  // byte count
    input wire logic rdma_last_i,  // command end
    input wire logic rdma_poison_i,  // failed read
    input wire hce_pkg::status_e rdma_status_i,  // its cause
    // Jobs to the dispatcher
    output logic job_valid_o,  // job valid
    input wire logic job_ready_i,  // accepted
    output hce_pkg::job_t job_o,  // job
    // Completions from the dispatcher (data written and acknowledged)
    input wire logic cpl_valid_i,  // valid
    output logic cpl_ready_o,  // accepted
    input wire hce_pkg::job_id_t cpl_id_i,  // queue, sq_index
    input wire hce_pkg::status_e cpl_status_i,  // job status
    input wire logic [31:0] cpl_out_bytes_i,  // output bytes
    input wire logic [15:0] cpl_tag_i,  // descriptor tag
    input wire logic [7:0] cpl_opcode_i,  // opcode
    input wire logic [31:0] cpl_detail_i,  // error detail
    // Key store: its crossing of accepted completions has room (registered there)
    input wire logic key_acc_ready_i,  // a completion may be accepted
    // Early error strobes: an engine or read error of a job of queue q decided in this cycle
    input wire logic [NumQueues-1:0] err_strobe_i,  // per queue
    // Dispatcher hold levels: queue q's oldest job there waits for its context slot
    input wire logic [NumQueues-1:0] disp_hold_i,  // per queue, registered
    // Completion writer: records
    output logic cplw_valid_o,  // record valid
    input wire logic cplw_ready_i,  // accepted
    output logic [hce_pkg::ADDR_W-1:0] cplw_addr_o,  // slot address
    output hce_pkg::cpl_t cplw_cpl_o,  // record
    output logic [hce_pkg::QUEUE_W-1:0] cplw_queue_o,  // queue
    // Completion writer: record written, in record order
    input wire logic cplw_done_valid_i,  // valid
    output logic cplw_done_ready_o,  // always 1
    input wire logic [hce_pkg::QUEUE_W-1:0] cplw_done_queue_i,  // queue
    input wire hce_pkg::status_e cplw_done_status_i,  // write status
    // Failed record write, to the CSR block (QERR, CPL_FAIL_IDX) and the RAS unit (pulse)
    output logic cpl_csr_fail_valid_o,  // pulse
    output logic [hce_pkg::QUEUE_W-1:0] cpl_csr_fail_queue_o,  // its queue
    output logic [hce_pkg::RING_IDX_W-1:0] cpl_csr_fail_slot_o,  // completion slot
    output logic [hce_pkg::RING_IDX_W-1:0] cpl_csr_fail_index_o,  // sq_index
    output hce_pkg::status_e cpl_fail_status_o,  // the write status
    output logic [NumQueues-1:0] qmgr_csr_cq_noroom_o,  // no completion slot for a dispatch
    // RAS: prefetch buffer SECDED injection and error event, error interrupt
    input wire logic ras_inj_wr_i,  // mask the next descriptor landing
    input wire logic [DataWidth+hce_pkg::secded_check_bits(DataWidth)-1:0] ras_inj_wmask_i,
    input wire logic ras_inj_rd_i,  // mask the next dispatch read
    input wire logic [DataWidth+hce_pkg::secded_check_bits(DataWidth)-1:0] ras_inj_rmask_i,
    output logic ras_inj_done_o,  // pulse: the injection was applied
    output logic ras_ev_valid_o,  // pulse: prefetch buffer error event
    output hce_pkg::ras_event_t ras_ev_o,  // its event
    input wire logic ras_irq_err_i,  // pulse: a RAS cause sets IRQ_STATUS.ERR
    // RAS: prefetch buffer scrubbing (SCRUB_CTRL levels in, SCRUB_STATUS pulses out)
    input wire logic ras_scrub_en_i,  // SCRUB_CTRL.ENABLE[PREFETCH]
    input wire logic [15:0] ras_scrub_intvl_i,  // SCRUB_CTRL.INTERVAL
    output logic ras_scrub_pass_o,  // pulse: a pass completed
    output logic ras_scrub_fixed_o,  // pulse: a corrected word written back
    // Interrupts
    output logic [NumQueues-1:0] irq_cq_o,  // per queue
    output logic irq_err_o,  // error
    // Status
    output logic qmgr_disp_more_o,  // descriptors submitted and not yet offered (registered)
    output logic idle_o  // no work held
);

  import hce_pkg::*;
  import hce_csr_pkg::*;

  localparam int unsigned JobWindow = 16;
  localparam int unsigned CNT_W = $clog2(PrefetchDepth + 1);
  localparam int unsigned SLOT_W = $clog2(PrefetchDepth);
  localparam int unsigned JOB_W = $clog2(JobWindow);
  localparam int unsigned BANKS = DESC_W / DataWidth;
  localparam int unsigned BUF_AW = $clog2(NumQueues * PrefetchDepth);

  // Elaboration checks
  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_qmgr: NumQueues must be 1 to 8");
  end
  if (DataWidth != 64 && DataWidth != 128) begin : gen_dw_check
    $error("hce_qmgr: DataWidth must be 64 or 128");
  end
  if (PrefetchDepth != 4) begin : gen_pd_check
    $error("hce_qmgr: PrefetchDepth must be 4");
  end

  // ---------------------------------------------------------------------------------------------
  // Per-queue state
  // ---------------------------------------------------------------------------------------------
  logic     [NumQueues-1:0][     CNT_W-1:0] q_fetch_cnt;
  logic     [NumQueues-1:0][RING_IDX_W-1:0] q_fetch_idx;
  logic     [NumQueues-1:0]                 q_fetch_ok;
  logic     [NumQueues-1:0]                 q_fetch_issue;
  logic     [NumQueues-1:0]                 q_fetch_done;
  logic     [NumQueues-1:0][    SLOT_W-1:0] q_land_slot;
  logic     [NumQueues-1:0]                 q_land_discard;
  logic     [NumQueues-1:0]                 q_land_valid;
  qm_land_e                                 land_sts;
  logic     [NumQueues-1:0]                 q_disp_req;
  logic     [NumQueues-1:0][RING_IDX_W-1:0] q_disp_idx;
  logic     [NumQueues-1:0][    SLOT_W-1:0] q_disp_slot;
  qm_land_e [NumQueues-1:0]                 q_disp_sts;
  logic     [NumQueues-1:0]                 q_disp_issue;
  logic     [NumQueues-1:0]                 q_flag_we;
  logic     [    JOB_W-1:0]                 flag_idx;
  logic                                     flag_irq;
  logic     [NumQueues-1:0]                 q_cq_full;
  logic     [NumQueues-1:0][RING_IDX_W-1:0] q_cq_alloc;
  logic     [NumQueues-1:0]                 q_cq_phase;
  logic     [NumQueues-1:0][ JobWindow-1:0] q_job_irq;
  logic     [NumQueues-1:0]                 q_cpl_accept;
  logic     [    JOB_W-1:0]                 cpl_idx;
  status_e                                  cpl_status;
  logic     [NumQueues-1:0]                 q_cplw_done;
  status_e                                  cplw_done_status;
  logic     [NumQueues-1:0]                 q_idle;
  logic     [NumQueues-1:0]                 q_more;
  logic     [NumQueues-1:0]                 q_head_fence;  // FLAG_FENCE of each queue's head
  logic     [NumQueues-1:0]                 err_strobe_q;  // registered error strobes
  logic     [NumQueues-1:0][    ADDR_W-1:0] q_fetch_addr;
  logic     [NumQueues-1:0][    ADDR_W-1:0] q_cq_addr;
  logic     [NumQueues-1:0][           7:0] q_weight;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    assign q_weight[q] = csr_qmgr_cfg_i[q].weight;

    // Ring entry addresses from registers only (fetch pointer, CQ allocation pointer, ring
    // bases), so that the fetch grant and the completion slot stage only select them.
    hce_qmgr_ring_addr #(
        .EntryShift($clog2(DESC_BYTES))
    ) u_sq_addr (
        .clk_i (clk_i),
        .base_i(csr_qmgr_cfg_i[q].sq_base),
        .idx_i (q_fetch_idx[q]),
        .addr_o(q_fetch_addr[q])
    );

    hce_qmgr_ring_addr #(
        .EntryShift($clog2(CPL_BYTES))
    ) u_cq_addr (
        .clk_i (clk_i),
        .base_i(csr_qmgr_cfg_i[q].cq_base),
        .idx_i (q_cq_alloc[q]),
        .addr_o(q_cq_addr[q])
    );

    hce_qmgr_queue #(
        .PrefetchDepth(PrefetchDepth),
        .JobWindow    (JobWindow)
    ) u_queue (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .cfg_i             (csr_qmgr_cfg_i[q]),
        .cmd_i             (csr_qmgr_cmd_i[q]),
        .glb_enable_i      (csr_qmgr_ctrl_i.enable),
        .sq_head_wdata_i   (csr_qmgr_ctrl_i.sq_head_wdata),
        .fetch_cnt_o       (q_fetch_cnt[q]),
        .fetch_idx_o       (q_fetch_idx[q]),
        .fetch_ok_o        (q_fetch_ok[q]),
        .fetch_issue_i     (q_fetch_issue[q]),
        .fetch_done_i      (q_fetch_done[q]),
        .land_slot_o       (q_land_slot[q]),
        .land_discard_o    (q_land_discard[q]),
        .land_valid_i      (q_land_valid[q]),
        .land_sts_i        (land_sts),
        .disp_req_o        (q_disp_req[q]),
        .disp_idx_o        (q_disp_idx[q]),
        .disp_slot_o       (q_disp_slot[q]),
        .disp_sts_o        (q_disp_sts[q]),
        .disp_issue_i      (q_disp_issue[q]),
        .disp_head_fence_i (q_head_fence[q]),
        .disp_hold_i       (disp_hold_i[q]),
        .disp_flag_we_i    (q_flag_we[q]),
        .disp_flag_idx_i   (flag_idx),
        .disp_flag_irq_i   (flag_irq),
        .cq_full_o         (q_cq_full[q]),
        .cq_noroom_o       (qmgr_csr_cq_noroom_o[q]),
        .cq_alloc_o        (q_cq_alloc[q]),
        .cq_phase_o        (q_cq_phase[q]),
        .job_irq_o         (q_job_irq[q]),
        .cpl_accept_i      (q_cpl_accept[q]),
        .cpl_idx_i         (cpl_idx),
        .cpl_status_i      (cpl_status),
        .cplw_done_i       (q_cplw_done[q]),
        .cplw_done_status_i(cplw_done_status),
        .err_strobe_i      (err_strobe_q[q]),
        .sts_o             (qmgr_csr_sts_o[q]),
        .more_o            (q_more[q]),
        .idle_o            (q_idle[q])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch engine
  // ---------------------------------------------------------------------------------------------
  logic [    BANKS-1:0] buf_wr_en;
  logic [   BUF_AW-1:0] buf_wr_addr;
  logic [DataWidth-1:0] buf_wr_data;
  logic                 fetch_idle;

  hce_qmgr_fetch #(
      .NumQueues    (NumQueues),
      .DataWidth    (DataWidth),
      .PrefetchDepth(PrefetchDepth)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_cnt_i     (q_fetch_cnt),
      .fetch_ok_i      (q_fetch_ok),
      .fetch_addr_i    (q_fetch_addr),
      .fetch_idx_i     (q_fetch_idx),
      .fetch_issue_o   (q_fetch_issue),
      .fetch_done_o    (q_fetch_done),
      .land_slot_i     (q_land_slot),
      .land_discard_i  (q_land_discard),
      .land_valid_o    (q_land_valid),
      .land_sts_o      (land_sts),
      .buf_wr_en_o     (buf_wr_en),
      .buf_wr_addr_o   (buf_wr_addr),
      .buf_wr_data_o   (buf_wr_data),
      .rdma_cmd_valid_o(rdma_cmd_valid_o),
      .rdma_cmd_ready_i(rdma_cmd_ready_i),
      .rdma_cmd_o      (rdma_cmd_o),
      .rdma_valid_i    (rdma_valid_i),
      .rdma_ready_o    (rdma_ready_o),
      .rdma_data_i     (rdma_data_i),
      .rdma_keep_i     (rdma_keep_i),
      .rdma_last_i     (rdma_last_i),
      .rdma_poison_i   (rdma_poison_i),
      .rdma_status_i   (rdma_status_i),
      .idle_o          (fetch_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Dispatch: WRR, prefetch buffer, job FIFO
  // ---------------------------------------------------------------------------------------------
  logic disp_idle;
  logic disp_pipe_busy;

  hce_qmgr_disp #(
      .NumQueues    (NumQueues),
      .DataWidth    (DataWidth),
      .PrefetchDepth(PrefetchDepth),
      .JobWindow    (JobWindow),
      .ReadsPerDesc (PrefetchReads)
  ) u_disp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .disp_req_i     (q_disp_req),
      .disp_idx_i     (q_disp_idx),
      .disp_slot_i    (q_disp_slot),
      .disp_sts_i     (q_disp_sts),
      .head_fence_o   (q_head_fence),
      .weight_i       (q_weight),
      .disp_issue_o   (q_disp_issue),
      .disp_flag_we_o (q_flag_we),
      .disp_flag_idx_o(flag_idx),
      .disp_flag_irq_o(flag_irq),
      .buf_wr_en_i    (buf_wr_en),
      .buf_wr_addr_i  (buf_wr_addr),
      .buf_wr_data_i  (buf_wr_data),
      .ras_inj_wr_i   (ras_inj_wr_i),
      .ras_inj_wmask_i(ras_inj_wmask_i),
      .ras_inj_rd_i   (ras_inj_rd_i),
      .ras_inj_rmask_i(ras_inj_rmask_i),
      .ras_inj_done_o (ras_inj_done_o),
      .ras_ev_valid_o (ras_ev_valid_o),
      .ras_ev_o       (ras_ev_o),
      .scrub_en_i     (ras_scrub_en_i),
      .scrub_intvl_i  (ras_scrub_intvl_i),
      .scrub_pass_o   (ras_scrub_pass_o),
      .scrub_fixed_o  (ras_scrub_fixed_o),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job_o),
      .pipe_busy_o    (disp_pipe_busy),
      .idle_o         (disp_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Completion path
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] irq_cq_set;
  logic                 irq_err_set;
  logic                 rec_sts_err;
  logic                 rec_sts_key;
  logic                 cpl_idle;

  hce_qmgr_cpl #(
      .NumQueues(NumQueues),
      .JobWindow(JobWindow)
  ) u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_ready_o       (cpl_ready_o),
      .cpl_id_i          (cpl_id_i),
      .cpl_status_i      (cpl_status_i),
      .cpl_out_bytes_i   (cpl_out_bytes_i),
      .cpl_tag_i         (cpl_tag_i),
      .cpl_opcode_i      (cpl_opcode_i),
      .cpl_detail_i      (cpl_detail_i),
      .key_acc_ready_i   (key_acc_ready_i),
      .cq_phase_i        (q_cq_phase),
      .cq_addr_i         (q_cq_addr),
      .cq_alloc_i        (q_cq_alloc),
      .job_irq_i         (q_job_irq),
      .cpl_accept_o      (q_cpl_accept),
      .cpl_idx_o         (cpl_idx),
      .cpl_status_o      (cpl_status),
      .cplw_valid_o      (cplw_valid_o),
      .cplw_ready_i      (cplw_ready_i),
      .cplw_addr_o       (cplw_addr_o),
      .cplw_cpl_o        (cplw_cpl_o),
      .cplw_queue_o      (cplw_queue_o),
      .cplw_done_valid_i (cplw_done_valid_i),
      .cplw_done_ready_o (cplw_done_ready_o),
      .cplw_done_queue_i (cplw_done_queue_i),
      .cplw_done_status_i(cplw_done_status_i),
      .cplw_done_o       (q_cplw_done),
      .cplw_done_status_o(cplw_done_status),
      .irq_cq_set_o      (irq_cq_set),
      .irq_err_set_o     (irq_err_set),
      .fail_valid_o      (cpl_csr_fail_valid_o),
      .fail_queue_o      (cpl_csr_fail_queue_o),
      .fail_slot_o       (cpl_csr_fail_slot_o),
      .fail_index_o      (cpl_csr_fail_index_o),
      .fail_status_o     (cpl_fail_status_o),
      .rec_sts_err_o     (rec_sts_err),
      .rec_sts_key_o     (rec_sts_key),
      .idle_o            (cpl_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt status: set by written records and IRQ_TEST, cleared by IRQ_STATUS writes of 1.
  // A set in the same cycle as a clear wins, so that no event is lost.
  // ---------------------------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_valid_mask;  // bits of queues that exist, and the error bit

  always_comb begin : irq_next
    irq_event = '0;
    // Queue bits come from the CSR block's coalescing, which takes the record reports below.
    irq_event[NumQueues-1:0] = csr_qmgr_ctrl_i.irq_cq_set[NumQueues-1:0];
    irq_event[IRQ_ERR_BIT] = irq_err_set || ras_irq_err_i;
    irq_valid_mask = '0;
    irq_valid_mask[NumQueues-1:0] = '1;
    irq_valid_mask[IRQ_ERR_BIT] = 1'b1;
    irq_status_d = ((irq_status_q & ~csr_qmgr_ctrl_i.irq_clear) | irq_event |
                    csr_qmgr_ctrl_i.irq_test) & irq_valid_mask;
  end

  // The interrupt outputs are flops (status and enable), so that they never glitch; they follow
  // IRQ_STATUS and IRQ_ENABLE one cycle after either changes.
  logic [IRQ_W-1:0] irq_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : irq_regs
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_out_q    <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_out_q    <= irq_status_q & csr_qmgr_ctrl_i.irq_enable;
    end
  end

  assign qmgr_csr_glb_o.irq_status = irq_status_q;

  // Record reports for coalescing and the counters: a written record with an interrupt set
  // is an error record when the error bit is set with it (one record per cycle).
  always_comb begin : rec_report
    qmgr_csr_glb_o.rec = '0;
    qmgr_csr_glb_o.rec.done[NumQueues-1:0] = q_cplw_done;
    qmgr_csr_glb_o.rec.irq[NumQueues-1:0] = irq_err_set ? '0 : irq_cq_set;
    qmgr_csr_glb_o.rec.err[NumQueues-1:0] = irq_err_set ? irq_cq_set : '0;
    qmgr_csr_glb_o.rec.sts_err = rec_sts_err;
    qmgr_csr_glb_o.rec.sts_key = rec_sts_key;
  end
  assign irq_cq_o = irq_out_q[NumQueues-1:0];
  assign irq_err_o = irq_out_q[IRQ_ERR_BIT];
  assign idle_o = (q_idle == '1) && fetch_idle && disp_idle && cpl_idle;

  // Work behind the jobs handed on, for the dispatcher's pairing wait; registered, so that the
  // ring compares of every queue end here.
  // ---------------------------------------------------------------------------------------------
  // Error strobes, registered: the strobes of the dispatcher (engine and read errors), the
  // descriptor error of a job taken by the dispatcher, and the error completion taken at the
  // input. A strobe in cycle t sets HALTED at t + 2, so the queue's dispatch request is low
  // from t + 2 on (the programming guide's bound: none handed on in or after that cycle).
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] err_strobe_d;

  always_comb begin : err_strobe_next
    err_strobe_d = err_strobe_i;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (job_o.id.queue == QUEUE_W'(q) && job_valid_o && job_ready_i && job_o.status != ST_OK)
      begin
        err_strobe_d[q] = 1'b1;
      end
      if (cpl_id_i.queue == QUEUE_W'(q) && cpl_valid_i && cpl_ready_o &&
          cpl_status_i != ST_OK) begin
        err_strobe_d[q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_strobe_reg
    if (!rst_ni) begin
      err_strobe_q <= '0;
    end else begin
      err_strobe_q <= err_strobe_d;
    end
  end

  // The full flags are read by the bound checker only: completions never wait for a slot.
  logic unused_cq_full;

  assign unused_cq_full = ^q_cq_full;

  // Descriptors behind the job the dispatcher holds: submitted and not yet handed on, or handed
  // on and still read from the prefetch buffer (an offered job is the dispatcher's job_valid_i).
  // The Secure-boot prefetch buffer takes four reads per descriptor, so a job may be several
  // cycles between its grant and its offer: it still counts as behind.
  logic more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : more_reg
    if (!rst_ni) begin
      more_q <= 1'b0;
    end else begin
      more_q <= (q_more != '0) || disp_pipe_busy;
    end
  end

  assign qmgr_disp_more_o = more_q;

endmodule

`default_nettype wire
