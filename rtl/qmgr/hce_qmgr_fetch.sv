// Abacus-HCE queue manager: descriptor prefetch engine.
//
// Function: picks, by round robin, a queue whose fetch count is not zero and issues one read
// command to the read DMA (client 0) for its next 1 to PrefetchDepth descriptors, contiguous
// in the ring (64 bytes each, 64-byte aligned). A tracking FIFO remembers the queue of every
// command; the returned stream (command order, packed, DataWidth per
// beat) is written beat by beat into the prefetch buffer banks at the queue's next landing
// slot. Poisoned beats mark their descriptor with a read error code. Returns for a queue that
// was flushed (halted or disabled) are dropped.
// Latency: fetch count to command valid 1 cycle (arbitration and the selection of the queue's
// fetch address, computed per queue from registers by hce_qmgr_ring_addr, into the command
// register); last beat of
// a descriptor to land_valid_o 0 cycles (the buffer write takes place at that edge).
// Handshakes: rdma_cmd valid/ready (held until ready); the stream is always accepted.

`default_nettype none

module hce_qmgr_fetch #(
    parameter int unsigned NumQueues = 8,  // queues, 1 to 8
    parameter int unsigned DataWidth = 128,  // read DMA stream bits, 64 or 128
    parameter int unsigned PrefetchDepth = 4,  // descriptors per queue in flight or buffered
    // Derived
    localparam int unsigned QIDX_W = hce_pkg::clog2_min1(NumQueues),
    localparam int unsigned CNT_W = $clog2(PrefetchDepth + 1),
    localparam int unsigned SLOT_W = $clog2(PrefetchDepth),
    localparam int unsigned BANKS = hce_pkg::DESC_W / DataWidth,
    localparam int unsigned BUF_AW = $clog2(NumQueues * PrefetchDepth),
    localparam int unsigned KEEP_W = $clog2(DataWidth / 8 + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Per-queue fetch state
    input wire logic [NumQueues-1:0][CNT_W-1:0] fetch_cnt_i,  // 0 = none
    input wire logic [NumQueues-1:0] fetch_ok_i,  // may issue
    input wire logic [NumQueues-1:0][hce_pkg::ADDR_W-1:0] fetch_addr_i,  // first address
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] fetch_idx_i,  // first ring index
    output logic [NumQueues-1:0] fetch_issue_o,  // one-hot
    output logic [NumQueues-1:0] fetch_done_o,  // cmd returned
    input wire logic [NumQueues-1:0][SLOT_W-1:0] land_slot_i,  // next slot
    input wire logic [NumQueues-1:0] land_discard_i,  // drop returns
    output logic [NumQueues-1:0] land_valid_o,  // slot filled
    output hce_pkg::qm_land_e land_sts_o,  // error code
    // Prefetch buffer write port (one bank per beat of a descriptor)
    output logic [BANKS-1:0] buf_wr_en_o,  // bank write
    output logic [BUF_AW-1:0] buf_wr_addr_o,  // queue, slot
    output logic [DataWidth-1:0] buf_wr_data_o,  // beat
    // Read DMA client 0: command
    output logic rdma_cmd_valid_o,  // command valid
    input wire logic rdma_cmd_ready_i,  // accepted
    output hce_pkg::rd_cmd_t rdma_cmd_o,  // descriptors
    // Read DMA client 0: packed stream
    input wire logic rdma_valid_i,  // beat valid
    output logic rdma_ready_o,  // always 1
    input wire logic [DataWidth-1:0] rdma_data_i,  // beat data
    // The byte count is implied by the command (whole 64-byte descriptors from a 64-byte
    // aligned address); the bound checker compares it and last with the expected values.
    input wire logic [KEEP_W-1:0] rdma_keep_i,  // byte count
    input wire logic rdma_last_i,  // command end
    input wire logic rdma_poison_i,  // failed read
    input wire hce_pkg::status_e rdma_status_i,  // its cause
    // Status
    output logic idle_o  // nothing pending
);

  import hce_pkg::*;

  localparam int unsigned BEAT_W = hce_pkg::clog2_min1(BANKS);
  localparam int unsigned TRK_DEPTH = (NumQueues * PrefetchDepth < 2) ? 2 :
                                      NumQueues * PrefetchDepth;
  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);

  // Read error codes carried with a landed descriptor.

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_qmgr_fetch: NumQueues must be 1 to 8");
  end
  if (DataWidth != 64 && DataWidth != 128) begin : gen_dw_check
    $error("hce_qmgr_fetch: DataWidth must be 64 or 128");
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: round-robin choice of a queue to fetch for
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] arb_req;  // queue has descriptors to fetch
  logic [NumQueues-1:0] arb_gnt;  // one-hot grant
  logic [   QIDX_W-1:0] arb_gnt_idx;  // its index
  logic                 arb_gnt_valid;
  logic                 f1_fire;  // command formed this cycle
  logic                 trk_wr_ready;
  logic                 cmd_free;  // command register empty or being emptied

  always_comb begin : fetch_req
    for (int unsigned q = 0; q < NumQueues; q++) begin
      arb_req[q] = (fetch_cnt_i[q] != '0) && fetch_ok_i[q];
    end
  end

  hce_arb_rr #(
      .N(NumQueues)
  ) u_fetch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .ack_i      (f1_fire),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign f1_fire       = arb_gnt_valid && cmd_free && trk_wr_ready;
  assign fetch_issue_o = f1_fire ? arb_gnt : '0;

  // Selected queue's fields, as AND-OR multiplexers on the one-hot grant.
  logic [     CNT_W-1:0] f1_cnt;
  logic [    ADDR_W-1:0] f1_addr;
  logic [RING_IDX_W-1:0] f1_idx;

  always_comb begin : fetch_sel
    f1_cnt  = '0;
    f1_addr = '0;
    f1_idx  = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (arb_gnt[q]) begin
        f1_cnt  = f1_cnt | fetch_cnt_i[q];
        f1_addr = f1_addr | fetch_addr_i[q];
        f1_idx  = f1_idx | fetch_idx_i[q];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: the command register
  // ---------------------------------------------------------------------------------------------
  logic    cmd_valid_q;
  rd_cmd_t cmd_q;
  rd_cmd_t cmd_d;

  assign cmd_free = !cmd_valid_q || rdma_cmd_ready_i;

  always_comb begin : cmd_build
    cmd_d              = '0;
    cmd_d.addr         = f1_addr;
    cmd_d.len          = LEN_W'(f1_cnt) << DESC_SHIFT;
    cmd_d.client       = 4'd0;
    cmd_d.last         = 1'b1;
    // The job of the read DMA's error events: the queue and its first descriptor.
    cmd_d.job_valid    = 1'b1;
    cmd_d.job.queue    = QUEUE_W'(arb_gnt_idx);
    cmd_d.job.sq_index = f1_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cmd_ctrl_regs
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      if (f1_fire) begin
        cmd_valid_q <= 1'b1;
      end else if (rdma_cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : cmd_data_regs
    if (f1_fire) begin
      cmd_q <= cmd_d;
    end
  end

  assign rdma_cmd_valid_o = cmd_valid_q;
  assign rdma_cmd_o       = cmd_q;

  // ---------------------------------------------------------------------------------------------
  // Tracking FIFO: queue of every command, in command order
  // ---------------------------------------------------------------------------------------------
  logic              trk_rd_valid;
  logic              trk_rd_ready;
  logic [QIDX_W-1:0] trk_q;

  hce_fifo_sync #(
      .Width(QIDX_W),
      .Depth(TRK_DEPTH)
  ) u_trk_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(f1_fire),
      .wr_ready_o(trk_wr_ready),
      .wr_data_i (arb_gnt_idx),
      .rd_valid_o(trk_rd_valid),
      .rd_ready_i(trk_rd_ready),
      .rd_data_o (trk_q),
      // the FIFO is used through its ready output only
      .level_o   ()
  );

  // ---------------------------------------------------------------------------------------------
  // Landing: beat and descriptor counters of the command at the head of the tracking FIFO
  // ---------------------------------------------------------------------------------------------
  logic     [BEAT_W-1:0] beat_cnt_q;  // beat inside the descriptor
  qm_land_e              desc_err_q;  // first error code of the descriptor so far
  logic                  beat_take;  // a beat is accepted
  logic                  desc_end;  // last beat of a descriptor
  logic                  cmd_end;  // last beat of the command
  qm_land_e              beat_err;  // error code of this beat
  qm_land_e              desc_err;  // error code of the descriptor including this beat
  logic                  land_drop;  // the command's queue was flushed
  logic     [SLOT_W-1:0] land_slot;  // the command's queue's landing slot

  assign beat_take    = rdma_valid_i;
  assign rdma_ready_o = 1'b1;
  assign desc_end     = (beat_cnt_q == BEAT_W'(BANKS - 1));
  assign cmd_end      = desc_end && rdma_last_i;
  assign trk_rd_ready = beat_take && cmd_end;

  always_comb begin : beat_error
    beat_err = QM_LAND_OK;
    if (rdma_poison_i) begin
      if (rdma_status_i == ST_RD_SLVERR) begin
        beat_err = QM_LAND_SLVERR;
      end else if (rdma_status_i == ST_RD_DECERR) begin
        beat_err = QM_LAND_DECERR;
      end else if (rdma_status_i == ST_RD_TIMEOUT) begin
        beat_err = QM_LAND_TIMEOUT;
      end else begin
        beat_err = QM_LAND_ECC;
      end
    end
    desc_err = (desc_err_q != QM_LAND_OK) ? desc_err_q : beat_err;
  end

  always_comb begin : land_sel
    land_drop = 1'b0;
    land_slot = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (trk_q == QIDX_W'(q)) begin
        land_drop = land_discard_i[q];
        land_slot = land_slot_i[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : land_regs
    if (!rst_ni) begin
      beat_cnt_q <= '0;
      desc_err_q <= QM_LAND_OK;
    end else if (beat_take) begin
      if (desc_end) begin
        beat_cnt_q <= '0;
        desc_err_q <= QM_LAND_OK;
      end else begin
        beat_cnt_q <= beat_cnt_q + BEAT_W'(1'b1);
        desc_err_q <= desc_err;
      end
    end
  end

  always_comb begin : land_out
    buf_wr_en_o = '0;
    if (beat_take && !land_drop) begin
      buf_wr_en_o[beat_cnt_q] = 1'b1;
    end
    land_valid_o = '0;
    fetch_done_o = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (trk_q == QIDX_W'(q)) begin
        land_valid_o[q] = beat_take && desc_end && !land_drop;
        fetch_done_o[q] = beat_take && cmd_end;
      end
    end
  end

  assign buf_wr_addr_o = (BUF_AW'(trk_q) << SLOT_W) | BUF_AW'(land_slot);
  assign buf_wr_data_o = rdma_data_i;
  assign land_sts_o    = desc_err;
  assign idle_o        = !cmd_valid_q && !trk_rd_valid;

  // The byte count of each beat is implied by the command (see the port).
  logic unused_keep;

  assign unused_keep = ^rdma_keep_i;

endmodule

`default_nettype wire
