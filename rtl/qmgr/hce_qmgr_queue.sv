// Abacus-HCE queue manager: state of one submission and completion ring pair.
//
// Function: holds the ring pointers of one queue (SQ_HEAD, fetch pointer, CQ allocation
// pointer, completion reservation pointer, CQ_TAIL, phase), the prefetch slot flags, the window
// of jobs handed to the dispatcher and not yet completed, the halt state and the last error
// status. It offers a registered fetch count (descriptors that may be read as one contiguous
// command), a dispatch request when the descriptor at SQ_HEAD is buffered and a completion
// ring slot is free to reserve, and the completion ring slot to use.
// Software loads SQ_HEAD, and restarts the completion ring, only while the queue is disabled.
// Latency: every input event updates the state at the next clock edge; fetch_cnt_o is
// registered from the state one cycle old and reads 0 in the cycle after a fetch issue.
// Handshakes: none; the caller pulses fetch_issue_i only while fetch_cnt_o != 0 and
// fetch_ok_o, disp_issue_i only while disp_req_o; cpl_accept_i always finds a reserved slot.

`default_nettype none

module hce_qmgr_queue #(
    parameter int unsigned PrefetchDepth = 4,  // descriptors fetched or buffered per queue
    parameter int unsigned JobWindow     = 16  // jobs handed on and not yet completed
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Configuration and software commands from the CSR block
    input wire hce_csr_pkg::csr_queue_cfg_t cfg_i,  // queue registers
    input wire hce_csr_pkg::csr_queue_cmd_t cmd_i,  // pulses
    input wire logic glb_enable_i,  // CTRL.ENABLE
    input wire logic [hce_pkg::RING_IDX_W-1:0] sq_head_wdata_i,  // SQ_HEAD value
    // Descriptor fetch
    output logic [$clog2(PrefetchDepth+1)-1:0] fetch_cnt_o,  // 0 = none
    output logic [hce_pkg::RING_IDX_W-1:0] fetch_idx_o,  // first index
    output logic fetch_ok_o,  // may issue now
    input wire logic fetch_issue_i,  // command issued
    input wire logic fetch_done_i,  // command returned
    output logic [$clog2(PrefetchDepth)-1:0] land_slot_o,  // next slot filled
    output logic land_discard_o,  // drop returns
    input wire logic land_valid_i,  // slot filled
    input wire hce_pkg::qm_land_e land_sts_i,  // read error code
    // Dispatch
    output logic disp_req_o,  // head buffered
    output logic [hce_pkg::RING_IDX_W-1:0] disp_idx_o,  // SQ_HEAD
    output logic [$clog2(PrefetchDepth)-1:0] disp_slot_o,  // slot of SQ_HEAD
    output hce_pkg::qm_land_e disp_sts_o,  // its error code
    input wire logic disp_issue_i,  // head taken
    input wire logic disp_head_fence_i,  // the descriptor at SQ_HEAD has FLAG_FENCE
    input wire logic disp_hold_i,  // the dispatcher holds the queue (context slot wait)
    input wire logic disp_flag_we_i,  // job flags known
    input wire logic [$clog2(JobWindow)-1:0] disp_flag_idx_i,  // sq_index bits
    input wire logic disp_flag_irq_i,  // FLAG_IRQ
    // Completion
    output logic cq_full_o,  // no free slot
    output logic cq_noroom_o,  // no completion slot free for the next dispatch
    output logic [hce_pkg::RING_IDX_W-1:0] cq_alloc_o,  // next slot
    output logic cq_phase_o,  // its phase bit
    output logic [JobWindow-1:0] job_irq_o,  // FLAG_IRQ table
    input wire logic cpl_accept_i,  // slot taken
    input wire logic [$clog2(JobWindow)-1:0] cpl_idx_i,  // sq_index
    input wire hce_pkg::status_e cpl_status_i,  // job status
    input wire logic cplw_done_i,  // record written
    input wire hce_pkg::status_e cplw_done_status_i,  // write status
    input wire logic err_strobe_i,  // early error strobe of a job of this queue
    // Register read-back
    output hce_csr_pkg::qmgr_queue_sts_t sts_o,  // QSTATUS etc.
    output logic more_o,  // submitted, not yet handed on (enabled, not halted)
    output logic idle_o  // nothing pending
);

  import hce_pkg::*;

  localparam int unsigned SLOT_W = $clog2(PrefetchDepth);
  localparam int unsigned CNT_W = $clog2(PrefetchDepth + 1);
  localparam int unsigned JOB_W = $clog2(JobWindow);
  localparam int unsigned JCNT_W = $clog2(JobWindow + 1);
  localparam int unsigned IDX_W = RING_IDX_W;

  // Elaboration checks
  if (PrefetchDepth != 4) begin : gen_prefetch_check
    $error("hce_qmgr_queue: PrefetchDepth must be 4 (fetch command of up to 4 x 64 bytes)");
  end
  if (JobWindow < 2 || (JobWindow & (JobWindow - 1)) != 0 || JobWindow > 16) begin : gen_win_check
    $error("hce_qmgr_queue: JobWindow must be a power of two from 2 to 16");
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic     [        IDX_W-1:0] sq_head_q;  // SQ_HEAD: next index to hand on
  logic     [        IDX_W-1:0] sq_head_d;
  logic                         sq_head_en;
  logic     [        IDX_W-1:0] sq_fetch_q;  // next index to fetch
  logic     [        IDX_W-1:0] sq_fetch_d;
  logic                         sq_fetch_en;
  logic     [        CNT_W-1:0] fetch_cnt_q;  // descriptors the next command may read
  logic     [        CNT_W-1:0] fetch_cnt_d;
  logic     [              2:0] cmd_out_q;  // fetch commands not yet returned
  logic     [              2:0] cmd_out_d;
  logic                         drain_q;  // returns of a flushed window pending
  logic                         drain_d;
  logic                         halted_q;  // halted by an error completion
  logic                         halted_d;
  logic     [PrefetchDepth-1:0] slot_ready_q;  // slot holds a landed descriptor
  logic     [PrefetchDepth-1:0] slot_ready_d;
  qm_land_e [PrefetchDepth-1:0] slot_sts_q;  // read error code per slot
  logic     [       SLOT_W-1:0] land_slot_q;  // slot of the next landing descriptor
  logic     [       SLOT_W-1:0] land_slot_d;
  logic     [       SLOT_W-1:0] head_slot_q;  // slot of SQ_HEAD
  logic     [    JobWindow-1:0] job_pend_q;  // job handed on, completion not seen
  logic     [    JobWindow-1:0] job_pend_d;
  logic     [    JobWindow-1:0] job_irq_q;  // FLAG_IRQ of each job in the window
  logic     [        JOB_W-1:0] job_old_q;  // oldest job of the window (sq_index bits)
  logic     [        JOB_W-1:0] job_old_d;
  logic                         job_old_en;
  logic     [       JCNT_W-1:0] job_cnt_q;  // jobs in the window
  logic     [       JCNT_W-1:0] job_cnt_d;
  logic     [        IDX_W-1:0] cq_alloc_q;  // next completion slot to hand out
  logic     [        IDX_W-1:0] cq_tail_q;  // CQ_TAIL: next slot to be written
  logic                         cq_phase_q;  // phase bit of cq_alloc_q
  logic     [        IDX_W-1:0] cq_resv_q;  // next completion slot to reserve at dispatch
  logic                         cq_noroom_q;  // every slot up to CQ_HEAD written or reserved
  logic     [     STATUS_W-1:0] last_err_q;  // QSTATUS.LAST_ERR
  logic     [     STATUS_W-1:0] last_err_d;
  logic                         last_err_en;
  logic                         disp_fence_wait;  // a FENCE head waits for the queue's jobs

  // ---------------------------------------------------------------------------------------------
  // Ring masks and the stop condition
  // ---------------------------------------------------------------------------------------------
  logic     [        IDX_W-1:0] sq_mask;  // submission entries - 1
  logic     [        IDX_W-1:0] cq_mask;  // completion entries - 1
  logic     [        IDX_W-1:0] sq_tail_m;  // doorbell inside the ring
  logic     [        IDX_W-1:0] sq_head_m;  // SQ_HEAD inside the ring
  logic                         q_stop;  // disabled or halted: no fetch, no dispatch, flush
  logic     [       JCNT_W-1:0] job_lim;  // window size for this ring: min(JobWindow, entries)
  logic                         head_we;  // accepted SQ_HEAD write
  logic                         cq_reset;  // accepted completion ring reset
  logic                         q_busy;  // descriptors fetched, jobs pending or records owed

  always_comb begin : ring_masks
    sq_mask   = IDX_W'((32'd1 << cfg_i.sq_log2) - 32'd1);
    cq_mask   = IDX_W'((32'd1 << cfg_i.cq_log2) - 32'd1);
    sq_tail_m = cfg_i.sq_tail & sq_mask;
    sq_head_m = sq_head_q & sq_mask;
    q_stop    = halted_q || !cfg_i.enable;
    if (32'(cfg_i.sq_log2) >= JOB_W) begin
      job_lim = JCNT_W'(JobWindow);
    end else begin
      job_lim = JCNT_W'(32'd1 << cfg_i.sq_log2);
    end
  end

  // Software commands that move ring pointers are taken only while the queue is disabled, and
  // only when no job (SQ_HEAD) or nothing at all (completion ring) is outstanding.
  assign head_we  = cmd_i.sq_head_we && !cfg_i.enable && (job_cnt_q == '0);
  assign cq_reset = cmd_i.cq_reset && !cfg_i.enable && !q_busy;

  // ---------------------------------------------------------------------------------------------
  // SQ_HEAD and its slot: advanced by the dispatch read, loaded by software while disabled
  // ---------------------------------------------------------------------------------------------
  always_comb begin : head_next
    sq_head_en = disp_issue_i || head_we;
    if (head_we) begin
      sq_head_d = sq_head_wdata_i;
    end else begin
      sq_head_d = (sq_head_m + IDX_W'(1'b1)) & sq_mask;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch pointer and fetch count. While stopped the fetch pointer follows SQ_HEAD, so that
  // fetching resumes at the first descriptor not handed on.
  // ---------------------------------------------------------------------------------------------
  logic [IDX_W-1:0] fetch_avail;  // submitted, not fetched
  logic [IDX_W-1:0] fetch_inbuf;  // fetched or in flight, not handed on
  logic [IDX_W-1:0] fetch_to_end;  // entries up to the ring wrap
  logic [CNT_W-1:0] fetch_room;  // free prefetch slots

  always_comb begin : fetch_next
    sq_fetch_en = q_stop || fetch_issue_i;
    if (q_stop) begin
      sq_fetch_d = sq_head_m;
    end else begin
      sq_fetch_d = (sq_fetch_q + IDX_W'(fetch_cnt_q)) & sq_mask;
    end
  end

  always_comb begin : fetch_count
    fetch_avail  = (sq_tail_m - sq_fetch_q) & sq_mask;
    fetch_inbuf  = (sq_fetch_q - sq_head_m) & sq_mask;
    fetch_to_end = (sq_mask - sq_fetch_q) + IDX_W'(1'b1);
    if (fetch_inbuf >= IDX_W'(PrefetchDepth)) begin
      fetch_room = '0;
    end else begin
      fetch_room = CNT_W'(PrefetchDepth) - CNT_W'(fetch_inbuf);
    end
    fetch_cnt_d = fetch_room;
    if (fetch_avail < IDX_W'(fetch_cnt_d)) begin
      fetch_cnt_d = CNT_W'(fetch_avail);
    end
    if (fetch_to_end < IDX_W'(fetch_cnt_d)) begin
      fetch_cnt_d = CNT_W'(fetch_to_end);
    end
    // The count read in the cycle after an issue would be stale: force one idle cycle.
    if (q_stop || drain_q || !glb_enable_i || fetch_issue_i) begin
      fetch_cnt_d = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch commands in flight and the drain of a flushed window. Returns of commands issued
  // before a flush arrive in command order and are dropped; no new command is issued until
  // they have all returned.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : drain_next
    cmd_out_d = cmd_out_q + 3'(fetch_issue_i) - 3'(fetch_done_i);
    drain_d   = (q_stop || drain_q) && (cmd_out_d != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch slots: slot index is a counter modulo PrefetchDepth that follows the ring order.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : slot_next
    slot_ready_d = slot_ready_q;
    land_slot_d  = land_slot_q;
    if (q_stop) begin
      slot_ready_d = '0;
      land_slot_d  = head_slot_q;
    end else begin
      if (disp_issue_i) begin
        slot_ready_d[head_slot_q] = 1'b0;
      end
      if (land_valid_i) begin
        slot_ready_d[land_slot_q] = 1'b1;
        land_slot_d               = land_slot_q + SLOT_W'(1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job window: jobs handed on and not completed, indexed by the low sq_index bits. The window
  // never holds more than job_lim jobs, so those bits are unique among pending jobs.
  // ---------------------------------------------------------------------------------------------
  logic job_old_adv;  // the oldest job of the window has completed

  always_comb begin : job_window
    job_old_adv = (job_cnt_q != '0) && !job_pend_q[job_old_q];
    job_pend_d  = job_pend_q;
    if (cpl_accept_i) begin
      job_pend_d[cpl_idx_i] = 1'b0;
    end
    if (disp_issue_i) begin
      job_pend_d[sq_head_m[JOB_W-1:0]] = 1'b1;
    end
    job_cnt_d  = job_cnt_q + JCNT_W'(disp_issue_i) - JCNT_W'(job_old_adv);
    job_old_en = job_old_adv || head_we;
    if (head_we) begin
      job_old_d = sq_head_wdata_i[JOB_W-1:0] & sq_mask[JOB_W-1:0];
    end else begin
      job_old_d = (job_old_q + JOB_W'(1'b1)) & sq_mask[JOB_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Halt and last error
  // ---------------------------------------------------------------------------------------------
  logic    cpl_err;  // accepted completion reports an error
  logic    done_err;  // completion record write failed
  status_e done_err_st;  // its QSTATUS.LAST_ERR code

  // A failed record write is reported with the record-write codes (ST_CPL_*; an uncorrectable
  // write-buffer beat keeps ST_ECC_WRBUF), programming guide, "Failed completion record".
  always_comb begin : done_err_map
    unique case (cplw_done_status_i)
      ST_WR_SLVERR:  done_err_st = ST_CPL_SLVERR;
      ST_WR_DECERR:  done_err_st = ST_CPL_DECERR;
      ST_WR_TIMEOUT: done_err_st = ST_CPL_TIMEOUT;
      default:       done_err_st = cplw_done_status_i;
    endcase
  end

  // A job's error halts the queue under HALT_ON_ERR; a failed record write halts it whatever
  // HALT_ON_ERR says, since software must account for the lost record before it goes on.
  always_comb begin : halt_next
    cpl_err  = cpl_accept_i && (cpl_status_i != ST_OK);
    done_err = cplw_done_i && (cplw_done_status_i != ST_OK);
    halted_d = halted_q;
    if (cmd_i.restart) begin
      halted_d = 1'b0;
    end
    if ((cpl_err || err_strobe_i) && cfg_i.halt_on_err) begin
      halted_d = 1'b1;
    end
    if (done_err) begin
      halted_d = 1'b1;
    end
    last_err_en = cpl_err || done_err;
    last_err_d  = done_err ? done_err_st : cpl_status_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Register blocks
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : sq_regs
    if (!rst_ni) begin
      sq_head_q   <= '0;
      sq_fetch_q  <= '0;
      fetch_cnt_q <= '0;
      cmd_out_q   <= '0;
      drain_q     <= 1'b0;
      head_slot_q <= '0;
    end else begin
      if (sq_head_en) begin
        sq_head_q <= sq_head_d;
      end
      if (sq_fetch_en) begin
        sq_fetch_q <= sq_fetch_d;
      end
      fetch_cnt_q <= fetch_cnt_d;
      cmd_out_q   <= cmd_out_d;
      drain_q     <= drain_d;
      if (disp_issue_i) begin
        head_slot_q <= head_slot_q + SLOT_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
    if (!rst_ni) begin
      slot_ready_q <= '0;
      land_slot_q  <= '0;
    end else begin
      slot_ready_q <= slot_ready_d;
      land_slot_q  <= land_slot_d;
    end
  end

  // Error code of a slot: datapath register, written when its descriptor lands.
  always_ff @(posedge clk_i) begin : slot_sts_regs
    if (land_valid_i) begin
      slot_sts_q[land_slot_q] <= land_sts_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : job_regs
    if (!rst_ni) begin
      job_pend_q <= '0;
      job_irq_q  <= '0;
      job_old_q  <= '0;
      job_cnt_q  <= '0;
    end else begin
      job_pend_q <= job_pend_d;
      if (disp_flag_we_i) begin
        job_irq_q[disp_flag_idx_i] <= disp_flag_irq_i;
      end
      if (job_old_en) begin
        job_old_q <= job_old_d;
      end
      job_cnt_q <= job_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion ring pointers. Both are kept inside the ring (the mask applies on every update),
  // so a SIZE change can never point a record outside the ring. A completion ring reset (SIZE
  // written while the queue is disabled and not busy) starts a new first pass: slot 0, phase 1.
  // cpl_accept_i and cplw_done_i cannot coincide with it: the queue is not busy.
  // ---------------------------------------------------------------------------------------------
  logic [IDX_W-1:0] cq_alloc_m;  // allocation pointer inside the ring
  logic [IDX_W-1:0] cq_alloc_inc;  // next slot after it
  logic [IDX_W-1:0] cq_alloc_d;
  logic             cq_alloc_en;
  logic [IDX_W-1:0] cq_tail_d;
  logic             cq_tail_en;
  logic             cq_phase_d;

  assign cq_alloc_m   = cq_alloc_q & cq_mask;
  assign cq_alloc_inc = (cq_alloc_m + IDX_W'(1'b1)) & cq_mask;

  always_comb begin : cq_next
    cq_alloc_en = cpl_accept_i || cq_reset;
    cq_tail_en  = cplw_done_i || cq_reset;
    cq_alloc_d  = cq_reset ? '0 : cq_alloc_inc;
    cq_tail_d   = cq_reset ? '0 : ((cq_tail_q + IDX_W'(1'b1)) & cq_mask);
    // The phase flips when the allocation pointer wraps to slot 0.
    cq_phase_d  = cq_reset ? 1'b1 : (cq_phase_q ^ (cq_alloc_inc == '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cq_regs
    if (!rst_ni) begin
      cq_alloc_q <= '0;
      cq_tail_q  <= '0;
      cq_phase_q <= 1'b1;
    end else begin
      if (cq_alloc_en) begin
        cq_alloc_q <= cq_alloc_d;
        cq_phase_q <= cq_phase_d;
      end
      if (cq_tail_en) begin
        cq_tail_q <= cq_tail_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion slot reservation. Each descriptor handed on reserves the slot after the last
  // reserved one, so slots written and not consumed plus slots reserved are
  // (cq_resv - CQ_HEAD) mod size, and nothing is handed on while that is size - 1. The flag is
  // registered: both candidates (no dispatch, one dispatch in this cycle) are computed from
  // registers in parallel and the dispatch selects one, so the arbiter sees a flop. CQ_HEAD
  // moves only forward (software consumes), so the cycle-old CQ_HEAD in the flag is safe.
  // A ring of one entry (CQ_LOG2 = 0) never has room: both candidates compare 0 with 0.
  // ---------------------------------------------------------------------------------------------
  logic [IDX_W-1:0] cq_resv_m;  // reservation pointer inside the ring
  logic [IDX_W-1:0] cq_resv_inc;  // the slot after it
  logic [IDX_W-1:0] cq_resv_inc2;  // the slot after that
  logic [IDX_W-1:0] cq_head_m;  // CQ_HEAD inside the ring
  logic [IDX_W-1:0] cq_resv_d;
  logic             cq_resv_en;
  logic             cq_noroom_d;

  assign cq_resv_m    = cq_resv_q & cq_mask;
  assign cq_resv_inc  = (cq_resv_m + IDX_W'(1)) & cq_mask;
  assign cq_resv_inc2 = (cq_resv_m + IDX_W'(2)) & cq_mask;
  assign cq_head_m    = cfg_i.cq_head & cq_mask;

  always_comb begin : cq_resv_next
    cq_resv_en  = disp_issue_i || cq_reset;
    cq_resv_d   = cq_reset ? '0 : cq_resv_inc;
    cq_noroom_d = disp_issue_i ? (cq_resv_inc2 == cq_head_m) : (cq_resv_inc == cq_head_m);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cq_resv_regs
    if (!rst_ni) begin
      cq_resv_q   <= '0;
      cq_noroom_q <= 1'b1;
    end else begin
      if (cq_resv_en) begin
        cq_resv_q <= cq_resv_d;
      end
      cq_noroom_q <= cq_noroom_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_regs
    if (!rst_ni) begin
      halted_q   <= 1'b0;
      last_err_q <= '0;
    end else begin
      halted_q <= halted_d;
      if (last_err_en) begin
        last_err_q <= last_err_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign fetch_cnt_o = fetch_cnt_q;
  assign fetch_idx_o = sq_fetch_q;
  assign fetch_ok_o = !q_stop && !drain_q && glb_enable_i;
  assign land_slot_o = land_slot_q;
  assign land_discard_o = q_stop || drain_q;
  // A FENCE head waits while a job of the queue is in flight, and the queue waits while the
  // dispatcher holds it, here rather than in the dispatcher's window of four jobs, which
  // their followers would fill. The window count falls one job per cycle behind the
  // completions, so a fenced head may wait a few cycles past its last earlier completion.
  assign disp_fence_wait = disp_head_fence_i && (job_cnt_q != '0);
  assign disp_req_o = slot_ready_q[head_slot_q] && !q_stop && (job_cnt_q < job_lim) &&
      !cq_noroom_q && !disp_fence_wait && !disp_hold_i;
  assign disp_idx_o = sq_head_m;
  assign more_o = !q_stop && glb_enable_i && !cq_noroom_q && (sq_tail_m != sq_head_m);
  assign disp_slot_o = head_slot_q;
  assign disp_sts_o = slot_sts_q[head_slot_q];
  assign cq_full_o = cq_alloc_inc == (cfg_i.cq_head & cq_mask);
  // QERR.CQ_NOROOM: an enabled queue that could hand nothing on for want of a completion slot
  // (a disabled queue hands nothing on anyway, so the field reads its reset value 0).
  assign cq_noroom_o = cq_noroom_q && cfg_i.enable;
  assign cq_alloc_o = cq_alloc_m;
  assign cq_phase_o = cq_phase_q;
  assign job_irq_o = job_irq_q;

  // Both submission pointers are compared inside the present ring: right after a SIZE write
  // the stored pointers may lie outside it for a cycle (the fetch pointer follows SQ_HEAD one
  // cycle later), and that cycle is the one in which the completion ring reset is checked.
  assign q_busy = ((sq_fetch_q & sq_mask) != sq_head_m) || (cmd_out_q != '0) || (job_cnt_q != '0) ||
                  (cq_resv_m != (cq_tail_q & cq_mask)) || (slot_ready_q != '0);

  assign sts_o.sq_head = sq_head_q;
  assign sts_o.cq_tail = cq_tail_q;
  assign sts_o.halted = halted_q;
  assign sts_o.busy = q_busy;
  assign sts_o.last_err = last_err_q;
  assign idle_o = !q_busy;

  // Ring bases and the WRR weight are used by the fetch, dispatch and completion stages.
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.sq_base, cfg_i.cq_base, cfg_i.weight};

endmodule

`default_nettype wire
