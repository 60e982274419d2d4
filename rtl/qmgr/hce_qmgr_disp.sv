// Abacus-HCE queue manager: dispatch of buffered descriptors as jobs.
//
// Function: weighted round robin between the queues whose descriptor at SQ_HEAD is buffered
// and may go; the winner's slot is read from the SECDED prefetch buffer (BANKS / ReadsPerDesc
// RAMs one beat wide, read together ReadsPerDesc times, words 0 first) and the job
// (descriptor, queue, sq_index, status) is offered to the dispatcher through a two-entry
// output FIFO. The status is the descriptor read error of the slot if any, else ST_ECC_DESC on
// an uncorrectable buffer error, else ST_OK; with another status the descriptor, sent as read, is
// not to be used. The job's FLAG_IRQ is returned to its queue.
// Latency: grant to job_valid_o ReadsPerDesc + 1 cycles (the buffer reads; the FIFO falls
// through when empty). A read is issued only while the FIFO and the read pipeline together hold
// fewer than JobFifoDepth jobs, so the FIFO never overflows; jobs of one queue leave in SQ_HEAD
// order. Throughput: one job per ReadsPerDesc cycles (ReadsPerDesc = 1: 2 jobs per 3 cycles).
// Scrubbing: an hce_ras_scrub walks the slots that hold a landed descriptor; a visit reads the
// slot's words in cycles with no dispatch read, reports the slot once and writes a corrected
// slot back in cycles with no landing write, unless it was read out or landed again since.
// Handshakes: job valid/ready (valid held until ready, payload stable).

`default_nettype none

module hce_qmgr_disp #(
    parameter int unsigned NumQueues = 8,  // queues, 1 to 8
    parameter int unsigned DataWidth = 128,  // prefetch buffer bank width, 64 or 128
    parameter int unsigned PrefetchDepth = 4,  // buffer slots per queue
    parameter int unsigned JobWindow = 16,  // size of each queue's FLAG_IRQ table
    parameter int unsigned ReadsPerDesc = 1,  // buffer reads per descriptor: 1, 2, 4 or 8
    // Derived
    localparam int unsigned SLOT_W = $clog2(PrefetchDepth),
    localparam int unsigned JOB_W = $clog2(JobWindow),
    localparam int unsigned BANKS = hce_pkg::DESC_W / DataWidth,
    localparam int unsigned BUF_AW = $clog2(NumQueues * PrefetchDepth),
    localparam int unsigned CODE_W = DataWidth + hce_pkg::secded_check_bits(DataWidth)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Per-queue dispatch state
    input wire logic [NumQueues-1:0] disp_req_i,  // head ready
    input wire logic [NumQueues-1:0][hce_pkg::RING_IDX_W-1:0] disp_idx_i,  // SQ_HEAD
    input wire logic [NumQueues-1:0][SLOT_W-1:0] disp_slot_i,  // its slot
    input wire hce_pkg::qm_land_e [NumQueues-1:0] disp_sts_i,  // error code
    output logic [NumQueues-1:0] head_fence_o,  // FLAG_FENCE of the descriptor at SQ_HEAD
    input wire logic [NumQueues-1:0][7:0] weight_i,  // WRR weight
    output logic [NumQueues-1:0] disp_issue_o,  // head taken
    output logic [NumQueues-1:0] disp_flag_we_o,  // flags known
    output logic [JOB_W-1:0] disp_flag_idx_o,  // sq_index
    output logic disp_flag_irq_o,  // FLAG_IRQ
    // Prefetch buffer write port (from the fetch engine)
    input wire logic [BANKS-1:0] buf_wr_en_i,  // bank write
    input wire logic [BUF_AW-1:0] buf_wr_addr_i,  // queue, slot
    input wire logic [DataWidth-1:0] buf_wr_data_i,  // beat
    // RAS: prefetch buffer SECDED injection (every bank) and error event
    input wire logic ras_inj_wr_i,
    input wire logic [CODE_W-1:0] ras_inj_wmask_i,
    input wire logic ras_inj_rd_i,
    input wire logic [CODE_W-1:0] ras_inj_rmask_i,
    output logic ras_inj_done_o,  // pulse
    output logic ras_ev_valid_o,  // pulse
    output hce_pkg::ras_event_t ras_ev_o,  // event
    // RAS: background scrubbing of the buffer (SCRUB_CTRL levels in, SCRUB_STATUS pulses out)
    input wire logic scrub_en_i,  // SCRUB_CTRL.ENABLE[PREFETCH]
    input wire logic [15:0] scrub_intvl_i,  // SCRUB_CTRL.INTERVAL
    output logic scrub_pass_o,  // pulse: a pass over the buffer completed
    output logic scrub_fixed_o,  // pulse: a corrected word was written back
    // Jobs to the dispatcher
    output logic job_valid_o,  // job valid
    input wire logic job_ready_i,  // accepted
    output hce_pkg::job_t job_o,  // the job
    // Status
    output logic pipe_busy_o,  // a granted descriptor is read and not yet offered
    output logic idle_o  // empty
);

  import hce_pkg::*;

  localparam int unsigned QIDX_W = hce_pkg::clog2_min1(NumQueues);
  localparam int unsigned JobFifoDepth = 2;
  localparam int unsigned LVL_W = $clog2(JobFifoDepth + 1);
  localparam int unsigned JOB_BITS = $bits(job_t);
  localparam int unsigned NumSlots = NumQueues * PrefetchDepth;  // descriptor slots
  localparam int unsigned RAMS = BANKS / ReadsPerDesc;  // RAMs, each one beat wide
  localparam int unsigned RAMS_SHIFT = $clog2(RAMS);
  localparam int unsigned RD_SHIFT = $clog2(ReadsPerDesc);  // word bits of the RAM address
  localparam int unsigned KIDX_W = clog2_min1(ReadsPerDesc);  // word of a slot
  localparam int unsigned PAW = $clog2(NumSlots * ReadsPerDesc);  // RAM address
  localparam int unsigned BANK_IDX_W = clog2_min1(BANKS);  // beat of a descriptor
  // RAMs of 32 words or more fill an ASAP7 fakeregfile tile's words, which is then several times
  // smaller than the same bits in flops: they go to the macros under the flow's limit too.
  localparam int unsigned MacroMinWords = 32;
  localparam bit BufMacro = (NumSlots * ReadsPerDesc >= MacroMinWords);

  // Read error codes of a landed descriptor (as written by the fetch engine).

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_qmgr_disp: NumQueues must be 1 to 8");
  end
  if (DataWidth != 64 && DataWidth != 128) begin : gen_dw_check
    $error("hce_qmgr_disp: DataWidth must be 64 or 128");
  end
  if (!(ReadsPerDesc inside {1, 2, 4, 8}) || ReadsPerDesc > BANKS) begin : gen_rpd_check
    $error("hce_qmgr_disp: ReadsPerDesc must be 1, 2, 4 or 8 and at most the descriptor's beats");
  end

  // ---------------------------------------------------------------------------------------------
  // Weighted round robin and read issue
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] arb_gnt;  // one-hot grant
  logic [   QIDX_W-1:0] arb_gnt_idx;  // its index
  logic                 arb_gnt_valid;
  logic                 rd_fire;  // buffer read issued
  logic                 credit_ok;  // room for one more job downstream
  logic [    LVL_W-1:0] fifo_level;
  logic                 d1_valid_q;  // read pipeline stage 1
  logic                 d2_valid;  // read pipeline stage 2 (buffer data valid)
  logic                 seq_busy;  // later reads of a descriptor's read sequence
  logic [      LVL_W:0] occupancy;  // jobs in the read pipeline and the FIFO

  assign occupancy = (LVL_W + 1)'(fifo_level) + (LVL_W + 1)'(seq_busy) +
                     (LVL_W + 1)'(d1_valid_q) + (LVL_W + 1)'(d2_valid);
  assign credit_ok = occupancy < (LVL_W + 1)'(JobFifoDepth);

  // FLAG_FENCE of every buffered descriptor, in a flop per buffer slot written with the
  // descriptor's first beat (byte 2), and of each queue's head through its slot index: the
  // queue holds a fenced head while it has jobs in flight (hce_qmgr_queue), so that the
  // dispatcher's window never fills with a fenced job's waiting followers.
  localparam int unsigned FenceBit = 8 * 2 + FLAG_FENCE;  // FLAG_FENCE in the first beat

  logic [NumSlots-1:0] slot_fence_q;  // FLAG_FENCE of the descriptor in each buffer slot

  for (genvar i = 0; i < NumSlots; i++) begin : gen_fence
    always_ff @(posedge clk_i or negedge rst_ni) begin : fence_reg
      if (!rst_ni) begin
        slot_fence_q[i] <= 1'b0;
      end else if (buf_wr_en_i[0] && (buf_wr_addr_i == BUF_AW'(unsigned'(i)))) begin
        slot_fence_q[i] <= buf_wr_data_i[FenceBit];
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : gen_head_fence
    assign head_fence_o[q] = slot_fence_q[q*PrefetchDepth+32'(disp_slot_i[q])];
  end

  hce_arb_wrr #(
      .N      (NumQueues),
      .WeightW(8)
  ) u_wrr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (disp_req_i),
      .ack_i      (rd_fire),
      .weight_i   (weight_i),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign rd_fire      = arb_gnt_valid && credit_ok && !seq_busy;
  assign disp_issue_o = rd_fire ? arb_gnt : '0;

  // Granted queue's fields, as AND-OR multiplexers on the one-hot grant.
  logic     [RING_IDX_W-1:0] d0_idx;
  logic     [    SLOT_W-1:0] d0_slot;
  qm_land_e                  d0_sts;

  always_comb begin : disp_sel
    d0_idx  = '0;
    d0_slot = '0;
    d0_sts  = QM_LAND_OK;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (arb_gnt[q]) begin
        d0_idx  = d0_idx | disp_idx_i[q];
        d0_slot = d0_slot | disp_slot_i[q];
        d0_sts  = qm_land_e'(d0_sts | disp_sts_i[q]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer: RAMS SECDED RAMs; descriptor beat b in RAM b mod RAMS, word
  // slot x ReadsPerDesc + b / RAMS, so a descriptor is ReadsPerDesc reads of every RAM
  // ---------------------------------------------------------------------------------------------
  logic     [       PAW-1:0]                rd_addr;
  // Every RAM is read together: RAM 0's valid stands for all (the checker compares them).
  logic     [      RAMS-1:0]                bank_rd_valid;
  logic     [      RAMS-1:0][DataWidth-1:0] bank_rd_data;
  logic     [      RAMS-1:0]                bank_corr;
  logic     [      RAMS-1:0]                bank_uncorr;
  logic     [      RAMS-1:0]                ram_wr_en;

  // Read sequence: the grant reads word 0 of the slot; words 1 to ReadsPerDesc - 1 follow in
  // the next cycles, with the slot and the job's fields held in the sequence registers (the
  // queue has moved SQ_HEAD on at the grant). The last read of a sequence carries the job down
  // the read pipeline. ReadsPerDesc = 1: the grant's read is the last one.
  logic                                     rd_main;  // a read of a dispatch sequence
  logic                                     rd_last;  // its last read
  logic     [    BUF_AW-1:0]                rd_slot;  // slot of the dispatch read
  logic     [    KIDX_W-1:0]                rd_word;  // word of the slot
  logic     [    QIDX_W-1:0]                rd_q;  // fields of the job of the last read
  logic     [RING_IDX_W-1:0]                rd_idx;
  qm_land_e                                 rd_sts;

  if (ReadsPerDesc == 1) begin : gen_one_read
    assign seq_busy = 1'b0;
    assign rd_slot  = (BUF_AW'(arb_gnt_idx) << SLOT_W) | BUF_AW'(d0_slot);
    assign rd_word  = '0;
    assign rd_last  = rd_fire;
    assign rd_q     = arb_gnt_idx;
    assign rd_idx   = d0_idx;
    assign rd_sts   = d0_sts;
  end else begin : gen_seq_reads
    logic                      seq_busy_q;
    logic     [    KIDX_W-1:0] seq_word_q;  // word of the slot read in this cycle
    logic     [    BUF_AW-1:0] seq_slot_q;  // slot of the sequence
    logic     [    QIDX_W-1:0] seq_q_q;  // and its job's queue, index and read error code
    logic     [RING_IDX_W-1:0] seq_idx_q;
    qm_land_e                  seq_sts_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : seq_ctrl_regs
      if (!rst_ni) begin
        seq_busy_q <= 1'b0;
        seq_word_q <= '0;
      end else if (rd_fire) begin
        seq_busy_q <= 1'b1;
        seq_word_q <= KIDX_W'(1);
      end else if (seq_busy_q) begin
        seq_busy_q <= (seq_word_q != KIDX_W'(ReadsPerDesc - 1));
        seq_word_q <= seq_word_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin : seq_data_regs
      if (rd_fire) begin
        seq_slot_q <= (BUF_AW'(arb_gnt_idx) << SLOT_W) | BUF_AW'(d0_slot);
        seq_q_q    <= arb_gnt_idx;
        seq_idx_q  <= d0_idx;
        seq_sts_q  <= d0_sts;
      end
    end

    assign seq_busy = seq_busy_q;
    assign rd_slot  = seq_busy ? seq_slot_q : (BUF_AW'(arb_gnt_idx) << SLOT_W) | BUF_AW'(d0_slot);
    assign rd_word  = seq_busy ? seq_word_q : '0;
    assign rd_last  = seq_busy && (seq_word_q == KIDX_W'(ReadsPerDesc - 1));
    assign rd_q     = seq_q_q;
    assign rd_idx   = seq_idx_q;
    assign rd_sts   = seq_sts_q;
  end

  assign rd_main = rd_fire || seq_busy;

  // Scrub access (section "Prefetch buffer scrubbing" below): a scrub read takes the read port
  // only in a cycle with no dispatch read, a write-back the write port only in a cycle with no
  // landing write, so the scrubber never delays a descriptor. The scrubber walks the slots; a
  // visit reads the slot's ReadsPerDesc words one by one, each in a free read cycle, and gives
  // one result for the slot.
  logic                       sc_req;
  logic [         BUF_AW-1:0] sc_slot;  // slot to scrub
  logic [            PAW-1:0] sc_addr;  // word of the slot read next
  logic                       sc_rd;  // scrub read of a word issued now
  logic                       sc_first;  // ... of the slot's first word
  logic                       sc_gnt;  // ... of its last word: the visit is done
  logic                       sc_inflight_q;  // a scrub read is in stages 1 and 2
  logic                       wb_go;  // a write-back word is written now
  logic                       wb_valid_q;  // a write-back waits for the write port
  logic [         BUF_AW-1:0] wb_slot_q;  // slot of the visit and of its write-back
  logic [         KIDX_W-1:0] wb_word_q;  // next word of the write-back
  logic [BANKS*DataWidth-1:0] wb_data_q;  // the visited slot as read, beat 0 first

  logic [         KIDX_W-1:0] sc_word;  // word of the slot read next

  // One scrub read in flight at a time, so that the visit's words come back in order.
  assign sc_rd    = sc_req && !rd_main && !wb_valid_q && !sc_inflight_q;
  assign sc_first = sc_rd && (sc_word == '0);
  assign sc_gnt   = sc_rd && (sc_word == KIDX_W'(ReadsPerDesc - 1));
  assign sc_addr = (PAW'(sc_slot) << RD_SHIFT) | PAW'(sc_word);
  assign rd_addr = rd_main ? (PAW'(rd_slot) << RD_SHIFT) | PAW'(rd_word) : sc_addr;

  if (ReadsPerDesc == 1) begin : gen_sc_one_word
    assign sc_word = '0;
  end else begin : gen_sc_words
    logic [KIDX_W-1:0] sc_word_q;

    // Back to word 0 at the visit's end, and when the request drops (the walk is switched off).
    always_ff @(posedge clk_i or negedge rst_ni) begin : sc_word_reg
      if (!rst_ni) begin
        sc_word_q <= '0;
      end else if (!sc_req || sc_gnt) begin
        sc_word_q <= '0;
      end else if (sc_rd) begin
        sc_word_q <= sc_word_q + 1'b1;
      end
    end

    assign sc_word = sc_word_q;
  end

  // Landing write: the beat's RAM and its word of the slot.
  logic [BANK_IDX_W-1:0] wr_beat;  // beat written now (one-hot buf_wr_en_i)
  logic [       PAW-1:0] wr_addr;

  always_comb begin : wr_beat_sel
    wr_beat   = '0;
    ram_wr_en = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (buf_wr_en_i[b]) begin
        wr_beat = wr_beat | BANK_IDX_W'(b);
        ram_wr_en[b%RAMS] = 1'b1;
      end
    end
  end

  assign wr_addr = (PAW'(buf_wr_addr_i) << RD_SHIFT) | PAW'(wr_beat >> RAMS_SHIFT);

  logic [PAW-1:0] wb_addr;  // word of the write-back

  assign wb_addr = (PAW'(wb_slot_q) << RD_SHIFT) | PAW'(wb_word_q);

  for (genvar r = 0; r < RAMS; r++) begin : gen_bank
    logic [DataWidth-1:0] wb_word_data;  // this RAM's beat of the write-back word

    assign wb_word_data = wb_data_q[((32'(wb_word_q)<<RAMS_SHIFT)+r)*DataWidth+:DataWidth];

    hce_secded_ram #(
        .Depth     (NumSlots * ReadsPerDesc),
        .DataWidth (DataWidth),
        .TwoPort   (1),
        .ForceMacro(BufMacro)
    ) u_buf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .wr_en_i    (ram_wr_en[r] || wb_go),
        .wr_addr_i  (wb_go ? wb_addr : wr_addr),
        .wr_data_i  (wb_go ? wb_word_data : buf_wr_data_i),
        .rd_en_i    (rd_main || sc_rd),
        .rd_addr_i  (rd_addr),
        .rd_valid_o (bank_rd_valid[r]),
        .rd_data_o  (bank_rd_data[r]),
        .rd_corr_o  (bank_corr[r]),
        .rd_uncorr_o(bank_uncorr[r]),
        // one buffer read per cycle: the read pipeline knows the address
        .err_addr_o (),
        // Injections apply to landing writes and dispatch reads, never to a scrub access.
        .inj_wr_i   (ras_inj_wr_i && !wb_go),
        .inj_wmask_i(ras_inj_wmask_i),
        .inj_rd_i   (ras_inj_rd_i && !sc_rd),
        .inj_rmask_i(ras_inj_rmask_i),
        // the done strobes are formed below, per descriptor
        .inj_wdone_o(),
        .inj_rdone_o()
    );
  end

  // A write injection stays armed until the last beat of a descriptor is written, so one
  // injection puts the same flip in every beat of one landing; a read injection stays armed
  // until the last read of a dispatch, so it flips every beat read out for one job.
  logic d1_scrub_q;  // the read in stage 1 is a scrub read
  logic d2_scrub_q;  // the read in stage 2 is a scrub read
  logic d1_sc_last_q;  // ... of the visited slot's last word
  logic d2_sc_last_q;

  assign ras_inj_done_o = (ras_inj_wr_i && !wb_go && buf_wr_en_i[BANKS-1]) ||
                          (ras_inj_rd_i && rd_last);

  // ---------------------------------------------------------------------------------------------
  // Read pipeline side-band: queue, index, read error code and word travel beside the read
  // ---------------------------------------------------------------------------------------------
  logic                      d1_pre_q;  // the read in stage 1 is a dispatch read, not the last
  logic                      d2_pre_q;
  logic     [    QIDX_W-1:0] d1_q_q;
  logic     [RING_IDX_W-1:0] d1_idx_q;
  qm_land_e                  d1_sts_q;
  logic     [    SLOT_W-1:0] d1_slot_q;
  logic     [    KIDX_W-1:0] d1_word_q;
  logic     [    SLOT_W-1:0] d2_slot_q;
  logic     [    KIDX_W-1:0] d2_word_q;
  logic     [    QIDX_W-1:0] d2_q_q;
  logic     [RING_IDX_W-1:0] d2_idx_q;
  qm_land_e                  d2_sts_q;
  logic                      d2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : pipe_ctrl_regs
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d1_pre_q <= 1'b0;
      d2_pre_q <= 1'b0;
      d1_scrub_q <= 1'b0;
      d2_scrub_q <= 1'b0;
      d1_sc_last_q <= 1'b0;
      d2_sc_last_q <= 1'b0;
    end else begin
      d1_valid_q <= rd_last;
      d2_valid_q <= d1_valid_q;
      d1_pre_q <= rd_main && !rd_last;
      d2_pre_q <= d1_pre_q;
      d1_scrub_q <= sc_rd;
      d2_scrub_q <= d1_scrub_q;
      d1_sc_last_q <= sc_gnt;
      d2_sc_last_q <= d1_sc_last_q;
    end
  end

  assign d2_valid = d2_valid_q;

  always_ff @(posedge clk_i) begin : pipe_data_regs
    if (rd_main || sc_rd) begin
      d1_q_q    <= rd_main ? rd_q : sc_slot[BUF_AW-1:SLOT_W];
      d1_idx_q  <= rd_idx;
      d1_sts_q  <= rd_sts;
      d1_slot_q <= rd_main ? rd_slot[SLOT_W-1:0] : sc_slot[SLOT_W-1:0];
      d1_word_q <= rd_main ? rd_word : sc_word;
    end
    if (d1_valid_q || d1_pre_q || d1_scrub_q) begin
      d2_q_q    <= d1_q_q;
      d2_idx_q  <= d1_idx_q;
      d2_sts_q  <= d1_sts_q;
      d2_slot_q <= d1_slot_q;
      d2_word_q <= d1_word_q;
    end
  end

  // Words 0 to ReadsPerDesc - 2 of a dispatch, with their error flags, wait for the last one.
  logic [BANKS*DataWidth-1:0] beat_data;  // the descriptor, beat 0 first
  logic [          BANKS-1:0] beat_corr;
  logic [          BANKS-1:0] beat_uncorr;

  if (ReadsPerDesc == 1) begin : gen_no_collect
    assign beat_data   = (BANKS * DataWidth)'(bank_rd_data);
    assign beat_corr   = bank_corr;
    assign beat_uncorr = bank_uncorr;
    // every read is the last of its slot
    logic unused_pre;
    assign unused_pre = d2_pre_q;
  end else begin : gen_collect
    localparam int unsigned PreBeats = BANKS - RAMS;
    logic [PreBeats-1:0][DataWidth-1:0] pre_data_q;
    logic [PreBeats-1:0]                pre_corr_q;
    logic [PreBeats-1:0]                pre_uncorr_q;

    for (genvar k = 0; k < ReadsPerDesc - 1; k++) begin : gen_word
      always_ff @(posedge clk_i) begin : pre_regs
        if (d2_pre_q && (d2_word_q == KIDX_W'(unsigned'(k)))) begin
          pre_data_q[k*RAMS+:RAMS]   <= bank_rd_data;
          pre_corr_q[k*RAMS+:RAMS]   <= bank_corr;
          pre_uncorr_q[k*RAMS+:RAMS] <= bank_uncorr;
        end
      end
    end

    assign beat_data   = {bank_rd_data, pre_data_q};
    assign beat_corr   = {bank_corr, pre_corr_q};
    assign beat_uncorr = {bank_uncorr, pre_uncorr_q};
  end

  // ---------------------------------------------------------------------------------------------
  // Job assembly
  // ---------------------------------------------------------------------------------------------
  job_t d2_job;
  logic d2_desc_bad;  // no field of the descriptor is usable

  // A descriptor that landed with a read error, or with an uncorrectable buffer word, has a
  // status other than ST_OK, and none of its fields is used: the dispatcher keeps only its
  // identity and status (its record has tag and opcode 0). The descriptor goes out as read,
  // not zeroed here, so that the dispatcher's check of the fields does not wait for the error
  // flags: the status alone selects what the dispatcher keeps.
  assign d2_desc_bad = (beat_uncorr != '0) || (d2_sts_q != QM_LAND_OK);

  always_comb begin : job_build
    d2_job.desc                 = desc_t'(beat_data);
    d2_job.id.queue             = '0;
    d2_job.id.queue[QIDX_W-1:0] = d2_q_q;
    d2_job.id.sq_index          = d2_idx_q;
    unique case (d2_sts_q)
      QM_LAND_SLVERR:  d2_job.status = ST_DESC_SLVERR;
      QM_LAND_DECERR:  d2_job.status = ST_DESC_DECERR;
      QM_LAND_ECC:     d2_job.status = ST_ECC_RDBUF;
      QM_LAND_TIMEOUT: d2_job.status = ST_DESC_TIMEOUT;
      default:         d2_job.status = (beat_uncorr != '0) ? ST_ECC_DESC : ST_OK;
    endcase
  end

  // Scrub result of the visited slot: the error flags of its words so far, by beat, cleared
  // when the visit starts; the slot's result is complete with its last word (stage 2).
  logic [BANKS-1:0] sc_acc_corr_q;
  logic [BANKS-1:0] sc_acc_uncorr_q;
  logic [BANKS-1:0] sc_corr;  // the visit's flags with the word in stage 2
  logic [BANKS-1:0] sc_uncorr;

  assign sc_corr   = sc_acc_corr_q | (BANKS'(bank_corr) << (32'(d2_word_q) << RAMS_SHIFT));
  assign sc_uncorr = sc_acc_uncorr_q | (BANKS'(bank_uncorr) << (32'(d2_word_q) << RAMS_SHIFT));

  always_ff @(posedge clk_i or negedge rst_ni) begin : sc_acc_regs
    if (!rst_ni) begin
      sc_acc_corr_q   <= '0;
      sc_acc_uncorr_q <= '0;
    end else if (sc_first) begin
      sc_acc_corr_q   <= '0;
      sc_acc_uncorr_q <= '0;
    end else if (d2_scrub_q) begin
      sc_acc_corr_q   <= sc_corr;
      sc_acc_uncorr_q <= sc_uncorr;
    end
  end

  // RAS event: one per descriptor read out, and one per scrubbed slot, that corrected (or could
  // not correct) any beat; the address is the slot (queue x PrefetchDepth + slot) with the
  // first failing beat in bits 15:12.
  logic [     BANKS-1:0] ev_corr;  // beats of the event
  logic [     BANKS-1:0] ev_uncorr;
  logic [     BANKS-1:0] ev_fail;
  logic [BANK_IDX_W-1:0] first_bank;

  assign ev_corr   = d2_scrub_q ? sc_corr : beat_corr;
  assign ev_uncorr = d2_scrub_q ? sc_uncorr : beat_uncorr;
  assign ev_fail   = ev_corr | ev_uncorr;

  always_comb begin : first_bank_sel
    first_bank = '0;
    for (int unsigned k = BANKS; k > 0; k--) begin
      if (ev_fail[k-1]) begin
        first_bank = BANK_IDX_W'(k - 1);
      end
    end
  end

  localparam int unsigned RasBankLsb = 12;  // first failing bank in the address, bits 15:12
  logic [BUF_AW-1:0] d2_word;  // slot: queue x PrefetchDepth + slot

  assign d2_word = {d2_q_q, d2_slot_q};

  // A word found by the scrubber names no job.
  always_comb begin : ras_event
    ras_ev_o = '0;
    ras_ev_o.err.src = RAS_SRC_PREFETCH;
    ras_ev_o.err.cls = (ev_uncorr != '0) ? RAS_CLASS_UNCORR : RAS_CLASS_CORR;
    ras_ev_o.err.queue = d2_scrub_q ? '0 : d2_job.id.queue;
    ras_ev_o.err.job_valid = !d2_scrub_q;
    ras_ev_o.err.addr = RAS_ADDR_W'(d2_word) | (RAS_ADDR_W'(first_bank) << RasBankLsb);
    ras_ev_o.sq_index = d2_scrub_q ? '0 : d2_idx_q;
    ras_ev_o.scrub = d2_scrub_q;
  end

  assign ras_ev_valid_o = (d2_valid || (d2_scrub_q && d2_sc_last_q)) && (ev_fail != '0);

  // FLAG_IRQ back to the job's queue, for the completion of this job.
  always_comb begin : flag_out
    disp_flag_we_o = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (d2_q_q == QIDX_W'(q)) begin
        disp_flag_we_o[q] = d2_valid;
      end
    end
  end

  assign disp_flag_idx_o = d2_idx_q[JOB_W-1:0];
  assign disp_flag_irq_o = !d2_desc_bad && d2_job.desc.flags[FLAG_IRQ];

  // ---------------------------------------------------------------------------------------------
  // Prefetch buffer scrubbing (RAS unit microarchitecture, "Scrubbing")
  // ---------------------------------------------------------------------------------------------
  // Eligible slots: landed (the last beat written) and not read out by a dispatch since. A slot
  // whose queue is flushed before its dispatch stays eligible until it lands again, and is
  // scrubbed as stale data. Each word read is reported and written back on its own.
  logic [NumSlots-1:0] sc_elig_q;
  logic [NumSlots-1:0] sc_land;
  logic [NumSlots-1:0] sc_read;

  always_comb begin : sc_elig_events
    sc_land = '0;
    sc_read = '0;
    sc_land[buf_wr_addr_i] = buf_wr_en_i[BANKS-1];
    sc_read[rd_slot] = rd_fire;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sc_elig_regs
    if (!rst_ni) begin
      sc_elig_q <= '0;
    end else begin
      sc_elig_q <= (sc_elig_q & ~sc_read) | sc_land;
    end
  end

  hce_ras_scrub #(
      .Depth(NumSlots)
  ) u_scrub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (scrub_en_i),
      .interval_i(scrub_intvl_i),
      .elig_i    (sc_elig_q),
      .req_o     (sc_req),
      .addr_o    (sc_slot),
      .gnt_i     (sc_gnt),
      .pass_o    (scrub_pass_o)
  );

  // Write-back of a corrected slot: taken at the visit's last word (stage 2) when a beat
  // corrected and none failed, then written word by word in cycles with no landing write;
  // dropped when a dispatch read or a landing touches the slot between the visit's first read
  // and the write-back's last word (the slot then has a newer user or content; a word already
  // written back holds the corrected data of the same descriptor).
  logic sc_live_q;  // a visit is between its first read and its last word's data
  logic sc_stale_q;  // its slot was read out or landed since the visit began
  logic sc_touch;  // the visited slot is read out by a dispatch or landed now
  logic wb_take;
  logic wb_last;  // the write-back's last word

  assign sc_touch = (rd_main && rd_slot == wb_slot_q) ||
                    ((buf_wr_en_i != '0) && buf_wr_addr_i == wb_slot_q);
  assign wb_take  = d2_scrub_q && d2_sc_last_q && (sc_corr != '0) && (sc_uncorr == '0) &&
                    !sc_stale_q && !sc_touch;
  assign wb_go = wb_valid_q && !sc_touch && (buf_wr_en_i == '0);
  assign wb_last = (wb_word_q == KIDX_W'(ReadsPerDesc - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin : sc_wb_ctrl_regs
    if (!rst_ni) begin
      sc_inflight_q <= 1'b0;
      sc_live_q     <= 1'b0;
      sc_stale_q    <= 1'b0;
      wb_valid_q    <= 1'b0;
      wb_word_q     <= '0;
      scrub_fixed_o <= 1'b0;
    end else begin
      scrub_fixed_o <= wb_go && wb_last;
      if (sc_rd) begin
        sc_inflight_q <= 1'b1;
      end else if (d2_scrub_q) begin
        sc_inflight_q <= 1'b0;
      end
      if (sc_first) begin
        // A landing of the same slot in the cycle of the first read makes its data stale.
        sc_live_q  <= 1'b1;
        sc_stale_q <= (buf_wr_en_i != '0) && (buf_wr_addr_i == sc_slot);
      end else begin
        if (d2_scrub_q && d2_sc_last_q) begin
          sc_live_q <= 1'b0;
        end
        if (sc_live_q && sc_touch) begin
          sc_stale_q <= 1'b1;
        end
      end
      if (wb_take) begin
        wb_valid_q <= 1'b1;
        wb_word_q  <= '0;
      end else if ((wb_go && wb_last) || (wb_valid_q && sc_touch)) begin
        wb_valid_q <= 1'b0;
      end else if (wb_go) begin
        wb_word_q <= wb_word_q + 1'b1;
      end
    end
  end

  // The visit's words are kept as read: a write-back follows only a visit with no
  // uncorrectable word, whose words the decoder has corrected.
  always_ff @(posedge clk_i) begin : sc_wb_data_regs
    if (sc_first) begin
      wb_slot_q <= sc_slot;
    end
  end

  for (genvar k = 0; k < ReadsPerDesc; k++) begin : gen_wb_word
    always_ff @(posedge clk_i) begin : wb_word_regs
      if (d2_scrub_q && (d2_word_q == KIDX_W'(unsigned'(k)))) begin
        wb_data_q[k*RAMS*DataWidth+:RAMS*DataWidth] <= (RAMS * DataWidth)'(bank_rd_data);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------------------------
  // The credit check guarantees room; the checker asserts wr_ready with every write.
  logic fifo_wr_ready;
  logic [JOB_BITS-1:0] fifo_rd_data;

  // The FIFO falls through when empty: a job read from the buffer is offered in the cycle its
  // data leaves the RAM and is written into the FIFO only if the dispatcher does not take it
  // then. The buffer read cannot stall, so the credit check above keeps room for it; a job
  // offered and not taken is at the FIFO output the next cycle, so valid and payload hold.
  logic fifo_rd_valid;  // the FIFO holds a job, older than any job in the read pipeline
  logic fifo_push;
  logic job_bypass;  // the read pipeline's job goes straight to the port

  assign job_bypass = d2_valid && !fifo_rd_valid;
  assign fifo_push  = d2_valid && !(job_bypass && job_ready_i);

  hce_fifo_sync #(
      .Width(JOB_BITS),
      .Depth(JobFifoDepth)
  ) u_job_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(fifo_push),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (d2_job),
      .rd_valid_o(fifo_rd_valid),
      .rd_ready_i(job_ready_i),
      .rd_data_o (fifo_rd_data),
      .level_o   (fifo_level)
  );

  assign job_valid_o = fifo_rd_valid || d2_valid;
  assign job_o       = fifo_rd_valid ? job_t'(fifo_rd_data) : d2_job;
  assign idle_o      = !d1_valid_q && !d2_valid && !fifo_rd_valid;
  // Before its offer (d2_valid): the reads of a sequence and the first pipeline stage.
  assign pipe_busy_o = seq_busy || d1_valid_q;

  // RAM 0's read valid stands for every RAM; the FIFO's ready is implied by the credit check.
  logic unused_disp;

  assign unused_disp = ^{bank_rd_valid, fifo_wr_ready};

endmodule

`default_nettype wire
