// Abacus-HCE queue manager: completion path.
//
// Function: takes completions from the dispatcher (in any order, across and within queues),
// assigns each the next slot of its queue's completion ring, builds the 16-byte record
// (tag, opcode, status, phase, queue, sq_index, out_bytes, detail) and hands it with the slot
// address to the completion writer. Records leave in the order completions arrive. A FIFO of
// records awaiting their write keeps the queue and the interrupt decision; when the writer
// reports a record written, the queue's CQ_TAIL advances and its interrupt bits are set. A
// record whose write failed also gives one failure report (queue, completion slot, sq_index)
// for QERR, CPL_FAIL_IDX and the error log.
// Every job reserved its slot when it was handed on (hce_qmgr_queue), so a completion never
// waits for software to consume records: a full completion ring stops only its own queue.
// Latency: cpl_valid_i to cplw_valid_o 2 cycles (input slice, then the slot stage with the
// slot address computed per queue from registers, into the output register).
// Handshakes: cpl and cplw valid/ready (valid held until ready); cpl_ready_o is low while the
// key store's acceptance crossing has no room (key_acc_ready_i); the writer's done is always
// accepted.

`default_nettype none

module hce_qmgr_cpl #(
    parameter int unsigned NumQueues = 8,  // queues, 1 to 8
    parameter int unsigned JobWindow = 16,  // size of each queue's FLAG_IRQ table
    // Derived
    localparam int unsigned JOB_W = $clog2(JobWindow)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Completions from the dispatcher
    input wire logic cpl_valid_i,  // valid
    output logic cpl_ready_o,  // accepted
    input wire hce_pkg::job_id_t cpl_id_i,  // queue, idx
    input wire hce_pkg::status_e cpl_status_i,  // job status
    input wire logic [31:0] cpl_out_bytes_i,  // bytes out
    input wire logic [15:0] cpl_tag_i,  // tag
    input wire logic [7:0] cpl_opcode_i,  // opcode
    input wire logic [31:0] cpl_detail_i,  // detail
    // Key store: its crossing of accepted completions has room (a flop there that falls only
    // in the cycle after an acceptance)
    input wire logic key_acc_ready_i,  // a completion may be accepted
    // Per-queue completion ring state
    input wire logic [NumQueues-1:0] cq_phase_i,  // its phase
    input wire logic [NumQueues-1:0][hce_pkg::ADDR_W-1:0] cq_addr_i,  // next slot's address
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] cq_alloc_i,  // next slot's index
    input wire logic [NumQueues-1:0][JobWindow-1:0] job_irq_i,  // FLAG_IRQ
    output logic [NumQueues-1:0] cpl_accept_o,  // slot taken
    output logic [JOB_W-1:0] cpl_idx_o,  // sq_index
    output hce_pkg::status_e cpl_status_o,  // status
    // Completion writer: records
    output logic cplw_valid_o,  // valid
    input wire logic cplw_ready_i,  // accepted
    output logic [hce_pkg::ADDR_W-1:0] cplw_addr_o,  // slot addr
    output hce_pkg::cpl_t cplw_cpl_o,  // record
    output logic [hce_pkg::QUEUE_W-1:0] cplw_queue_o,  // queue
    // Completion writer: record written (in record order)
    input wire logic cplw_done_valid_i,  // valid
    output logic cplw_done_ready_o,  // always 1
    input wire logic [hce_pkg::QUEUE_W-1:0] cplw_done_queue_i,  // queue
    input wire hce_pkg::status_e cplw_done_status_i,  // write sts
    output logic [NumQueues-1:0] cplw_done_o,  // written
    output hce_pkg::status_e cplw_done_status_o,  // write sts
    // Interrupt events
    output logic [NumQueues-1:0] irq_cq_set_o,  // queue bit
    output logic irq_err_set_o,  // error bit
    // Failed record write (registered pulse, one cycle after the writer's done)
    output logic fail_valid_o,  // pulse
    output logic [hce_pkg::QUEUE_W-1:0] fail_queue_o,  // its queue
    output logic [hce_pkg::RING_IDX_W-1:0] fail_slot_o,  // its completion slot
    output logic [hce_pkg::RING_IDX_W-1:0] fail_index_o,  // its sq_index
    output hce_pkg::status_e fail_status_o,  // the write status
    // Error causes: a record written (its write answered OKAY) whose own status is not ST_OK,
    // and one with a key-use status
    output logic rec_sts_err_o,
    output logic rec_sts_key_o,
    // Status
    output logic idle_o  // empty
);

  import hce_pkg::*;

  localparam int unsigned QIDX_W = hce_pkg::clog2_min1(NumQueues);
  localparam int unsigned PendDepth = 8;  // records handed to the writer, done not yet seen

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_qmgr_cpl: NumQueues must be 1 to 8");
  end

  // Completion as received from the dispatcher.
  typedef struct packed {
    job_id_t     id;
    status_e     status;
    logic [31:0] out_bytes;
    logic [15:0] tag;
    logic [7:0]  opcode;
    logic [31:0] detail;
  } cpl_in_t;

  // Record awaiting its write: queue and interrupt decision.
  typedef struct packed {
    logic [RING_IDX_W-1:0] slot;   // completion slot
    logic [RING_IDX_W-1:0] index;  // sq_index
    logic                  irq;    // FLAG_IRQ or status != ST_OK
    logic                  err;    // status != ST_OK
    logic                  key;    // a key-use status (ERR_CAUSE.KEY_USE)
  } pend_t;

  // ---------------------------------------------------------------------------------------------
  // Input slice: registers valid, ready and payload towards the dispatcher
  // ---------------------------------------------------------------------------------------------
  cpl_in_t cpl_in;
  cpl_in_t s1_cpl;
  logic    s1_valid;
  logic    s1_ready;
  logic    cpl_in_valid;  // a completion offered and the key store has room for its acceptance
  logic    cpl_in_ready;  // the slice can take a completion

  // A completion is accepted only while the key store can take the acceptance, so that none
  // is lost in its crossing. key_acc_ready_i falls only after an acceptance, so the valid that
  // the slice sees stays high, once high, until the slice takes the completion.
  assign cpl_in_valid = cpl_valid_i && key_acc_ready_i;
  assign cpl_ready_o  = cpl_in_ready && key_acc_ready_i;

  always_comb begin : cpl_pack
    cpl_in.id        = cpl_id_i;
    cpl_in.status    = cpl_status_i;
    cpl_in.out_bytes = cpl_out_bytes_i;
    cpl_in.tag       = cpl_tag_i;
    cpl_in.opcode    = cpl_opcode_i;
    cpl_in.detail    = cpl_detail_i;
  end

  hce_reg_slice #(
      .Width($bits(cpl_in_t))
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_in_valid),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(s1_valid),
      .out_ready_i(s1_ready),
      .out_data_o (s1_cpl)
  );

  // ---------------------------------------------------------------------------------------------
  // Slot stage: the completion takes its queue's next ring slot (reserved at dispatch)
  // ---------------------------------------------------------------------------------------------
  logic                  s1_q_ok;  // queue index in range
  logic [    QIDX_W-1:0] s1_q;
  logic                  s1_phase;
  logic [    ADDR_W-1:0] s1_addr;
  logic [RING_IDX_W-1:0] s1_slot;
  logic                  s1_flag_irq;
  logic                  s1_err;
  logic                  s1_fire;  // record enters the output register
  logic                  out_free;  // output register empty or being emptied
  logic                  pend_wr_ready;

  assign s1_q_ok = 32'(s1_cpl.id.queue) < NumQueues;
  assign s1_q    = s1_cpl.id.queue[QIDX_W-1:0];
  assign s1_err  = s1_cpl.status != ST_OK;

  // The slot address of every queue, cq_base + 16 * cq_alloc, comes from registers
  // (hce_qmgr_ring_addr): the queue select only picks a finished address.
  always_comb begin : slot_sel
    s1_phase    = 1'b0;
    s1_addr     = '0;
    s1_slot     = '0;
    s1_flag_irq = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (s1_q == QIDX_W'(q)) begin
        s1_phase    = cq_phase_i[q];
        s1_addr     = cq_addr_i[q];
        s1_slot     = cq_alloc_i[q];
        s1_flag_irq = job_irq_i[q][s1_cpl.id.sq_index[JOB_W-1:0]];
      end
    end
  end

  // A completion naming a queue that does not exist is dropped (the checker flags it).
  assign s1_fire  = s1_valid && s1_q_ok && out_free && pend_wr_ready;
  assign s1_ready = s1_fire || (s1_valid && !s1_q_ok);

  always_comb begin : accept_out
    cpl_accept_o = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (s1_q == QIDX_W'(q)) begin
        cpl_accept_o[q] = s1_fire;
      end
    end
  end

  assign cpl_idx_o    = s1_cpl.id.sq_index[JOB_W-1:0];
  assign cpl_status_o = s1_cpl.status;

  // ---------------------------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------------------------
  logic               out_valid_q;
  logic [ ADDR_W-1:0] out_addr_q;
  cpl_t               out_rec_q;
  logic [QUEUE_W-1:0] out_queue_q;
  cpl_t               s1_rec;

  always_comb begin : rec_build
    s1_rec.detail    = s1_cpl.detail;
    s1_rec.out_bytes = s1_cpl.out_bytes;
    s1_rec.sq_index  = s1_cpl.id.sq_index;
    s1_rec.queue     = 8'(s1_cpl.id.queue);
    s1_rec.phase     = {7'd0, s1_phase};
    s1_rec.status    = s1_cpl.status;
    s1_rec.opcode    = s1_cpl.opcode;
    s1_rec.tag       = s1_cpl.tag;
  end

  assign out_free = !out_valid_q || cplw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_ctrl_regs
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      if (s1_fire) begin
        out_valid_q <= 1'b1;
      end else if (cplw_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : out_data_regs
    if (s1_fire) begin
      out_addr_q  <= s1_addr;
      out_rec_q   <= s1_rec;
      out_queue_q <= s1_cpl.id.queue;
    end
  end

  assign cplw_valid_o = out_valid_q;
  assign cplw_addr_o  = out_addr_q;
  assign cplw_cpl_o   = out_rec_q;
  assign cplw_queue_o = out_queue_q;

  // ---------------------------------------------------------------------------------------------
  // Records awaiting their write, and the write reports
  // ---------------------------------------------------------------------------------------------
  pend_t pend_in;
  pend_t pend_out;
  logic  pend_rd_valid;

  assign pend_in.slot = s1_slot;
  assign pend_in.index = s1_cpl.id.sq_index;
  assign pend_in.irq = s1_flag_irq || s1_err;
  assign pend_in.err = s1_err;
  assign pend_in.key   = (s1_cpl.status == ST_KEY_POLICY) ||
                         (s1_cpl.status == ST_KEY_ZEROIZED) || (s1_cpl.status == ST_ECC_KEY);

  hce_fifo_sync #(
      .Width($bits(pend_t)),
      .Depth(PendDepth)
  ) u_pend_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(s1_fire),
      .wr_ready_o(pend_wr_ready),
      .wr_data_i (pend_in),
      .rd_valid_o(pend_rd_valid),
      .rd_ready_i(cplw_done_valid_i),
      .rd_data_o (pend_out),
      // the FIFO is used through its ready output only
      .level_o   ()
  );

  assign cplw_done_ready_o  = 1'b1;
  assign cplw_done_status_o = cplw_done_status_i;

  always_comb begin : done_out
    cplw_done_o  = '0;
    irq_cq_set_o = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (cplw_done_queue_i == QUEUE_W'(q)) begin
        cplw_done_o[q]  = cplw_done_valid_i;
        irq_cq_set_o[q] = cplw_done_valid_i && (pend_out.irq || (cplw_done_status_i != ST_OK));
      end
    end
    irq_err_set_o = cplw_done_valid_i && (pend_out.err || (cplw_done_status_i != ST_OK));
  end

  // The failure report names the record by its slot and sq_index, kept with it since the slot
  // stage; the write status is the writer's.
  always_ff @(posedge clk_i or negedge rst_ni) begin : fail_valid_reg
    if (!rst_ni) begin
      fail_valid_o <= 1'b0;
    end else begin
      fail_valid_o <= cplw_done_valid_i && (cplw_done_status_i != ST_OK);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fail_data_regs
    if (!rst_ni) begin
      fail_queue_o  <= '0;
      fail_slot_o   <= '0;
      fail_index_o  <= '0;
      fail_status_o <= ST_OK;
    end else if (cplw_done_valid_i && (cplw_done_status_i != ST_OK)) begin
      fail_queue_o  <= cplw_done_queue_i;
      fail_slot_o   <= pend_out.slot;
      fail_index_o  <= pend_out.index;
      fail_status_o <= cplw_done_status_i;
    end
  end
  assign rec_sts_err_o = cplw_done_valid_i && (cplw_done_status_i == ST_OK) && pend_out.err;
  assign rec_sts_key_o = cplw_done_valid_i && (cplw_done_status_i == ST_OK) && pend_out.key;

  assign idle_o = !s1_valid && !out_valid_q && !pend_rd_valid;

endmodule

`default_nettype wire
