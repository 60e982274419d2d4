// Abacus-HCE CSR block: AXI4-Lite subordinate and register file.
//
// Function: decodes the register map (global block at 0x000, queue q block at 0x400 + 0x40 q)
// on a 32-bit AXI4-Lite port and connects its register groups: the front end (hce_csr_axil),
// the write decode with the access rules and CFG_LOCK (hce_csr_wdec), the global control and
// interrupt registers (hce_csr_glb), one hce_csr_queue per queue (configuration and command
// pulses), the read-data multiplexer (hce_csr_rdata), the key range (hce_csr_key), ERR_CAUSE
// (hce_csr_err), QERR and CPL_FAIL_IDX (hce_csr_qerr), coalescing (hce_csr_coal) and the
// counters (hce_csr_perf). The RAS range is forwarded to the RAS unit. An access that is
// unmapped, writes a read-only register, fails its AxPROT rule or is refused by CFG_LOCK
// answers SLVERR, writes nothing and reads 0, and so does a write of a ring's SIZE or base
// while the queue is enabled or busy (QERR.CFG_REFUSED records it).
// Latency: a write is performed in the cycle of the later of its AW and W handshakes; the
// register and B valid follow at the next edge, the command pulses one cycle later. R is valid
// 2 cycles after the AR handshake. Handshakes: AW and W are accepted independently, in either
// order or together; one write and one read transaction outstanding (AW and W are not
// accepted while B is pending, AR not while a read is held or R is pending); B and R are held
// until ready.

`default_nettype none

module hce_csr #(
    parameter int unsigned NumQueues      = 8,    // queues, 1 to 8
    parameter int unsigned NumCores       = 4,    // CAP_CONFIG.CORES, 1 to 4
    parameter int unsigned NumCtx         = 64,   // CAP_CONFIG.CONTEXTS, 1 to 64
    parameter int unsigned NumKeys        = 16,   // CAP_CONFIG.KEYS, 1 to 16
    parameter int unsigned DataWidth      = 128,  // CAP_CONFIG.DATA_BYTES * 8, 64 or 128
    parameter int unsigned RdOutstanding  = 16,   // CAP_SIZES.RD_OUTSTANDING, 1 to 16
    parameter int unsigned WrOutstanding  = 8,    // CAP_SIZES.WR_OUTSTANDING, 1 to 8
    parameter int unsigned TreeStackDepth = 256,  // CAP_SIZES.TREE_STACK, 1 to 65535
    parameter int unsigned AddrWidth      = 12    // AXI4-Lite address bits, 12 or more
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // AXI4-Lite subordinate: write address
    input wire logic s_axil_awvalid_i,  // AW valid
    output logic s_axil_awready_o,  // AW ready
    input wire logic [AddrWidth-1:0] s_axil_awaddr_i,  // byte address
    input wire logic [2:0] s_axil_awprot_i,  // access rule
    // AXI4-Lite subordinate: write data
    input wire logic s_axil_wvalid_i,  // W valid
    output logic s_axil_wready_o,  // W ready
    input wire logic [31:0] s_axil_wdata_i,  // data
    input wire logic [3:0] s_axil_wstrb_i,  // byte enables
    // AXI4-Lite subordinate: write response
    output logic s_axil_bvalid_o,  // B valid
    input wire logic s_axil_bready_i,  // B ready
    output logic [1:0] s_axil_bresp_o,  // OKAY, SLVERR
    // AXI4-Lite subordinate: read address
    input wire logic s_axil_arvalid_i,  // AR valid
    output logic s_axil_arready_o,  // AR ready
    input wire logic [AddrWidth-1:0] s_axil_araddr_i,  // byte address
    input wire logic [2:0] s_axil_arprot_i,  // access rule
    // AXI4-Lite subordinate: read data
    output logic s_axil_rvalid_o,  // R valid
    input wire logic s_axil_rready_i,  // R ready
    output logic [31:0] s_axil_rdata_o,  // data
    output logic [1:0] s_axil_rresp_o,  // OKAY, SLVERR
    // Queue manager
    output hce_csr_pkg::csr_ctrl_t csr_qmgr_ctrl_o,  // global
    output hce_csr_pkg::csr_queue_cfg_t [NumQueues-1:0] csr_qmgr_cfg_o,  // queue regs
    output hce_csr_pkg::csr_queue_cmd_t [NumQueues-1:0] csr_qmgr_cmd_o,  // queue pulses
    input wire hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] qmgr_csr_sts_i,  // read-back
    input wire hce_csr_pkg::qmgr_glb_sts_t qmgr_csr_glb_i,  // IRQ_STATUS
    // Engine control and status
    output logic csr_abort_o,  // CTRL.ABORT
    input wire logic idle_i,  // STATUS.IDLE
    // Key store: the CSR path's operation, its done report and the slot maps
    output logic csr_key_valid_o,  // operation
    input wire logic csr_key_ready_i,  // taken
    output hce_pkg::key_load_t csr_key_o,  // op, slot, key
    input wire logic key_csr_done_i,  // done pulse
    input wire hce_pkg::key_done_t key_csr_rpt_i,  // report
    input wire logic [15:0] key_valid_map_i,  // MAX_KEYS bits
    input wire logic [15:0] key_lock_map_i,  // MAX_KEYS bits
    // Error events for ERR_CAUSE (pulses)
    input wire logic cpl_fail_i,  // record lost
    input wire logic ras_err_i,  // RAS cause
    input wire logic key_port_ref_i,  // port refused
    // RAS unit: one event per failed completion-record write; queue manager: no room
    input wire logic cpl_csr_fail_valid_i,  // pulse
    input wire logic [hce_pkg::QUEUE_W-1:0] cpl_csr_fail_queue_i,  // queue
    input wire logic [hce_pkg::RING_IDX_W-1:0] cpl_csr_fail_slot_i,  // cpl slot
    input wire logic [hce_pkg::RING_IDX_W-1:0] cpl_csr_fail_index_i,  // sq_index
    input wire logic [hce_pkg::MAX_QUEUES-1:0] qmgr_csr_cq_noroom_i,  // level
    // RAS unit: the RAS range 0x100-0x1FF, forwarded (word index inside the range)
    output logic csr_ras_we_o,  // write pulse
    output logic [5:0] csr_ras_waddr_o,  // write word
    output logic [31:0] csr_ras_wdata_o,  // write data
    output logic [3:0] csr_ras_wstrb_o,  // byte enables
    output logic [5:0] csr_ras_raddr_o,  // read word
    input wire logic [31:0] ras_csr_rdata_i,  // read data
    // Performance counter events
    input wire logic disp_stall_i,  // job waits
    input wire logic [1:0] disp_pair_elig_i,  // pairable
    input wire logic [1:0] disp_paired_i,  // as a pair
    input wire logic [31:0] disp_ctx_multi_i,  // multi-part
    input wire logic [31:0] disp_ctx_res_i,  // resident
    input wire logic axi_rd_stall_i,  // AR waits
    input wire logic axi_wr_stall_i,  // AW, W wait
    input wire logic [NumCores-1:0] core_busy_i  // not idle
);

  import hce_pkg::*;
  import hce_csr_pkg::*;
  import hce_csr_map_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr: NumQueues must be 1 to 8");
  end
  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_nc_check
    $error("hce_csr: NumCores must be 1 to 4");
  end
  if (NumCtx < 1 || NumCtx > MAX_CTX) begin : gen_ctx_check
    $error("hce_csr: NumCtx must be 1 to 64");
  end
  if (MAX_KEYS != 16) begin : gen_key_map_check
    $error("hce_csr: the key slot maps are 16 bits, hce_pkg::MAX_KEYS");
  end
  if (NumKeys < 1 || NumKeys > MAX_KEYS) begin : gen_key_check
    $error("hce_csr: NumKeys must be 1 to 16");
  end
  if (DataWidth != 64 && DataWidth != 128) begin : gen_dw_check
    $error("hce_csr: DataWidth must be 64 or 128");
  end
  if (RdOutstanding < 1 || RdOutstanding > 16) begin : gen_rd_check
    $error("hce_csr: RdOutstanding must be 1 to 16");
  end
  if (WrOutstanding < 1 || WrOutstanding > 8) begin : gen_wr_check
    $error("hce_csr: WrOutstanding must be 1 to 8");
  end
  if (TreeStackDepth < 1 || TreeStackDepth > 65535) begin : gen_ts_check
    $error("hce_csr: TreeStackDepth must be 1 to 65535");
  end
  if (IRQ_ERR_BIT != 8 || IRQ_W != 9) begin : gen_irq_check
    $error("hce_csr: IRQ_STATUS layout is 8 queue bits, then the error bit");
  end
  if (AddrWidth < CSR_ADDR_W || AddrWidth > 32) begin : gen_aw_check
    $error("hce_csr: AddrWidth must be 12 to 32");
  end

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------------------------
  csr_wr_t            wr;  // the write performed
  csr_rd_t            rd;  // the read held
  csr_refuse_t        wr_refuse;  // the write's refusal, by cause
  csr_refuse_t        rd_refuse;  // the read's refusal, by cause
  logic               rd_slverr;
  logic        [31:0] rd_value;  // register value of the read held

  hce_csr_axil #(
      .AddrWidth(AddrWidth)
  ) u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .wr_o            (wr),
      .wr_slverr_i     (wr_refuse != '0),
      .rd_o            (rd),
      .rd_slverr_i     (rd_slverr),
      .rd_value_i      (rd_value)
  );

  // ---------------------------------------------------------------------------------------------
  // Write decode: access rules, CFG_LOCK and the write's targets
  // ---------------------------------------------------------------------------------------------
  logic [CFG_LOCK_W-1:0] cfg_lock;  // CFG_LOCK: QCFG, KEY_CSR, RAS_INJ
  logic                  wr_key_refused;  // the key range refuses the write
  logic [ NumQueues-1:0] wr_qctrl_locked;  // QCTRL write that tried to change a locked field
  logic [ NumQueues-1:0] cfg_refuse;  // per queue: this write is a refused SIZE or base write
  logic                  wr_ok;  // the write is performed
  logic                  wr_glb;  // ... to the global block
  logic                  wr_queue;  // ... to an existing queue block
  logic                  wr_key;  // write to the key range that its rule allows
  logic                  wr_perf;  // ... to the counter range

  hce_csr_wdec #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_wdec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          (wr),
      .key_refused_i (wr_key_refused),
      .qctrl_locked_i(wr_qctrl_locked),
      .cfg_refused_i (cfg_refuse != '0),
      .refuse_o      (wr_refuse),
      .cfg_lock_o    (cfg_lock),
      .ok_o          (wr_ok),
      .glb_o         (wr_glb),
      .queue_o       (wr_queue),
      .key_o         (wr_key),
      .perf_o        (wr_perf)
  );

  // ---------------------------------------------------------------------------------------------
  // Global control and interrupt registers
  // ---------------------------------------------------------------------------------------------
  logic                 err_irq_set;  // an enabled ERR_CAUSE event: set IRQ_STATUS.ERR
  logic [NumQueues-1:0] coal_cq_set;  // coalescing: IRQ_STATUS.CQ set pulses

  hce_csr_glb #(
      .NumQueues(NumQueues)
  ) u_glb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_i         (wr),
      .wr_glb_i     (wr_glb),
      .wr_queue_i   (wr_queue),
      .sts_i        (qmgr_csr_sts_i),
      .err_irq_set_i(err_irq_set),
      .coal_cq_set_i(coal_cq_set),
      .ctrl_o       (csr_qmgr_ctrl_o),
      .abort_o      (csr_abort_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue registers
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] wr_irq_coal;  // IRQ_COAL write
  logic [NumQueues-1:0] qerr_clear;  // QERR write of 1 to CFG_REFUSED
  logic [NumQueues-1:0] q_restart;  // RESTART pulses, as the queue manager sees them

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    hce_csr_queue #(
        .QueueIdx(q)
    ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wr_i          (wr),
        .wr_queue_i    (wr_queue),
        .lock_qcfg_i   (cfg_lock[CFG_LOCK_QCFG]),
        .qctrl_locked_o(wr_qctrl_locked[q]),
        .cfg_refused_o (cfg_refuse[q]),
        .wr_irq_coal_o (wr_irq_coal[q]),
        .qerr_clear_o  (qerr_clear[q]),
        .sts_i         (qmgr_csr_sts_i[q]),
        .cfg_o         (csr_qmgr_cfg_o[q]),
        .cmd_o         (csr_qmgr_cmd_o[q])
    );

    assign q_restart[q] = csr_qmgr_cmd_o[q].restart;
  end

  // ---------------------------------------------------------------------------------------------
  // Error causes behind the error interrupt (CSR periphery specification, "Error causes")
  // ---------------------------------------------------------------------------------------------
  logic                 key_refused;  // a key command refused here or by the key store
  logic          [ 7:0] err_event;
  logic                 err_wr_refused;  // this cycle's write was refused
  logic                 err_rd_refused;  // this cycle's read was refused
  logic          [31:0] err_enable_merged;
  logic          [31:0] wr_ones;  // bits written with 1
  csr_glb_view_t        glb_view;

  assign err_wr_refused = wr_refuse != '0;
  assign err_rd_refused = rd_refuse != '0;
  assign wr_ones = strb_ones(wr.data, wr.strb);
  assign err_enable_merged = strb_merge(32'(glb_view.err_enable), wr.data, wr.strb);

  // Bits in err_cause_e order (checked at elaboration below); RAS is the RAS unit's pulse for a
  // RAS_CAUSE bit that RAS_CAUSE_EN enables.
  if (int'(ERR_CAUSE_CPL) != 0 || int'(ERR_CAUSE_CPL_FAIL) != 1 || int'(ERR_CAUSE_RAS) != 2 ||
      int'(ERR_CAUSE_DECODE) != 3 || int'(ERR_CAUSE_PROT) != 4 || int'(ERR_CAUSE_LOCKED) != 5 ||
      int'(ERR_CAUSE_KEY) != 6 || int'(ERR_CAUSE_KEY_USE) != 7) begin : gen_err_cause_check
    $error("hce_csr: ERR_CAUSE bits are not in err_cause_e order");
  end

  assign err_event = {
    qmgr_csr_glb_i.rec.sts_key,
    key_refused || key_port_ref_i,
    wr_refuse.locked,
    wr_refuse.prot || rd_refuse.prot,
    wr_refuse.decode || rd_refuse.decode,
    ras_err_i,
    cpl_fail_i,
    qmgr_csr_glb_i.rec.sts_err
  };

  hce_csr_err u_err (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .event_i        (err_event),
      .refused_i      (err_wr_refused || err_rd_refused),
      .refused_write_i(err_wr_refused),
      .refused_prot_i (err_wr_refused ? wr.prot : rd.prot),
      .refused_addr_i (err_wr_refused ? {wr.addr, 2'b00} : {rd.addr, 2'b00}),
      .wr_cause_i     (wr_glb && (wr.addr[9:2] == ADDR_ERR_CAUSE[9:2])),
      .wr_enable_i    (wr_glb && (wr.addr[9:2] == ADDR_ERR_CAUSE_EN[9:2])),
      .wr_data_i      ((wr.addr[9:2] == ADDR_ERR_CAUSE[9:2]) ? wr_ones : err_enable_merged),
      .cause_o        (glb_view.err_cause),
      .enable_o       (glb_view.err_enable),
      .addr_o         (glb_view.err_addr),
      .irq_err_set_o  (err_irq_set)
  );

  assign glb_view.cfg_lock = cfg_lock;

  // ---------------------------------------------------------------------------------------------
  // Key range: staging registers, KEY_CMD, KEY_STATUS and the slot maps
  // ---------------------------------------------------------------------------------------------
  logic [31:0] key_value;  // KEY_STATUS and the slot maps

  hce_csr_key #(
      .NumKeys(NumKeys)
  ) u_key (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr_key),
      .wr_off_i       (wr.addr[7:2]),
      .wr_data_i      (wr.data),
      .wr_strb_i      (wr.strb),
      .wr_refused_o   (wr_key_refused),
      .rd_off_i       (rd.addr[7:2]),
      .rd_value_o     (key_value),
      .key_csr_off_i  (cfg_lock[CFG_LOCK_KEY_CSR]),
      .csr_key_valid_o(csr_key_valid_o),
      .csr_key_ready_i(csr_key_ready_i),
      .csr_key_o      (csr_key_o),
      .key_done_i     (key_csr_done_i),
      .key_done_rpt_i (key_csr_rpt_i),
      .slot_valid_i   (key_valid_map_i),
      .slot_locked_i  (key_lock_map_i),
      .refused_o      (key_refused)
  );

  // ---------------------------------------------------------------------------------------------
  // Queue error registers
  // ---------------------------------------------------------------------------------------------
  csr_queue_view_t [NumQueues-1:0]       queue_view;
  logic            [NumQueues-1:0][31:0] qerr_value;
  logic            [NumQueues-1:0][31:0] fail_idx_value;
  logic            [NumQueues-1:0][31:0] coal_queue_value;

  hce_csr_qerr #(
      .NumQueues(NumQueues)
  ) u_qerr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cpl_fail_valid_i(cpl_csr_fail_valid_i),
      .cpl_fail_queue_i(cpl_csr_fail_queue_i),
      .cpl_fail_slot_i (cpl_csr_fail_slot_i),
      .cpl_fail_index_i(cpl_csr_fail_index_i),
      .cq_noroom_i     (qmgr_csr_cq_noroom_i[NumQueues-1:0]),
      .cfg_refused_i   (cfg_refuse),
      .clear_refused_i (qerr_clear),
      .restart_i       (q_restart),
      .qerr_o          (qerr_value),
      .fail_idx_o      (fail_idx_value)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_view
    assign queue_view[q].qerr     = qerr_value[q];
    assign queue_view[q].fail_idx = fail_idx_value[q];
    assign queue_view[q].irq_coal = coal_queue_value[q];
  end

  // ---------------------------------------------------------------------------------------------
  // RAS range: writes and reads of 0x100-0x1FF go to the RAS unit, which decodes them; its
  // read data is combinational from the registered read address, as the views here are.
  // ---------------------------------------------------------------------------------------------
  assign csr_ras_we_o    = wr_ok && (wr.addr[11:8] == RAS_RANGE);
  assign csr_ras_waddr_o = wr.addr[7:2];
  assign csr_ras_wdata_o = wr.data;
  assign csr_ras_wstrb_o = wr.strb;
  assign csr_ras_raddr_o = rd.addr[7:2];

  // ---------------------------------------------------------------------------------------------
  // Read decode and read-data multiplexer
  // ---------------------------------------------------------------------------------------------
  logic        perf_take;  // an allowed read of the counter range
  logic [31:0] perf_value;

  hce_csr_rdata #(
      .NumQueues     (NumQueues),
      .NumCores      (NumCores),
      .NumCtx        (NumCtx),
      .NumKeys       (NumKeys),
      .DataWidth     (DataWidth),
      .RdOutstanding (RdOutstanding),
      .WrOutstanding (WrOutstanding),
      .TreeStackDepth(TreeStackDepth)
  ) u_rdata (
      .rd_i        (rd),
      .refuse_o    (rd_refuse),
      .slverr_o    (rd_slverr),
      .value_o     (rd_value),
      .perf_take_o (perf_take),
      .ctrl_i      (csr_qmgr_ctrl_o),
      .glb_i       (glb_view),
      .cfg_i       (csr_qmgr_cfg_o),
      .queue_i     (queue_view),
      .sts_i       (qmgr_csr_sts_i),
      .irq_status_i(qmgr_csr_glb_i.irq_status),
      .idle_i      (idle_i),
      .key_value_i (key_value),
      .perf_value_i(perf_value),
      .ras_value_i (ras_csr_rdata_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt coalescing and performance counters (CSR periphery specification)
  // ---------------------------------------------------------------------------------------------
  hce_csr_coal #(
      .NumQueues(NumQueues)
  ) u_coal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_ctrl_i    (wr_glb && (wr.addr[9:2] == ADDR_COAL_CTRL[9:2])),
      .wr_queue_i   (wr_irq_coal),
      .wr_data_i    (wr.data),
      .wr_strb_i    (wr.strb),
      .ctrl_value_o (glb_view.coal_ctrl),
      .queue_value_o(coal_queue_value),
      .rec_irq_i    (qmgr_csr_glb_i.rec.irq[NumQueues-1:0]),
      .rec_err_i    (qmgr_csr_glb_i.rec.err[NumQueues-1:0]),
      .set_o        (coal_cq_set)
  );

  hce_csr_perf #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_perf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_ctrl_i       (wr_perf),
      .wr_data_i       (wr.data),
      .wr_strb_i       (wr.strb),
      .rd_off_i        (rd.addr[7:2]),
      .rd_take_i       (perf_take),
      .rd_value_o      (perf_value),
      .disp_stall_i    (disp_stall_i),
      .disp_pair_elig_i(disp_pair_elig_i),
      .disp_paired_i   (disp_paired_i),
      .disp_ctx_multi_i(disp_ctx_multi_i),
      .disp_ctx_res_i  (disp_ctx_res_i),
      .axi_rd_stall_i  (axi_rd_stall_i),
      .axi_wr_stall_i  (axi_wr_stall_i),
      .rec_done_i      (qmgr_csr_glb_i.rec.done[NumQueues-1:0]),
      .core_busy_i     (core_busy_i)
  );

  // Record reports and no-room levels of queues that are not built; fields no group reads.
  logic unused_csr;

  assign unused_csr = ^{qmgr_csr_glb_i.rec, qmgr_csr_cq_noroom_i, wr_ones[31:8], wr.high,
                        rd.held, rd.high, rd.prot, rd_refuse.locked};

endmodule

`default_nettype wire
