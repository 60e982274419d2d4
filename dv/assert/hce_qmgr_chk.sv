// Queue manager checker, bound to hce_qmgr.
//
// Function: valid/ready rules on every handshake of hce_qmgr (through hce_hs_chk), queue index
// range and one-hot rules on the per-queue event vectors and both arbiters' grants, ring
// pointer invariants (the fetch pointer never passes SQ_TAIL, at most PrefetchDepth descriptors
// fetched and not handed on, a completion slot is never taken while the ring is full, CQ_TAIL
// never passes the allocated slots), the read DMA stream shape, the job FIFO occupancy and the
// prefetch banks read together, the order of the completion writer's reports, the interrupt
// outputs, and the halt on the dispatcher's error strobe.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_qmgr_chk #(
    parameter int unsigned NumQueues     = 8,
    parameter int unsigned DataWidth     = 128,
    parameter int unsigned PrefetchDepth = 4,
    parameter int unsigned PrefetchReads = 1,    // buffer reads per descriptor
    parameter int unsigned KeepW         = 5
) (
    input wire logic clk_i,
    input wire logic rst_ni,
    // Queue configuration
    input wire hce_csr_pkg::csr_queue_cfg_t [NumQueues-1:0] cfg_i,
    input wire hce_csr_pkg::csr_queue_cmd_t [NumQueues-1:0] cmd_i,  // RESTART pulses
    input wire logic [NumQueues-1:0] err_strobe_i,  // the dispatcher's early error strobes
    // Read DMA client 0
    input wire logic rdma_cmd_valid_i,
    input wire logic rdma_cmd_ready_i,
    input wire hce_pkg::rd_cmd_t rdma_cmd_i,
    input wire logic rdma_valid_i,
    input wire logic rdma_ready_i,
    input wire logic [KeepW-1:0] rdma_keep_i,
    input wire logic rdma_last_i,
    input wire logic trk_valid_i,  // a command owed
    // Jobs
    input wire logic job_valid_i,
    input wire logic job_ready_i,
    input wire hce_pkg::job_t job_i,
    // Completions in
    input wire logic cpl_valid_i,
    input wire logic cpl_ready_i,
    input wire hce_pkg::job_id_t cpl_id_i,
    input wire hce_pkg::status_e cpl_status_i,
    // Completion writer
    input wire logic cplw_valid_i,
    input wire logic cplw_ready_i,
    input wire logic [hce_pkg::ADDR_W-1:0] cplw_addr_i,
    input wire hce_pkg::cpl_t cplw_cpl_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] cplw_queue_i,
    input wire logic cplw_done_valid_i,
    input wire logic cplw_done_ready_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] cplw_done_queue_i,
    // Per-queue state and events
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] fetch_idx_i,  // fetch pointer
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] head_idx_i,  // SQ_HEAD
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] cq_alloc_i,
    input wire hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] sts_i,
    input wire logic [NumQueues-1:0] fetch_ok_i,
    input wire logic [NumQueues-1:0][$clog2(PrefetchDepth+1)-1:0] fetch_cnt_i,  // per queue
    input wire logic [NumQueues-1:0] fetch_issue_i,
    input wire logic [NumQueues-1:0] fetch_done_i,
    input wire logic [NumQueues-1:0] land_valid_i,
    input wire logic [NumQueues-1:0] disp_req_i,
    input wire logic [NumQueues-1:0] disp_issue_i,
    input wire logic [NumQueues-1:0] flag_we_i,
    input wire logic [NumQueues-1:0] cq_full_i,
    input wire logic [NumQueues-1:0] cpl_accept_i,
    input wire logic [NumQueues-1:0] cplw_done_i,
    // Internal handshakes
    input wire logic job_fifo_wr_i,
    input wire logic job_fifo_ready_i,
    input wire logic [2:0] job_occupancy_i,  // jobs in the buffer read pipeline and job FIFO
    input wire logic [hce_pkg::DESC_W/DataWidth/PrefetchReads-1:0] bank_rd_valid_i,  // RAMs
    input wire logic buf_rd_i,  // a dispatch read of the prefetch buffer (any of its reads)
    input wire logic [$clog2(NumQueues*PrefetchDepth)-1:0] buf_rd_slot_i,  // its slot
    input wire logic [hce_pkg::DESC_W/DataWidth-1:0] buf_wr_en_i,  // landing write, per beat
    input wire logic [$clog2(NumQueues*PrefetchDepth)-1:0] buf_wr_slot_i,  // its slot
    input wire logic pend_valid_i,  // record owed
    // Arbiters
    input wire logic [NumQueues-1:0] fetch_req_i,  // fetch round robin requests
    input wire logic [NumQueues-1:0] fetch_gnt_i,  // and grant
    input wire logic [NumQueues-1:0] disp_gnt_i,  // dispatch WRR grant (requests: disp_req_i)
    // Interrupts
    input wire logic [hce_csr_pkg::IRQ_W-1:0] irq_status_i,
    input wire logic [hce_csr_pkg::IRQ_W-1:0] irq_enable_i,
    input wire logic [NumQueues-1:0] irq_cq_i,
    input wire logic irq_err_i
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

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width($bits(rd_cmd_t))
  ) u_rdma_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(rdma_cmd_valid_i),
      .ready_i(rdma_cmd_ready_i),
      .data_i (rdma_cmd_i)
  );

  hce_hs_chk #(
      .Width($bits(job_t))
  ) u_job_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(job_valid_i),
      .ready_i(job_ready_i),
      .data_i (job_i)
  );

  hce_hs_chk #(
      .Width($bits(job_id_t) + $bits(status_e))
  ) u_cpl_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(cpl_valid_i),
      .ready_i(cpl_ready_i),
      .data_i ({cpl_id_i, cpl_status_i})
  );

  hce_hs_chk #(
      .Width(ADDR_W + CPL_W + QUEUE_W)
  ) u_cplw_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(cplw_valid_i),
      .ready_i(cplw_ready_i),
      .data_i ({cplw_addr_i, cplw_cpl_i, cplw_queue_i})
  );

  a_rdma_ready :
  assert property (@(posedge clk_i) disable iff (chk_off) rdma_ready_i)
  else $error("descriptor stream not always accepted");
  a_done_ready :
  assert property (@(posedge clk_i) disable iff (chk_off) cplw_done_ready_i)
  else $error("completion writer done not always accepted");

  // ---------------------------------------------------------------------------------------------
  // Queue index range and one-hot event vectors
  // ---------------------------------------------------------------------------------------------
  a_job_queue :
  assert property (@(posedge clk_i) disable iff (chk_off)
    job_valid_i |-> 32'(job_i.id.queue) < NumQueues)
  else $error("job names a queue that does not exist");
  a_cpl_queue :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cpl_valid_i |-> 32'(cpl_id_i.queue) < NumQueues)
  else $error("completion names a queue that does not exist");
  a_cplw_queue :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cplw_valid_i |-> 32'(cplw_queue_i) < NumQueues)
  else $error("record names a queue that does not exist");
  a_rec_queue :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cplw_valid_i |-> (cplw_cpl_i.queue == 8'(cplw_queue_i)) && (cplw_addr_i[3:0] == 4'd0))
  else $error("record queue field or slot alignment wrong");

  a_fetch_issue_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(fetch_issue_i))
  else $error("fetch issue not one-hot");
  a_fetch_done_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(fetch_done_i))
  else $error("fetch done not one-hot");
  a_land_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(land_valid_i))
  else $error("landing not one-hot");
  a_disp_issue_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(disp_issue_i))
  else $error("dispatch issue not one-hot");
  a_flag_we_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(flag_we_i))
  else $error("flag write not one-hot");
  a_accept_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(cpl_accept_i))
  else $error("completion accept not one-hot");
  a_done_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(cplw_done_i))
  else $error("record done not one-hot");

  // Arbiter grants: one-hot or zero, only to a requester, and a grant whenever one requests.
  a_fetch_gnt_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      fetch_gnt_i
  ) && ((fetch_gnt_i & ~fetch_req_i) == '0) && ((fetch_req_i != '0) == (fetch_gnt_i != '0)))
  else $error("fetch grant not one-hot, not requested, or missing");
  a_disp_gnt_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      disp_gnt_i
  ) && ((disp_gnt_i & ~disp_req_i) == '0) && ((disp_req_i != '0) == (disp_gnt_i != '0)))
  else $error("dispatch grant not one-hot, not requested, or missing");
  a_fetch_issue_gnt :
  assert property (@(posedge clk_i) disable iff (chk_off) (fetch_issue_i & ~fetch_gnt_i) == '0)
  else $error("fetch issued for a queue without the grant");
  a_disp_issue_gnt :
  assert property (@(posedge clk_i) disable iff (chk_off) (disp_issue_i & ~disp_gnt_i) == '0)
  else $error("dispatch issued for a queue without the grant");

  // ---------------------------------------------------------------------------------------------
  // Descriptor stream shape: full beats, and only while a command is owed
  // ---------------------------------------------------------------------------------------------
  a_stream_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) rdma_valid_i |-> trk_valid_i)
  else $error("descriptor beat without a command");
  a_stream_full :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rdma_valid_i |-> 32'(rdma_keep_i) == DataWidth / 8)
  else $error("descriptor beat not full");
  a_cmd_shape :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rdma_cmd_valid_i |-> (rdma_cmd_i.addr[5:0] == 6'd0) && (rdma_cmd_i.len != '0) &&
                         (rdma_cmd_i.len <= LEN_W'(64 * PrefetchDepth)) &&
                         (rdma_cmd_i.len[5:0] == 6'd0) && rdma_cmd_i.last &&
                         (rdma_cmd_i.client == 4'd0))
  else $error("descriptor fetch command malformed");

  // Descriptors per command: the stream's last flag ends exactly the issued count.
  logic [$clog2(64 * PrefetchDepth + 1)-1:0] cmd_len_fifo_q[16];
  logic [3:0] cmd_wp_q;
  logic [3:0] cmd_rp_q;
  logic [$clog2(64 * PrefetchDepth + 1)-1:0] beat_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : cmd_len_model
    if (!rst_ni) begin
      cmd_wp_q     <= '0;
      cmd_rp_q     <= '0;
      beat_bytes_q <= '0;
    end else begin
      if (rdma_cmd_valid_i && rdma_cmd_ready_i) begin
        cmd_len_fifo_q[cmd_wp_q] <= $bits(beat_bytes_q)'(rdma_cmd_i.len);
        cmd_wp_q                 <= cmd_wp_q + 4'd1;
      end
      if (rdma_valid_i) begin
        if (rdma_last_i) begin
          beat_bytes_q <= '0;
          cmd_rp_q     <= cmd_rp_q + 4'd1;
        end else begin
          beat_bytes_q <= beat_bytes_q + $bits(beat_bytes_q)'(DataWidth / 8);
        end
      end
    end
  end

  a_last_at_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
    rdma_valid_i |-> rdma_last_i == (32'(beat_bytes_q) + DataWidth / 8 ==
                                     32'(cmd_len_fifo_q[cmd_rp_q])))
  else $error("descriptor stream last does not match the command length");

  // ---------------------------------------------------------------------------------------------
  // Ring invariants per queue
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic [RING_IDX_W-1:0] sq_mask;
    logic [RING_IDX_W-1:0] cq_mask;
    logic [RING_IDX_W-1:0] inbuf;  // fetched or in flight, not handed on
    logic [RING_IDX_W-1:0] pending;  // submitted, not handed on
    logic [RING_IDX_W-1:0] rec_out;  // slots taken, record not yet written

    assign sq_mask = RING_IDX_W'((32'd1 << cfg_i[q].sq_log2) - 32'd1);
    assign cq_mask = RING_IDX_W'((32'd1 << cfg_i[q].cq_log2) - 32'd1);
    assign inbuf   = (fetch_idx_i[q] - head_idx_i[q]) & sq_mask;
    assign pending = ((cfg_i[q].sq_tail & sq_mask) - head_idx_i[q]) & sq_mask;
    assign rec_out = (cq_alloc_i[q] - sts_i[q].cq_tail) & cq_mask;

    // Checked while the queue may fetch: while stopped the fetch pointer follows SQ_HEAD.
    a_prefetch_depth :
    assert property (@(posedge clk_i) disable iff (chk_off)
      fetch_ok_i[q] |-> 32'(inbuf) <= PrefetchDepth)
    else $error("more than PrefetchDepth descriptors fetched");
    // Software moves SQ_TAIL forward only, so this holds for a compliant driver.
    a_head_not_past_tail :
    assert property (@(posedge clk_i) disable iff (chk_off) fetch_ok_i[q] |-> inbuf <= pending)
    else $error("fetch pointer passed SQ_TAIL");
    a_fetch_rule :
    assert property (@(posedge clk_i) disable iff (chk_off)
      fetch_issue_i[q] |-> (fetch_cnt_i[q] != '0) && fetch_ok_i[q])
    else $error("fetch issued without a fetch count");
    a_disp_rule :
    assert property (@(posedge clk_i) disable iff (chk_off) disp_issue_i[q] |-> disp_req_i[q])
    else $error("dispatch without a buffered head");
    a_cq_not_full :
    assert property (@(posedge clk_i) disable iff (chk_off) cpl_accept_i[q] |-> !cq_full_i[q])
    else $error("completion slot taken while full");
    a_cq_tail_order :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(rec_out) <= 8)
    else $error("CQ_TAIL passed the allocated slots");
    a_head_in_ring :
    assert property (@(posedge clk_i) disable iff (chk_off) (head_idx_i[q] & ~sq_mask) == '0)
    else $error("SQ_HEAD outside the ring");
    a_halted_no_fetch :
    assert property (@(posedge clk_i) disable iff (chk_off)
      sts_i[q].halted |-> !fetch_issue_i[q] && !disp_issue_i[q])
    else $error("halted queue fetched or dispatched");
  end

  // ---------------------------------------------------------------------------------------------
  // Internal handshakes and the order of the completion writer's reports
  // ---------------------------------------------------------------------------------------------
  a_job_fifo_room :
  assert property (@(posedge clk_i) disable iff (chk_off) job_fifo_wr_i |-> job_fifo_ready_i)
  else $error("job FIFO overflow");
  a_job_occupancy :
  assert property (@(posedge clk_i) disable iff (chk_off) job_occupancy_i <= 3'd2)
  else $error("more jobs in the buffer read pipeline and job FIFO than the FIFO holds");
  a_banks_together :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (bank_rd_valid_i == '0) || (bank_rd_valid_i == '1))
  else $error("prefetch buffer banks not read together");
  // A slot is written only when not being read: with several reads per descriptor the slot is
  // freed at the grant, before its last read, and no landing may reach it until that read.
  a_no_landing_on_read :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (buf_rd_i && (buf_wr_en_i != '0)) |-> (buf_wr_slot_i != buf_rd_slot_i))
  else $error("prefetch slot written while a dispatch reads it");
  a_disp_issue_to_fifo :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (disp_issue_i != '0) |-> ##(PrefetchReads + 1) job_fifo_wr_i)
  else $error("buffer read not delivered PrefetchReads + 1 cycles later");

  localparam logic [hce_csr_pkg::IRQ_W-1:0] IrqPresent = {
    1'b1, 8'(MAX_QUEUES'((1 << NumQueues) - 1))
  };

  // Interrupt outputs: registered from IRQ_STATUS and IRQ_ENABLE one cycle earlier.
  a_irq_out :
  assert property (@(posedge clk_i) disable iff (chk_off) ##1 ({irq_err_i, irq_cq_i} == $past(
      {
        irq_status_i[hce_csr_pkg::IRQ_ERR_BIT] & irq_enable_i[hce_csr_pkg::IRQ_ERR_BIT],
        irq_status_i[NumQueues-1:0] & irq_enable_i[NumQueues-1:0]
      }
  )))
  else $error("interrupt outputs do not follow IRQ_STATUS and IRQ_ENABLE");
  a_irq_absent :
  assert property (@(posedge clk_i) disable iff (chk_off) (irq_status_i & ~IrqPresent) == '0)
  else $error("IRQ_STATUS bit set for a queue that does not exist");
  a_done_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) cplw_done_valid_i |-> pend_valid_i)
  else $error("writer done without a record");

  logic [QUEUE_W-1:0] rec_q_fifo_q[16];
  logic [        3:0] rec_wp_q;
  logic [        3:0] rec_rp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rec_order_model
    if (!rst_ni) begin
      rec_wp_q <= '0;
      rec_rp_q <= '0;
    end else begin
      if (cplw_valid_i && cplw_ready_i) begin
        rec_q_fifo_q[rec_wp_q] <= cplw_queue_i;
        rec_wp_q               <= rec_wp_q + 4'd1;
      end
      if (cplw_done_valid_i) begin
        rec_rp_q <= rec_rp_q + 4'd1;
      end
    end
  end

  a_done_order :
  assert property (@(posedge clk_i) disable iff (chk_off)
    cplw_done_valid_i |-> (rec_wp_q != rec_rp_q) && (cplw_done_queue_i == rec_q_fifo_q[rec_rp_q]))
  else $error("writer done out of record order");

  // ---------------------------------------------------------------------------------------------
  // Halt or continue (programming guide): with HALT_ON_ERR, HALTED is set on the error strobe,
  // and no descriptor of the queue is handed on in or after the second cycle after it until
  // RESTART (a RESTART in the cycle of a new strobe leaves the queue halted).
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] halt_strobe_s1;  // a halting queue's strobe, one cycle ago
  logic [NumQueues-1:0] halt_strobe_s2;  // ... two cycles ago
  logic [NumQueues-1:0] halt_held_q;  // halted by a strobe, no RESTART since

  always_ff @(posedge clk_i) begin : halt_model
    for (int unsigned q = 0; q < NumQueues; q++) begin
      halt_strobe_s1[q] <= !chk_off && err_strobe_i[q] && cfg_i[q].halt_on_err;
      halt_strobe_s2[q] <= !chk_off && halt_strobe_s1[q];
      if (chk_off || cmd_i[q].restart) begin
        halt_held_q[q] <= 1'b0;
      end else if (halt_strobe_s2[q]) begin
        halt_held_q[q] <= 1'b1;
      end
    end
  end

  a_halt_strobe :
  assert property (@(posedge clk_i) disable iff (chk_off)
    ((halt_strobe_s2 | halt_held_q) & disp_issue_i) == '0)
  else $error("descriptor handed on two or more cycles after its queue's error strobe");

endmodule

`default_nettype wire
