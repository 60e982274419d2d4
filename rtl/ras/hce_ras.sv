// RAS unit: error event intake, counters, cause register, error interrupt, error log, the
// injection registers, the time base and the register block of the RAS range (0x100-0x1FF).
//
// Function: every event input (one per source port, aclk) is registered; in the next cycle it
// increments its counter (saturating), sets its RAS_CAUSE bit and, if it is logged (every
// class but CORR, and CORR while RAS_CTRL.LOG_CORR is 1), enters its port's two-entry event
// FIFO (a full FIFO drops it into OVF_COUNT). A round-robin arbiter moves one event per cycle
// into the error log (hce_ras_log). The engine-side crossings' drop counts (eng_drops_i) are
// summed in a register and added into OVF_COUNT, as LOG_OVF drops; those crossings take
// LOG_CORR (ras_eng_log_corr_o) so that they count only the drops of logged events. An event
// that sets a cause bit enabled in RAS_CAUSE_EN gives one ras_irq_err_o pulse, which sets
// IRQ_STATUS.ERR in the queue manager. The injection registers drive the SECDED RAMs' masks
// (aclk RAMs), the armed command levels of the eclk RAMs and one parity command per core.
// RAS_TIME counts aclk cycles; the time-out tick is one pulse every 2^TIMEOUT_CTRL.PRESCALE
// cycles.
// Latency: event input to counter, cause and event FIFO 2 cycles; to the log write 3 cycles
// or more (arbitration); cause to ras_irq_err_o 1 cycle; eng_drops_i to OVF_COUNT 2 cycles.
// Register reads are combinational from the read address (the CSR block registers them);
// writes act at the next edge.
// Handshakes: none; events, register writes and done inputs are single-cycle strobes.

`default_nettype none

module hce_ras #(
    parameter int unsigned NumCores      = 4,    // cores: INJ_PAR registers
    parameter int unsigned NumEv         = 9,    // aclk event input ports
    parameter int unsigned NumDrop       = 7,    // engine-side crossings' drop counts
    parameter int unsigned PrefetchCodeW = 137,  // prefetch buffer codeword bits
    parameter int unsigned RdbufCodeW    = 139,  // read buffer codeword bits
    parameter int unsigned WrbufCodeW    = 80,   // write DMA burst buffer codeword bits
    parameter bit          LogMacro      = 1'b0  // 1: the error log's records in RAM macros
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // RAS range of the CSRs: word index inside 0x100-0x1FF
    input wire logic csr_ras_we_i,
    input wire logic [5:0] csr_ras_waddr_i,
    input wire logic [31:0] csr_ras_wdata_i,
    input wire logic [3:0] csr_ras_wstrb_i,
    input wire logic [5:0] csr_ras_raddr_i,
    output logic [31:0] ras_csr_rdata_o,
    // Error events, one port per source unit (aclk pulses)
    input wire logic [NumEv-1:0] ev_valid_i,
    input wire hce_pkg::ras_event_t [NumEv-1:0] ev_i,
    input wire logic cpl_fail_i,  // pulse
    input wire logic axi_stuck_i,  // pulse
    // Reports dropped in eclk, per engine-side crossing, given in aclk (counts per cycle)
    input wire hce_pkg::ras_drops_t [NumDrop-1:0] eng_drops_i,
    // Injection of the aclk SECDED RAMs: prefetch buffer, read buffer, write buffers
    output logic ras_prefetch_wr_en_o,
    output logic [PrefetchCodeW-1:0] ras_prefetch_wr_mask_o,
    output logic ras_prefetch_rd_en_o,
    output logic [PrefetchCodeW-1:0] ras_prefetch_rd_mask_o,
    input wire logic prefetch_ras_done_i,
    output logic ras_rdbuf_wr_en_o,
    output logic [RdbufCodeW-1:0] ras_rdbuf_wr_mask_o,
    output logic ras_rdbuf_rd_en_o,
    output logic [RdbufCodeW-1:0] ras_rdbuf_rd_mask_o,
    input wire logic rdbuf_ras_done_i,
    output logic ras_wrbuf_wr_en_o,
    output logic [WrbufCodeW-1:0] ras_wrbuf_wr_mask_o,
    output logic ras_wrbuf_rd_en_o,
    output logic [WrbufCodeW-1:0] ras_wrbuf_rd_mask_o,
    input wire logic wrbuf_ras_done_i,
    // Injection commands of the eclk RAMs (levels while armed; done pulses in aclk)
    output hce_pkg::ras_inj_t ras_ctx_inj_o,
    input wire logic ctx_ras_done_i,
    output hce_pkg::ras_inj_t ras_key_inj_o,
    input wire logic key_ras_done_i,
    output hce_pkg::ras_inj_t ras_stack_inj_o,
    input wire logic stack_ras_done_i,
    // Parity injection, one command per core (level while armed; done pulses in aclk)
    output hce_pkg::par_inj_t [NumCores-1:0] ras_core_par_inj_o,
    input wire logic [NumCores-1:0] core_ras_par_done_i,
    // RAS_CTRL.LOG_CORR to the engine-side crossings (a level, quasi-static)
    output logic ras_eng_log_corr_o,
    // Scrubbing control (SCRUB_CTRL) and status pulses
    output logic [hce_pkg::RAS_NUM_SCRUB-1:0] ras_scrub_enable_o,
    output logic [15:0] ras_scrub_interval_o,
    input wire logic [hce_pkg::RAS_NUM_SCRUB-1:0] scrub_ras_pass_i,
    input wire logic [hce_pkg::RAS_NUM_SCRUB-1:0] scrub_ras_fixed_i,
    // Response time-outs: tick and limits to the DMAs, quarantine status back
    output logic ras_to_tick_o,
    output logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_rd_limit_o,
    output logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_wr_limit_o,
    input wire logic [4:0] rdma_ras_quar_i,
    input wire logic [4:0] wdma_ras_quar_i,
    // Error interrupt: pulse that sets IRQ_STATUS.ERR
    output logic ras_irq_err_o
);

  import hce_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Register map (word index inside the RAS range) and fields
  // ---------------------------------------------------------------------------------------------
  localparam logic [5:0] R_CTRL = 6'h00;
  localparam logic [5:0] R_CAUSE = 6'h01;
  localparam logic [5:0] R_CAUSE_EN = 6'h02;
  localparam logic [5:0] R_TIME = 6'h03;
  localparam logic [5:0] R_LOG_STATUS = 6'h04;
  localparam logic [5:0] R_LOG_POP = 6'h05;
  localparam logic [5:0] R_LOG_HEAD0 = 6'h06;
  localparam logic [5:0] R_CORR_THRESH = 6'h09;
  localparam logic [5:0] R_SCRUB_CTRL = 6'h0A;
  localparam logic [5:0] R_SCRUB_STATUS = 6'h0B;
  localparam logic [5:0] R_TO_CTRL = 6'h0C;
  localparam logic [5:0] R_TO_STATUS = 6'h0D;
  localparam logic [5:0] R_CNT0 = 6'h10;  // CNT_PREFETCH; CNT_<src> at R_CNT0 + src - 1
  localparam logic [5:0] R_PAR_CNT = 6'h17;
  localparam logic [5:0] R_AXI_CNT = 6'h18;
  localparam logic [5:0] R_INJ0 = 6'h20;  // INJ_PREFETCH; INJ_<src> at R_INJ0 + src - 1
  localparam logic [5:0] R_INJ_PAR0 = 6'h28;  // INJ_PAR[c] at R_INJ_PAR0 + c

  localparam int unsigned NumCause = 11;
  localparam int unsigned CauseUncorr = 0;
  localparam int unsigned CauseParity = 1;
  localparam int unsigned CauseAxi = 2;
  localparam int unsigned CauseTimeout = 3;
  localparam int unsigned CauseCplFail = 4;
  localparam int unsigned CauseLogOvf = 5;
  localparam int unsigned CauseCorrThresh = 6;
  localparam int unsigned CauseScrubUncorr = 7;
  localparam int unsigned CauseAxiStuck = 8;
  localparam int unsigned CauseEreset = 9;
  localparam int unsigned CauseLogEcc = 10;

  localparam int unsigned CtrlLogCorr = 0;
  localparam int unsigned CtrlCntClear = 1;
  localparam int unsigned CtrlLogClear = 2;
  localparam int unsigned LogStatusOvf = 10;

  // Reset values (RAS unit microarchitecture, "Registers").
  localparam logic [RAS_NUM_SCRUB-1:0] SCRUB_ENABLE_RESET = '1;
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'h1000;
  localparam logic [RAS_TO_LIMIT_W-1:0] TO_LIMIT_RESET = 8'hff;
  localparam logic [RAS_TO_PRESCALE_W-1:0] TO_PRESCALE_RESET = 4'hc;

  // RWA fields of INJ_<RAM> (ON_READ, DOUBLE, BIT0, BIT1) and of INJ_PAR (GROUP, KIND, BIT,
  // WORD0, WORD1).
  localparam logic [31:0] INJ_RAM_FIELDS = 32'h00ff_ff06;
  localparam logic [31:0] INJ_PAR_FIELDS = 32'h1f1f_ff70;

  // Counter slots: the seven RAMs' CORR and UNCORR, parity, AXI responses and time-outs.
  localparam int unsigned NumRams = RAS_NUM_RAMS;
  localparam int unsigned CntPar = 2 * NumRams;
  localparam int unsigned CntAxi = CntPar + 1;
  localparam int unsigned CntTo = CntAxi + 1;
  localparam int unsigned NumCnt = CntTo + 1;
  localparam int unsigned NumInc = NumEv + 2;  // the ports and the log's own head reads
  localparam int unsigned DropW = $clog2(NumEv + 1);
  localparam int unsigned EngDropW = $clog2(NumDrop * ((1 << RAS_DROP_W) - 1) + 1);

  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_ras: NumCores must be 1 to %0d, got %0d", MAX_CORES, NumCores);
  end
  if (NumEv < 1 || NumEv > 24) begin : gen_ev_check
    $error("hce_ras: NumEv must be 1 to 24, got %0d", NumEv);
  end
  if (NumDrop < 1 || NumDrop > 2 * MAX_CORES + 2) begin : gen_drop_check
    $error("hce_ras: NumDrop must be 1 to %0d, got %0d", 2 * MAX_CORES + 2, NumDrop);
  end

  // ---------------------------------------------------------------------------------------------
  // Register writes: byte-enable merge with the addressed register's present value
  // ---------------------------------------------------------------------------------------------
  logic [63:0][31:0] reg_view;  // every register's read value by word index
  logic [31:0]       wr_bmask;
  logic [31:0]       wr_merged;  // RW registers: the new value
  logic [31:0]       wr_ones;  // W1C and W1P registers: the bits written with 1
  logic [63:0]       wr_sel;  // one-hot word select of the write

  always_comb begin : wr_decode
    for (int unsigned b = 0; b < 4; b++) begin
      wr_bmask[8*b+:8] = {8{csr_ras_wstrb_i[b]}};
    end
    wr_merged = (reg_view[csr_ras_waddr_i] & ~wr_bmask) | (csr_ras_wdata_i & wr_bmask);
    wr_ones = csr_ras_wdata_i & wr_bmask;
    wr_sel = '0;
    wr_sel[csr_ras_waddr_i] = csr_ras_we_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------------
  logic                         log_corr_q;
  logic                         cnt_clear_q;
  logic                         log_clear_q;
  logic                         log_pop_q;
  logic                         log_ovf_clr_q;
  logic [         NumCause-1:0] cause_en_q;
  logic [        RAS_CNT_W-1:0] corr_thresh_q;
  logic [    RAS_NUM_SCRUB-1:0] scrub_enable_q;
  logic [                 15:0] scrub_interval_q;
  logic [    RAS_NUM_SCRUB-1:0] scrub_pass_q;
  logic [    RAS_NUM_SCRUB-1:0] scrub_fixed_q;
  logic [   RAS_TO_LIMIT_W-1:0] rd_limit_q;
  logic [   RAS_TO_LIMIT_W-1:0] wr_limit_q;
  logic [RAS_TO_PRESCALE_W-1:0] prescale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      log_corr_q       <= 1'b0;
      cause_en_q       <= '1;
      corr_thresh_q    <= '0;
      scrub_enable_q   <= SCRUB_ENABLE_RESET;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      rd_limit_q       <= TO_LIMIT_RESET;
      wr_limit_q       <= TO_LIMIT_RESET;
      prescale_q       <= TO_PRESCALE_RESET;
    end else begin
      if (wr_sel[R_CTRL]) begin
        log_corr_q <= wr_merged[CtrlLogCorr];
      end
      if (wr_sel[R_CAUSE_EN]) begin
        cause_en_q <= wr_merged[NumCause-1:0];
      end
      if (wr_sel[R_CORR_THRESH]) begin
        corr_thresh_q <= wr_merged[RAS_CNT_W-1:0];
      end
      if (wr_sel[R_SCRUB_CTRL]) begin
        scrub_enable_q   <= wr_merged[RAS_NUM_SCRUB-1:0];
        scrub_interval_q <= wr_merged[31:16];
      end
      if (wr_sel[R_TO_CTRL]) begin
        rd_limit_q <= wr_merged[7:0];
        wr_limit_q <= wr_merged[15:8];
        prescale_q <= wr_merged[19:16];
      end
    end
  end

  // Command pulses, one cycle after the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin : pulse_regs
    if (!rst_ni) begin
      cnt_clear_q   <= 1'b0;
      log_clear_q   <= 1'b0;
      log_pop_q     <= 1'b0;
      log_ovf_clr_q <= 1'b0;
    end else begin
      cnt_clear_q   <= wr_sel[R_CTRL] && wr_ones[CtrlCntClear];
      log_clear_q   <= wr_sel[R_CTRL] && wr_ones[CtrlLogClear];
      log_pop_q     <= wr_sel[R_LOG_POP] && wr_ones[0];
      log_ovf_clr_q <= wr_sel[R_LOG_STATUS] && wr_ones[LogStatusOvf];
    end
  end

  // SCRUB_STATUS: PASS and FIXED set by the scrubbers, write 1 to clear; a set wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin : scrub_status_regs
    if (!rst_ni) begin
      scrub_pass_q  <= '0;
      scrub_fixed_q <= '0;
    end else begin
      scrub_pass_q  <= scrub_ras_pass_i |
                       (scrub_pass_q & ~(wr_sel[R_SCRUB_STATUS] ? wr_ones[3:0] : '0));
      scrub_fixed_q <= scrub_ras_fixed_i |
                       (scrub_fixed_q & ~(wr_sel[R_SCRUB_STATUS] ? wr_ones[19:16] : '0));
    end
  end

  assign ras_eng_log_corr_o   = log_corr_q;
  assign ras_scrub_enable_o   = scrub_enable_q;
  assign ras_scrub_interval_o = scrub_interval_q;
  assign ras_rd_limit_o       = rd_limit_q;
  assign ras_wr_limit_o       = wr_limit_q;

  // ---------------------------------------------------------------------------------------------
  // Time base and time-out tick: a compare of RAS_TIME's low bits, no divider
  // ---------------------------------------------------------------------------------------------
  logic [RAS_TS_W-1:0] time_q;
  logic [        15:0] tick_mask_q;  // 2^PRESCALE - 1
  logic                tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : time_regs
    if (!rst_ni) begin
      time_q      <= '0;
      tick_mask_q <= '0;
      tick_q      <= 1'b0;
    end else begin
      time_q      <= time_q + RAS_TS_W'(1);
      tick_mask_q <= 16'((32'd1 << prescale_q) - 32'd1);
      tick_q      <= (time_q[15:0] & tick_mask_q) == '0;
    end
  end

  assign ras_to_tick_o = tick_q;

  // ---------------------------------------------------------------------------------------------
  // Event intake: every input registered
  // ---------------------------------------------------------------------------------------------
  logic       [NumEv-1:0] ev_valid_q;
  ras_event_t [NumEv-1:0] ev_q;
  logic                   cpl_fail_q;
  logic                   axi_stuck_q;
  logic                   stuck_seen_q;  // TIMEOUT_STATUS.STUCK: cleared by reset only

  always_ff @(posedge clk_i or negedge rst_ni) begin : ev_valid_regs
    if (!rst_ni) begin
      ev_valid_q   <= '0;
      cpl_fail_q   <= 1'b0;
      axi_stuck_q  <= 1'b0;
      stuck_seen_q <= 1'b0;
    end else begin
      ev_valid_q   <= ev_valid_i;
      cpl_fail_q   <= cpl_fail_i;
      axi_stuck_q  <= axi_stuck_i;
      stuck_seen_q <= stuck_seen_q || axi_stuck_q;
    end
  end

  for (genvar e = 0; e < NumEv; e++) begin : gen_ev_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin : ev_reg
      if (!rst_ni) begin
        ev_q[e] <= '0;
      end else if (ev_valid_i[e]) begin
        ev_q[e] <= ev_i[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-port event FIFOs, round-robin into the log
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EvW = $bits(ras_event_t);

  logic       [            NumEv-1:0]          fifo_push;
  logic       [            NumEv-1:0]          fifo_drop;
  logic       [            NumEv-1:0]          fifo_room;
  logic       [            NumEv-1:0]          fifo_valid;
  logic       [            NumEv-1:0]          fifo_pop;
  logic       [            NumEv-1:0][EvW-1:0] fifo_data;
  logic       [            NumEv-1:0]          arb_gnt;
  logic       [clog2_min1(NumEv)-1:0]          arb_gnt_idx;
  logic                                        arb_gnt_valid;
  logic       [            DropW-1:0]          drop_count;
  ras_event_t                                  log_ev;

  for (genvar e = 0; e < NumEv; e++) begin : gen_src_fifo
    logic logged;

    assign logged       = ev_valid_q[e] && (ev_q[e].err.cls != RAS_CLASS_CORR || log_corr_q);
    assign fifo_push[e] = logged && fifo_room[e];
    assign fifo_drop[e] = logged && !fifo_room[e];

    hce_fifo_sync #(
        .Width(EvW),
        .Depth(2)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(fifo_push[e]),
        .wr_ready_o(fifo_room[e]),
        .wr_data_i (ev_q[e]),
        .rd_valid_o(fifo_valid[e]),
        .rd_ready_i(fifo_pop[e]),
        .rd_data_o (fifo_data[e]),
        .level_o   ()
    );
  end

  hce_arb_rr #(
      .N(NumEv)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fifo_valid),
      .ack_i      (arb_gnt_valid),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  // The log takes one event every cycle (written, or dropped when full).
  assign fifo_pop = arb_gnt;

  always_comb begin : log_select
    log_ev     = '0;
    drop_count = '0;
    for (int unsigned e = 0; e < NumEv; e++) begin
      if (arb_gnt[e]) begin
        log_ev = log_ev | ras_event_t'(fifo_data[e]);
      end
      drop_count = drop_count + DropW'(fifo_drop[e]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Engine-side drops: the crossings' counts of this cycle summed into a register, so that the
  // log's saturating add sees one more operand and no adder tree
  // ---------------------------------------------------------------------------------------------
  logic [EngDropW-1:0] eng_drop_sum;
  logic [EngDropW-1:0] eng_drop_q;

  always_comb begin : eng_drop_add
    eng_drop_sum = '0;
    for (int unsigned d = 0; d < NumDrop; d++) begin
      eng_drop_sum = eng_drop_sum + EngDropW'(eng_drops_i[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : eng_drop_reg
    if (!rst_ni) begin
      eng_drop_q <= '0;
    end else begin
      eng_drop_q <= eng_drop_sum;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LogCodeW = $bits(ras_log_rec_t) + secded_check_bits($bits(ras_log_rec_t));

  logic         [$clog2(RAS_LOG_DEPTH+1)-1:0] log_level;
  logic                                       log_valid;
  logic                                       log_head_uncorr;
  logic                                       log_overflow;
  logic         [              RAS_CNT_W-1:0] log_ovf_count;
  ras_log_rec_t                               log_head;
  logic                                       log_drop;
  logic                                       log_head_corr;
  logic                                       log_head_err;
  logic                                       log_inj_wr_en;
  logic         [               LogCodeW-1:0] log_inj_wr_mask;
  logic                                       log_inj_rd_en;
  logic         [               LogCodeW-1:0] log_inj_rd_mask;
  logic                                       log_inj_done;

  hce_ras_log #(
      .ExtDropW(DropW),
      .EngDropW(EngDropW),
      .RamMacro(LogMacro)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_valid_i   (arb_gnt_valid),
      .ev_i         (log_ev),
      .time_i       (time_q),
      .ext_drops_i  (drop_count),
      .eng_drops_i  (eng_drop_q),
      .pop_i        (log_pop_q),
      .clear_i      (log_clear_q),
      .ovf_clr_i    (log_ovf_clr_q),
      .level_o      (log_level),
      .valid_o      (log_valid),
      .head_uncorr_o(log_head_uncorr),
      .overflow_o   (log_overflow),
      .ovf_count_o  (log_ovf_count),
      .head_o       (log_head),
      .drop_o       (log_drop),
      .head_corr_o  (log_head_corr),
      .head_err_o   (log_head_err),
      .inj_wr_i     (log_inj_wr_en),
      .inj_wmask_i  (log_inj_wr_mask),
      .inj_rd_i     (log_inj_rd_en),
      .inj_rmask_i  (log_inj_rd_mask),
      .inj_done_o   (log_inj_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters: per slot, the number of events of this cycle that count there
  // ---------------------------------------------------------------------------------------------
  logic          [ NumInc-1:0]                inc_valid;
  ras_err_word_t [ NumInc-1:0]                inc_err;
  logic          [ NumCnt-1:0][RAS_CNT_W-1:0] cnt_q;
  logic          [NumRams-1:0]                corr_thresh_hit;

  always_comb begin : inc_sources
    for (int unsigned e = 0; e < NumEv; e++) begin
      inc_valid[e] = ev_valid_q[e];
      inc_err[e]   = ev_q[e].err;
    end
    inc_valid[NumEv]     = log_head_corr;
    inc_err[NumEv]       = '0;
    inc_err[NumEv].src   = RAS_SRC_ERRLOG;
    inc_err[NumEv].cls   = RAS_CLASS_CORR;
    inc_valid[NumEv+1]   = log_head_err;
    inc_err[NumEv+1]     = '0;
    inc_err[NumEv+1].src = RAS_SRC_ERRLOG;
    inc_err[NumEv+1].cls = RAS_CLASS_UNCORR;
  end

  hce_ras_cnt #(
      .NumInc(NumInc)
  ) u_cnt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inc_valid_i (inc_valid),
      .inc_err_i   (inc_err),
      .clear_i     (cnt_clear_q),
      .thresh_i    (corr_thresh_q),
      .cnt_o       (cnt_q),
      .thresh_hit_o(corr_thresh_hit)
  );

  // ---------------------------------------------------------------------------------------------
  // Cause register and the error interrupt
  // ---------------------------------------------------------------------------------------------
  logic [NumCause-1:0] cause_q;
  logic [NumCause-1:0] cause_set;
  logic                irq_q;

  always_comb begin : cause_events
    cause_set = '0;
    for (int unsigned e = 0; e < NumEv; e++) begin
      if (ev_valid_q[e]) begin
        unique case (ev_q[e].err.cls)
          RAS_CLASS_UNCORR: begin
            cause_set[CauseUncorr]      = cause_set[CauseUncorr] || !ev_q[e].scrub;
            cause_set[CauseScrubUncorr] = cause_set[CauseScrubUncorr] || ev_q[e].scrub;
          end
          RAS_CLASS_PARITY: cause_set[CauseParity] = 1'b1;
          RAS_CLASS_SLVERR, RAS_CLASS_DECERR: cause_set[CauseAxi] = 1'b1;
          RAS_CLASS_TIMEOUT: cause_set[CauseTimeout] = 1'b1;
          RAS_CLASS_RESET: cause_set[CauseEreset] = 1'b1;
          default: ;
        endcase
        if (ev_q[e].err.src == RAS_SRC_AXI_CPL) begin
          cause_set[CauseCplFail] = 1'b1;
        end
      end
    end
    cause_set[CauseCplFail]    = cause_set[CauseCplFail] || cpl_fail_q;
    cause_set[CauseLogOvf]     = log_drop || (fifo_drop != '0) || (eng_drop_q != '0);
    cause_set[CauseCorrThresh] = corr_thresh_hit != '0;
    cause_set[CauseAxiStuck]   = axi_stuck_q;
    cause_set[CauseLogEcc]     = log_head_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cause_regs
    if (!rst_ni) begin
      cause_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      cause_q <= cause_set | (cause_q & ~(wr_sel[R_CAUSE] ? wr_ones[NumCause-1:0] : '0));
      irq_q   <= (cause_set & cause_en_q) != '0;
    end
  end

  assign ras_irq_err_o = irq_q;

  // ---------------------------------------------------------------------------------------------
  // Injection registers
  // ---------------------------------------------------------------------------------------------
  logic [NumRams-1:0][31:0] inj_value;
  logic [NumRams-1:0][31:0] inj_fields;
  logic [NumRams-1:0]       inj_armed;
  logic [NumRams-1:0]       inj_done;

  assign inj_done = {
    log_inj_done,
    stack_ras_done_i,
    key_ras_done_i,
    ctx_ras_done_i,
    wrbuf_ras_done_i,
    rdbuf_ras_done_i,
    prefetch_ras_done_i
  };

  hce_ras_inj #(
      .FieldMask(INJ_RAM_FIELDS),
      .HasMask  (1'b1),
      .CodeW    (PrefetchCodeW)
  ) u_inj_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_we_i   (wr_sel[R_INJ0]),
      .reg_wdata_i(wr_merged),
      .reg_value_o(inj_value[0]),
      .armed_o    (inj_armed[0]),
      .fields_o   (inj_fields[0]),
      .wr_en_o    (ras_prefetch_wr_en_o),
      .wr_mask_o  (ras_prefetch_wr_mask_o),
      .rd_en_o    (ras_prefetch_rd_en_o),
      .rd_mask_o  (ras_prefetch_rd_mask_o),
      .done_i     (inj_done[0])
  );

  hce_ras_inj #(
      .FieldMask(INJ_RAM_FIELDS),
      .HasMask  (1'b1),
      .CodeW    (RdbufCodeW)
  ) u_inj_rdbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_we_i   (wr_sel[R_INJ0+1]),
      .reg_wdata_i(wr_merged),
      .reg_value_o(inj_value[1]),
      .armed_o    (inj_armed[1]),
      .fields_o   (inj_fields[1]),
      .wr_en_o    (ras_rdbuf_wr_en_o),
      .wr_mask_o  (ras_rdbuf_wr_mask_o),
      .rd_en_o    (ras_rdbuf_rd_en_o),
      .rd_mask_o  (ras_rdbuf_rd_mask_o),
      .done_i     (inj_done[1])
  );

  hce_ras_inj #(
      .FieldMask(INJ_RAM_FIELDS),
      .HasMask  (1'b1),
      .CodeW    (WrbufCodeW)
  ) u_inj_wrbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_we_i   (wr_sel[R_INJ0+2]),
      .reg_wdata_i(wr_merged),
      .reg_value_o(inj_value[2]),
      .armed_o    (inj_armed[2]),
      .fields_o   (inj_fields[2]),
      .wr_en_o    (ras_wrbuf_wr_en_o),
      .wr_mask_o  (ras_wrbuf_wr_mask_o),
      .rd_en_o    (ras_wrbuf_rd_en_o),
      .rd_mask_o  (ras_wrbuf_rd_mask_o),
      .done_i     (inj_done[2])
  );

  // The eclk RAMs (context store, key store, node stack) take the command as a level: their
  // own side synchronizes ARM and captures the fields, which are stable while ARM is 1.
  for (genvar r = 3; r < 6; r++) begin : gen_inj_eclk
    hce_ras_inj #(
        .FieldMask(INJ_RAM_FIELDS),
        .HasMask  (1'b0),
        .CodeW    (1)
    ) u_inj (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .reg_we_i   (wr_sel[R_INJ0+6'(r)]),
        .reg_wdata_i(wr_merged),
        .reg_value_o(inj_value[r]),
        .armed_o    (inj_armed[r]),
        .fields_o   (inj_fields[r]),
        .wr_en_o    (),
        .wr_mask_o  (),
        .rd_en_o    (),
        .rd_mask_o  (),
        .done_i     (inj_done[r])
    );
  end

  hce_ras_inj #(
      .FieldMask(INJ_RAM_FIELDS),
      .HasMask  (1'b1),
      .CodeW    (LogCodeW)
  ) u_inj_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_we_i   (wr_sel[R_INJ0+6]),
      .reg_wdata_i(wr_merged),
      .reg_value_o(inj_value[6]),
      .armed_o    (inj_armed[6]),
      .fields_o   (inj_fields[6]),
      .wr_en_o    (log_inj_wr_en),
      .wr_mask_o  (log_inj_wr_mask),
      .rd_en_o    (log_inj_rd_en),
      .rd_mask_o  (log_inj_rd_mask),
      .done_i     (inj_done[6])
  );

  // Command levels of the eclk RAMs, from the register fields.
  function automatic ras_inj_t inj_cmd(logic armed, logic [31:0] fields);
    ras_inj_t cmd;
    logic     unused_fields;
    unused_fields = ^{fields[31:24], fields[7:3], fields[0]};
    cmd.armed   = armed;
    cmd.on_read = fields[1];
    cmd.double  = fields[2];
    cmd.bit0    = fields[15:8];
    cmd.bit1    = fields[23:16];
    return cmd;
  endfunction

  assign ras_ctx_inj_o   = inj_cmd(inj_armed[3], inj_fields[3]);
  assign ras_key_inj_o   = inj_cmd(inj_armed[4], inj_fields[4]);
  assign ras_stack_inj_o = inj_cmd(inj_armed[5], inj_fields[5]);

  // Parity injection, one register per core.
  logic [NumCores-1:0][31:0] par_value;

  for (genvar c = 0; c < NumCores; c++) begin : gen_inj_par
    logic        armed;
    logic [31:0] fields;

    hce_ras_inj #(
        .FieldMask(INJ_PAR_FIELDS),
        .HasMask  (1'b0),
        .CodeW    (1)
    ) u_inj (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .reg_we_i   (wr_sel[R_INJ_PAR0+6'(c)]),
        .reg_wdata_i(wr_merged),
        .reg_value_o(par_value[c]),
        .armed_o    (armed),
        .fields_o   (fields),
        .wr_en_o    (),
        .wr_mask_o  (),
        .rd_en_o    (),
        .rd_mask_o  (),
        .done_i     (core_ras_par_done_i[c])
    );

    assign ras_core_par_inj_o[c].armed   = armed;
    assign ras_core_par_inj_o[c].group   = par_grp_e'(fields[6:4]);
    assign ras_core_par_inj_o[c].kind    = par_inj_e'(fields[9:8]);
    assign ras_core_par_inj_o[c].bit_idx = fields[15:10];
    assign ras_core_par_inj_o[c].word0   = fields[20:16];
    assign ras_core_par_inj_o[c].word1   = fields[28:24];

    // Bits outside the INJ_PAR fields read 0.
    logic unused_par_fields;

    assign unused_par_fields = ^{fields[31:29], fields[23:21], fields[7], fields[3:0]};
  end

  // ---------------------------------------------------------------------------------------------
  // Register read views
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_views
    reg_view = '0;
    reg_view[R_CTRL] = 32'(log_corr_q);
    reg_view[R_CAUSE] = 32'(cause_q);
    reg_view[R_CAUSE_EN] = 32'(cause_en_q);
    reg_view[R_TIME] = time_q;
    reg_view[R_LOG_STATUS] = {
      log_ovf_count, 5'd0, log_overflow, log_head_uncorr, log_valid, 2'd0, log_level
    };
    reg_view[R_LOG_HEAD0] = log_head.err;
    reg_view[R_LOG_HEAD0+1] = {log_head.seq, log_head.sq_index};
    reg_view[R_LOG_HEAD0+2] = log_head.time_stamp;
    reg_view[R_CORR_THRESH] = 32'(corr_thresh_q);
    reg_view[R_SCRUB_CTRL] = {scrub_interval_q, 12'd0, scrub_enable_q};
    reg_view[R_SCRUB_STATUS] = {12'd0, scrub_fixed_q, 12'd0, scrub_pass_q};
    reg_view[R_TO_CTRL] = {12'd0, prescale_q, wr_limit_q, rd_limit_q};
    reg_view[R_TO_STATUS] = {15'd0, stuck_seen_q, 3'd0, wdma_ras_quar_i, 3'd0, rdma_ras_quar_i};
    for (int unsigned r = 0; r < NumRams; r++) begin
      reg_view[R_CNT0+6'(r)] = {cnt_q[2*r+1], cnt_q[2*r]};
      reg_view[R_INJ0+6'(r)] = inj_value[r];
    end
    reg_view[R_PAR_CNT] = 32'(cnt_q[CntPar]);
    reg_view[R_AXI_CNT] = {cnt_q[CntTo], cnt_q[CntAxi]};
    for (int unsigned c = 0; c < NumCores; c++) begin
      reg_view[R_INJ_PAR0+6'(c)] = par_value[c];
    end
  end

  assign ras_csr_rdata_o = reg_view[csr_ras_raddr_i];

  // Read-only registers and the pulse registers ignore writes; the arbiter's one-hot grant
  // selects the event, its index is not needed.
  logic unused_ras;

  // The aclk RAMs' commands go out as masks, so their armed levels and fields are not used
  // here (the injectors drive the masks).
  assign unused_ras = ^{arb_gnt_idx, wr_sel[R_TIME], wr_sel[R_TO_STATUS], inj_armed[2:0],
                        inj_armed[6], inj_fields[2:0], inj_fields[6]};

endmodule

`default_nettype wire
