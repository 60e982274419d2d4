// Queue manager per-queue checker, bound to every hce_qmgr_queue.
//
// Function: the state of one ring pair: the doorbell (work submitted, prefetch room and the
// queue allowed to fetch give a fetch count on the next cycle), prefetch slot occupancy (ready
// slots never exceed the descriptors fetched and not handed on, nor PrefetchDepth), fetch
// commands in flight, the job window (count within its limit, pending jobs within the count),
// the completion slot reservation (nothing handed on without a slot to reserve, every
// completion on a reserved slot), the completion ring pointers inside the ring, a stopped
// queue neither fetching nor dispatching, and the accepted SQ_HEAD write and completion ring
// reset only while the queue is disabled. Input-only. Latency and handshakes: none.

`default_nettype none

module hce_qmgr_queue_chk #(
    parameter int unsigned PrefetchDepth = 4,
    parameter int unsigned JobWindow     = 16,
    parameter int unsigned CntW          = 3,   // fetch count bits
    parameter int unsigned JcntW         = 5    // job count bits
) (
    input wire logic clk_i,
    input wire logic rst_ni,
    input wire hce_csr_pkg::csr_queue_cfg_t cfg_i,
    input wire logic glb_enable_i,
    input wire logic q_stop_i,  // disabled or halted
    input wire logic drain_i,  // flushed returns owed
    input wire logic head_we_i,  // SQ_HEAD loaded
    input wire logic cq_reset_i,  // ring restarted
    input wire logic busy_i,  // QSTATUS.BUSY
    input wire logic [hce_pkg::RING_IDX_W-1:0] sq_head_m_i,  // SQ_HEAD in the ring
    input wire logic [hce_pkg::RING_IDX_W-1:0] sq_fetch_i,  // fetch pointer
    input wire logic [hce_pkg::RING_IDX_W-1:0] sq_mask_i,  // entries - 1
    input wire logic [hce_pkg::RING_IDX_W-1:0] cq_mask_i,  // entries - 1
    input wire logic [hce_pkg::RING_IDX_W-1:0] cq_alloc_i,  // allocation, in ring
    input wire logic fetch_ok_i,
    input wire logic [CntW-1:0] fetch_cnt_i,
    input wire logic fetch_issue_i,
    input wire logic fetch_done_i,
    input wire logic [2:0] cmd_out_i,  // commands in flight
    input wire logic land_valid_i,
    input wire logic [PrefetchDepth-1:0] slot_ready_i,
    input wire logic disp_req_i,
    input wire logic disp_issue_i,
    input wire logic [JobWindow-1:0] job_pend_i,
    input wire logic [JcntW-1:0] job_cnt_i,
    input wire logic [JcntW-1:0] job_lim_i,
    input wire logic cpl_accept_i,
    input wire logic cq_full_i,
    input wire logic [hce_pkg::RING_IDX_W-1:0] cq_resv_i,  // reservation pointer, in ring
    input wire logic cq_noroom_i  // no completion slot left to reserve
);

  import hce_pkg::*;

  // Armed at a clock edge inside the first reset: the simulator's random initial values can
  // give clock edges before it with rst_ni high and the state at random values.
  // The initial value is the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  logic [RING_IDX_W-1:0] sq_tail_m;  // doorbell inside the ring
  logic [RING_IDX_W-1:0] inbuf;  // fetched or in flight, not handed on
  logic [RING_IDX_W-1:0] avail;  // submitted, not fetched

  assign sq_tail_m = cfg_i.sq_tail & sq_mask_i;
  assign inbuf     = (sq_fetch_i - sq_head_m_i) & sq_mask_i;
  assign avail     = (sq_tail_m - sq_fetch_i) & sq_mask_i;

  // ---------------------------------------------------------------------------------------------
  // Doorbell: submitted work with prefetch room gives a fetch count on the next cycle
  // ---------------------------------------------------------------------------------------------
  a_doorbell_fetch :
  assert property (@(posedge clk_i) disable iff (chk_off)
    fetch_ok_i && (avail != '0) && (32'(inbuf) < PrefetchDepth) && !fetch_issue_i
    |=> fetch_cnt_i != '0)
  else $error("doorbell with prefetch room gave no fetch count");
  a_fetch_cnt_bound :
  assert property (@(posedge clk_i) disable iff (chk_off)
    fetch_ok_i && (fetch_cnt_i != '0) |-> (32'(fetch_cnt_i) <= PrefetchDepth - 32'(inbuf)) &&
                                          (RING_IDX_W'(fetch_cnt_i) <= avail))
  else $error("fetch count beyond the prefetch room or the submitted descriptors");
  a_fetch_ok :
  assert property (@(posedge clk_i) disable iff (chk_off)
    fetch_ok_i == (!q_stop_i && !drain_i && glb_enable_i))
  else $error("fetch allowed while stopped, draining or globally disabled");

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer occupancy and fetch commands in flight
  // ---------------------------------------------------------------------------------------------
  a_slots_in_window :
  assert property (@(posedge clk_i) disable iff (chk_off) !q_stop_i |-> $countones(
      slot_ready_i
  ) <= int'(inbuf))
  else $error("more ready prefetch slots than descriptors fetched and not handed on");
  a_slots_cleared :
  assert property (@(posedge clk_i) disable iff (chk_off) q_stop_i |=> slot_ready_i == '0)
  else $error("prefetch slots not dropped while the queue is stopped");
  a_cmd_out_bound :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(cmd_out_i) <= PrefetchDepth)
  else $error("more fetch commands in flight than prefetch slots");
  a_done_owed :
  assert property (@(posedge clk_i) disable iff (chk_off)
    fetch_done_i |-> (cmd_out_i != '0) || fetch_issue_i)
  else $error("fetch command returned that was never issued");
  a_land_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) land_valid_i |-> cmd_out_i != '0)
  else $error("descriptor landed without a command in flight");
  a_land_not_stopped :
  assert property (@(posedge clk_i) disable iff (chk_off) land_valid_i |-> !q_stop_i && !drain_i)
  else $error("descriptor landed for a stopped or draining queue");

  // ---------------------------------------------------------------------------------------------
  // Dispatch and the job window
  // ---------------------------------------------------------------------------------------------
  a_stop_no_fetch :
  assert property (@(posedge clk_i) disable iff (chk_off)
    q_stop_i |-> !fetch_issue_i && !disp_req_i && !disp_issue_i)
  else $error("stopped queue fetched or dispatched");
  a_disp_in_window :
  assert property (@(posedge clk_i) disable iff (chk_off) disp_issue_i |-> inbuf != '0)
  else $error("dispatch of a descriptor that was never fetched");
  a_window_bound :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (job_cnt_i <= job_lim_i) && (32'(job_cnt_i) <= JobWindow))
  else $error("job window over its limit");
  a_pending_in_window :
  assert property (@(posedge clk_i) disable iff (chk_off) $countones(job_pend_i) <= int'(job_cnt_i))
  else $error("more pending jobs than the window holds");
  a_accept_pending :
  assert property (@(posedge clk_i) disable iff (chk_off) cpl_accept_i |-> job_cnt_i != '0)
  else $error("completion for a queue with no job outstanding");
  // Completion slot reservation (programming guide, "Completion ring slots"): a descriptor is
  // handed on only while a slot can be reserved, and a completion always has a reserved slot
  // (the allocation pointer is behind the reservation pointer).
  a_disp_room :
  assert property (@(posedge clk_i) disable iff (chk_off) disp_issue_i |-> !cq_noroom_i)
  else $error("descriptor handed on with no completion slot to reserve");
  a_accept_reserved :
  assert property (@(posedge clk_i) disable iff (chk_off) cpl_accept_i |-> cq_alloc_i != cq_resv_i)
  else $error("completion took a slot that no job reserved");
  a_noroom_size1 :
  assert property (@(posedge clk_i) disable iff (chk_off) cq_mask_i == '0 |-> !disp_issue_i)
  else $error("descriptor handed on by a queue whose completion ring has one entry");
  a_accept_not_full :
  assert property (@(posedge clk_i) disable iff (chk_off) cpl_accept_i |-> !cq_full_i)
  else $error("completion slot taken while the ring is full");

  // ---------------------------------------------------------------------------------------------
  // Ring pointers and software commands
  // ---------------------------------------------------------------------------------------------
  a_head_in_ring :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ((sq_head_m_i & ~sq_mask_i) == '0) && ((cq_alloc_i & ~cq_mask_i) == '0))
  else $error("ring pointer outside its ring");
  a_head_we_disabled :
  assert property (@(posedge clk_i) disable iff (chk_off)
    head_we_i |-> !cfg_i.enable && (job_cnt_i == '0))
  else $error("SQ_HEAD loaded while the queue is enabled or has jobs outstanding");
  a_cq_reset_idle :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cq_reset_i |-> !cfg_i.enable && !busy_i && !cpl_accept_i)
  else $error("completion ring restarted while the queue is enabled or busy");
  a_cq_reset_slot0 :
  assert property (@(posedge clk_i) disable iff (chk_off) cq_reset_i |=> cq_alloc_i == '0)
  else $error("completion ring restart did not return to slot 0");

  // Only the doorbell and the enable of the configuration are checked here.
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.sq_base, cfg_i.cq_base, cfg_i.sq_log2, cfg_i.cq_log2,
                        cfg_i.halt_on_err, cfg_i.weight, cfg_i.cq_head};


  // Cover points (collected with --coverage-user): every prefetch slot ready, the completion
  // ring full, the queue stopped (halted or disabled) with a job outstanding, an SQ_HEAD load
  // and a completion ring restart.
  c_prefetch_full :
  cover property (@(posedge clk_i) disable iff (chk_off) slot_ready_i == '1);
  c_cq_full :
  cover property (@(posedge clk_i) disable iff (chk_off) cq_full_i);
  c_cq_noroom_busy :
  cover property (@(posedge clk_i) disable iff (chk_off) cq_noroom_i && cfg_i.enable && busy_i);
  c_stopped_busy :
  cover property (@(posedge clk_i) disable iff (chk_off) q_stop_i && busy_i);
  c_head_load :
  cover property (@(posedge clk_i) disable iff (chk_off) head_we_i);
  c_cq_restart :
  cover property (@(posedge clk_i) disable iff (chk_off) cq_reset_i);

endmodule

`default_nettype wire
