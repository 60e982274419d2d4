// Abacus-HCE top level.
//
// Function: the whole block for one shipped configuration: CSR block, queue manager, read DMA,
// dispatcher, write DMA and completion writer in aclk; one engine (framing unit, unified core,
// squeeze unit) per core in eclk, each behind an engine bridge of asynchronous FIFOs. Both
// resets are synchronized here (asynchronous assertion, synchronous deassertion).
// Latency: see the architecture specification, "Cycle budgets".
// Handshakes: AXI4 manager and AXI4-Lite subordinate as the AMBA AXI specification defines
// them; the key port is valid/ready; interrupts are levels.

`default_nettype none

module hce_top #(
    parameter hce_pkg::config_e Config = hce_pkg::CONFIG_DATACENTER_ROT,  // shipped configuration
    // Derived from the configuration
    localparam hce_pkg::cfg_t Cfg = hce_pkg::cfg_of(Config),
    localparam int unsigned DataWidth = Cfg.axi_data_w,
    localparam int unsigned NumQueues = Cfg.num_queues
) (
    // Clocks and resets
    input  wire logic                           aclk_i,            // bus clock
    input  wire logic                           arst_ni,           // bus reset, active low
    input  wire logic                           eclk_i,            // engine clock
    input  wire logic                           erst_ni,           // engine reset, active low
    // AXI4 manager: write address
    output logic      [  hce_pkg::AXI_ID_W-1:0] m_axi_awid_o,
    output logic      [    hce_pkg::ADDR_W-1:0] m_axi_awaddr_o,
    output logic      [                    7:0] m_axi_awlen_o,
    output logic      [                    2:0] m_axi_awsize_o,
    output logic      [                    1:0] m_axi_awburst_o,
    output logic                                m_axi_awlock_o,
    output logic      [                    3:0] m_axi_awcache_o,
    output logic      [                    2:0] m_axi_awprot_o,
    output logic      [                    3:0] m_axi_awqos_o,
    output logic      [                    3:0] m_axi_awregion_o,
    output logic                                m_axi_awvalid_o,
    input  wire logic                           m_axi_awready_i,
    // AXI4 manager: write data
    output logic      [          DataWidth-1:0] m_axi_wdata_o,
    output logic      [        DataWidth/8-1:0] m_axi_wstrb_o,
    output logic                                m_axi_wlast_o,
    output logic                                m_axi_wvalid_o,
    input  wire logic                           m_axi_wready_i,
    // AXI4 manager: write response
    input  wire logic [  hce_pkg::AXI_ID_W-1:0] m_axi_bid_i,
    input  wire logic [                    1:0] m_axi_bresp_i,
    input  wire logic                           m_axi_bvalid_i,
    output logic                                m_axi_bready_o,
    // AXI4 manager: read address
    output logic      [  hce_pkg::AXI_ID_W-1:0] m_axi_arid_o,
    output logic      [    hce_pkg::ADDR_W-1:0] m_axi_araddr_o,
    output logic      [                    7:0] m_axi_arlen_o,
    output logic      [                    2:0] m_axi_arsize_o,
    output logic      [                    1:0] m_axi_arburst_o,
    output logic                                m_axi_arlock_o,
    output logic      [                    3:0] m_axi_arcache_o,
    output logic      [                    2:0] m_axi_arprot_o,
    output logic      [                    3:0] m_axi_arqos_o,
    output logic      [                    3:0] m_axi_arregion_o,
    output logic                                m_axi_arvalid_o,
    input  wire logic                           m_axi_arready_i,
    // AXI4 manager: read data
    input  wire logic [  hce_pkg::AXI_ID_W-1:0] m_axi_rid_i,
    input  wire logic [          DataWidth-1:0] m_axi_rdata_i,
    input  wire logic [                    1:0] m_axi_rresp_i,
    input  wire logic                           m_axi_rlast_i,
    input  wire logic                           m_axi_rvalid_i,
    output logic                                m_axi_rready_o,
    // AXI4-Lite subordinate: CSRs
    input  wire logic                           s_axil_awvalid_i,
    output logic                                s_axil_awready_o,
    input  wire logic [                   11:0] s_axil_awaddr_i,
    input  wire logic [                    2:0] s_axil_awprot_i,
    input  wire logic                           s_axil_wvalid_i,
    output logic                                s_axil_wready_o,
    input  wire logic [                   31:0] s_axil_wdata_i,
    input  wire logic [                    3:0] s_axil_wstrb_i,
    output logic                                s_axil_bvalid_o,
    input  wire logic                           s_axil_bready_i,
    output logic      [                    1:0] s_axil_bresp_o,
    input  wire logic                           s_axil_arvalid_i,
    output logic                                s_axil_arready_o,
    input  wire logic [                   11:0] s_axil_araddr_i,
    input  wire logic [                    2:0] s_axil_arprot_i,
    output logic                                s_axil_rvalid_o,
    input  wire logic                           s_axil_rready_i,
    output logic      [                   31:0] s_axil_rdata_o,
    output logic      [                    1:0] s_axil_rresp_o,
    // Key port from the SoC key manager (aclk)
    input  wire logic                           key_valid_i,
    output logic                                key_ready_o,
    input  wire logic [hce_pkg::KEY_SLOT_W-1:0] key_slot_i,
    input  wire logic [     hce_pkg::KEY_W-1:0] key_data_i,
    input  wire logic [ hce_pkg::KEY_LEN_W-1:0] key_len_i,
    input  wire logic [                   31:0] key_policy_i,
    input  wire logic [                    1:0] key_op_i,          // hce_pkg::key_op_e
    output logic                                key_done_o,        // pulse: operation done
    output logic      [                    2:0] key_done_code_o,   // hce_pkg::key_refuse_e
    output logic      [hce_pkg::KEY_SLOT_W-1:0] key_done_slot_o,
    // Interrupts (aclk levels)
    output logic      [          NumQueues-1:0] irq_cq_o,          // one per completion queue
    output logic                                irq_err_o          // error
);

  import hce_pkg::*;

  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned NumClients = 1 + 2 * NumCores;  // descriptor fetch, core lanes
  localparam int unsigned NumSources = 1 + NumCores;  // completion writer, cores
  localparam int unsigned KeepW = $clog2(DataWidth / 8 + 1);
  // Sizes of the top level's own choosing, named here rather than at the instances.
  localparam int unsigned CsrAddrW = 12;  // AXI4-Lite address bits: one 4 KiB register window
  localparam int unsigned PrefetchDepth = 4;  // descriptors prefetched per queue
  // Prefetch buffer reads per descriptor: one on the 128-bit bus, where the buffer's four RAMs
  // of 32 words are macros already; four on the 64-bit bus, so that two RAMs of 32 words fit
  // the macros, at three more cycles from grant to job (queue manager document, "Sizing").
  localparam int unsigned PrefetchReads = (DataWidth == 64) ? 4 : 1;
  // Completion records between intake and their last write's done: on the 64-bit bus (two
  // writes per record) twice the outstanding writes, which keeps every write slot busy with
  // records (write DMA document, "Sizing"); 8 on the 128-bit bus.
  localparam int unsigned CplPendDepth = (DataWidth == 64) ? 2 * Cfg.wr_outstanding : 8;
  // Error log records in RAM macros at Secure-boot (RAS unit document, "Sizing"); the
  // Datacenter-RoT log stays in flops as measured.
  localparam bit RasLogMacro = (Config == CONFIG_SECURE_BOOT);
  localparam int unsigned CoreMaxJobs = 2;  // jobs in flight per core lane (dispatcher, retire)
  localparam int unsigned PairWaitCycles = 64;  // longest wait of a lone dual-lane job
  localparam int unsigned PairWaitFetchCycles = 320;  // ... with a descriptor submitted
  // The engine runs a whole-core job, a pair, or a dual-lane job in a free lane beside the other
  // lane's job (LaneJobs): the core takes each lane's block words apart (a word ready per lane),
  // and the dispatcher offers one dual-lane job into one free lane.
  localparam bit EngLaneJobs = 1'b1;
  // Register stages on the dispatcher's job port ahead of its descriptor check (dispatcher
  // microarchitecture, "Dispatcher pipeline"): one where the queue manager reads a descriptor
  // in one buffer read and offers it through its job FIFO's bypass in the same cycle (the
  // 128-bit bus: Datacenter-RoT), where that read and the check do not fit one aclk cycle in
  // the whole-block netlist; none where the descriptor is collected over four reads into
  // registers (the 64-bit bus: Secure-boot), where they fit and the stage would only add area.
  localparam int unsigned DispInStages = (PrefetchReads == 1) ? 1 : 0;
  // Bridge FIFO depths: 2 x CoreMaxJobs headers, and the crossing round trip at one engine
  // beat per eclk cycle for data and returns (doc/disp.rst, "Engine bridge").
  localparam int unsigned BridgeJobDepth = 4;  // job headers per header crossing FIFO
  localparam int unsigned BridgeDatDepth = 8;  // engine beats per lane crossing FIFO
  localparam int unsigned BridgeRetDepth = 8;  // entries of the engine return crossing FIFO

  if (Config != CONFIG_DATACENTER_ROT && Config != CONFIG_SECURE_BOOT) begin : gen_cfg_check
    $error("hce_top: Config must be CONFIG_DATACENTER_ROT or CONFIG_SECURE_BOOT");
  end

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------
  logic a_rst_n;
  logic e_rst_n;

  hce_rst_sync u_arst_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .rst_no(a_rst_n)
  );

  hce_rst_sync u_erst_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .rst_no(e_rst_n)
  );

  // Engines and the eclk side of their bridges are reset by either domain's reset: the aclk
  // reset port has its own synchronizer in eclk, ANDed with the eclk reset. An aclk reset alone
  // therefore empties every crossing and holds the engines in reset until the bus side runs
  // (asserted with either port, released in eclk after both are released). Both inputs of
  // the AND are eclk flops released on eclk edges, so the release cannot glitch. The eclk side
  // of every RAS crossing is reset the same way: an injection command armed before a reset of
  // either domain is gone from eclk after it (an aclk reset clears ARM without a disarm word).
  logic                 e_arst_n;  // aclk reset port, synchronized to eclk
  logic                 eng_rst_n;
  logic [NumQueues-1:0] q_err_strobe;  // early error strobes to the queue manager, per queue
  logic [NumQueues-1:0] disp_ctx_hold;  // queues the dispatcher holds for a context slot

  hce_rst_sync u_eng_arst_sync (
      .clk_i (eclk_i),
      .rst_ni(arst_ni),
      .rst_no(e_arst_n)
  );

  assign eng_rst_n = e_rst_n && e_arst_n;

  // ---------------------------------------------------------------------------------------------
  // CSR block
  // ---------------------------------------------------------------------------------------------
  hce_csr_pkg::csr_ctrl_t                       csr_qmgr_ctrl;
  hce_csr_pkg::csr_queue_cfg_t  [NumQueues-1:0] csr_qmgr_cfg;
  hce_csr_pkg::csr_queue_cmd_t  [NumQueues-1:0] csr_qmgr_cmd;
  hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] qmgr_csr_sts;
  hce_csr_pkg::qmgr_glb_sts_t                   qmgr_csr_glb;
  logic                                         csr_abort;
  logic                                         block_idle;
  // CSR path of the key store (KEY_* registers)
  logic                                         csr_key_valid;
  logic                                         csr_key_ready;
  key_load_t                                    csr_key;
  logic                                         key_csr_done;
  key_done_t                                    key_csr_done_rpt;
  logic                         [ MAX_KEYS-1:0] key_slot_valid;
  logic                         [ MAX_KEYS-1:0] key_slot_locked;
  // Error event for ERR_CAUSE: key port refusals (lost records and the records' statuses come
  // with the queue manager's reports)
  logic                                         key_port_refused;

  // ---------------------------------------------------------------------------------------------
  // RAS unit signals: the CSR window, the injection commands and the error events
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PrefetchCodeW = DataWidth + secded_check_bits(DataWidth);
  localparam int unsigned RdbufCodeW = DataWidth + 2 + secded_check_bits(DataWidth + 2);
  localparam int unsigned WrbufCodeW = DataWidth + DataWidth / 8 + secded_check_bits(
      DataWidth + DataWidth / 8
  );
  // Event ports of the RAS unit: prefetch buffer, read buffer, read responses, write
  // responses, write response time-outs, each write source's burst buffer, each core's parity.
  localparam int unsigned EvPrefetch = 0;
  localparam int unsigned EvRdbuf = 1;
  localparam int unsigned EvRdAxi = 2;
  localparam int unsigned EvWrAxi = 3;
  localparam int unsigned EvWrTo = 4;
  localparam int unsigned EvWrbuf0 = 5;
  localparam int unsigned EvCore0 = EvWrbuf0 + NumSources;
  localparam int unsigned EvRdTo = EvCore0 + NumCores;  // read response time-outs
  localparam int unsigned EvKey = EvRdTo + 1;  // key store (crossed from eclk)
  localparam int unsigned EvCtx = EvKey + 1;  // context store (crossed from eclk)
  localparam int unsigned EvStack = EvCtx + 1;  // every core's node stack (crossed from eclk)
  localparam int unsigned EvCpl = EvStack + 1;  // failed completion-record writes
  localparam int unsigned EvEreset = EvCpl + 1;  // jobs ended by an engine-domain reset alone
  localparam int unsigned NumEv = EvEreset + 1;
  // Drop counts of the engine-side crossings, in the RAS unit's eng_drops_i.
  localparam int unsigned DropCore0 = 0;  // each core's parity crossing
  localparam int unsigned DropKey = DropCore0 + NumCores;  // key store
  localparam int unsigned DropCtx = DropKey + 1;  // context store
  localparam int unsigned DropStack = DropCtx + 1;  // every core's node stack
  localparam int unsigned NumDrop = DropStack + 1;

  // Failed completion-record writes (queue manager), for the CSR block's QERR and CPL_FAIL_IDX
  // and the RAS unit.
  logic                     cpl_csr_fail_valid;
  logic    [   QUEUE_W-1:0] cpl_csr_fail_queue;
  logic    [RING_IDX_W-1:0] cpl_csr_fail_slot;
  logic    [RING_IDX_W-1:0] cpl_csr_fail_index;
  status_e                  cpl_fail_status;
  logic    [ NumQueues-1:0] qmgr_csr_cq_noroom;
  logic                     wdma_b_ev_valid;
  logic                     wdma_to_ev_valid;
  logic    [NumSources-1:0] wdma_buf_ev_valid;

  // Class of a failed record write's event, from the write status.
  function automatic ras_class_e cpl_fail_class(status_e st);
    unique case (st)
      ST_WR_DECERR:  return RAS_CLASS_DECERR;
      ST_WR_TIMEOUT: return RAS_CLASS_TIMEOUT;
      ST_ECC_WRBUF:  return RAS_CLASS_UNCORR;
      default:       return RAS_CLASS_SLVERR;
    endcase
  endfunction

  logic                           csr_ras_we;
  logic       [              5:0] csr_ras_waddr;
  logic       [             31:0] csr_ras_wdata;
  logic       [              3:0] csr_ras_wstrb;
  logic       [              5:0] csr_ras_raddr;
  logic       [             31:0] ras_csr_rdata;
  logic       [        NumEv-1:0] ras_ev_valid;
  ras_event_t [        NumEv-1:0] ras_ev;
  ras_drops_t [      NumDrop-1:0] ras_eng_drops;  // reports dropped in eclk, per crossing
  logic                           ras_eng_log_corr;  // RAS_CTRL.LOG_CORR, to those crossings
  logic                           ras_irq_err;
  logic                           ras_prefetch_wr_en;
  logic       [PrefetchCodeW-1:0] ras_prefetch_wr_mask;
  logic                           ras_prefetch_rd_en;
  logic       [PrefetchCodeW-1:0] ras_prefetch_rd_mask;
  logic                           prefetch_ras_done;
  logic                           ras_rdbuf_wr_en;
  logic       [   RdbufCodeW-1:0] ras_rdbuf_wr_mask;
  logic                           ras_rdbuf_rd_en;
  logic       [   RdbufCodeW-1:0] ras_rdbuf_rd_mask;
  logic                           rdbuf_ras_done;
  logic                           ras_wrbuf_wr_en;
  logic       [   WrbufCodeW-1:0] ras_wrbuf_wr_mask;
  logic                           ras_wrbuf_rd_en;
  logic       [   WrbufCodeW-1:0] ras_wrbuf_rd_mask;
  logic                           wrbuf_ras_done;
  par_inj_t   [     NumCores-1:0] ras_core_par_inj;
  logic                           ras_to_tick;
  logic       [              7:0] ras_wr_limit;
  logic       [              4:0] wdma_ras_quar;
  logic                           wdma_ras_stuck;
  localparam int unsigned WrQuarW = $clog2(Cfg.wr_outstanding + 1);  // quarantined write slots

  assign wdma_ras_quar[4:WrQuarW] = '0;
  // Read response time-outs: the read DMA's limit, quarantined slots and no-room report.
  localparam int unsigned RdQuarW = $clog2(Cfg.rd_buf_bytes / (16 * DataWidth / 8) + 1);
  logic [7:0] ras_rd_limit;
  logic [4:0] rdma_ras_quar;
  logic       rdma_ras_stuck;

  if (RdQuarW < 5) begin : gen_rd_quar_pad
    assign rdma_ras_quar[4:RdQuarW] = '0;
  end
  logic [NumCores-1:0] core_ras_par_done;
  // Performance counter events: dispatcher, AXI4 manager stalls
  logic                disp_perf_stall;
  logic [         1:0] disp_perf_elig;
  logic [         1:0] disp_perf_paired;
  logic [        31:0] disp_ctx_multi;  // context affinity counters of the dispatcher
  logic [        31:0] disp_ctx_resident;
  logic                axi_rd_stall;
  logic                axi_wr_stall;
  logic [NumCores-1:0] core_busy;  // engine not idle, in aclk

  assign axi_rd_stall = m_axi_arvalid_o && !m_axi_arready_i;
  assign axi_wr_stall = (m_axi_awvalid_o && !m_axi_awready_i) ||
                        (m_axi_wvalid_o && !m_axi_wready_i);
  // Scrubbing: the prefetch buffer's scrubber is in the queue manager; the eclk RAMs'
  // scrubbers (context store, key store, node stacks) are in hce_ras_escrub below the engines.
  localparam int unsigned RAS_SCRUB_PREFETCH = 0;  // SCRUB_CTRL.ENABLE bit of the buffer
  localparam int unsigned RAS_SCRUB_CTX = 1;  // ... of the context store
  localparam int unsigned RAS_SCRUB_KEY = 2;  // ... of the key store
  localparam int unsigned RAS_SCRUB_STACK = 3;  // ... of every core's node stack
  logic [RAS_NUM_SCRUB-1:0] ras_scrub_enable;
  logic [             15:0] ras_scrub_interval;
  logic [RAS_NUM_SCRUB-1:0] scrub_ras_pass;
  logic [RAS_NUM_SCRUB-1:0] scrub_ras_fixed;

  hce_csr #(
      .NumQueues     (NumQueues),
      .NumCores      (NumCores),
      .NumCtx        (Cfg.num_ctx),
      .NumKeys       (Cfg.num_keys),
      .DataWidth     (DataWidth),
      .RdOutstanding (Cfg.rd_outstanding),
      .WrOutstanding (Cfg.wr_outstanding),
      .TreeStackDepth(Cfg.tree_stack_depth),
      .AddrWidth     (CsrAddrW)
  ) u_csr (
      .clk_i               (aclk_i),
      .rst_ni              (a_rst_n),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awprot_i     (s_axil_awprot_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arprot_i     (s_axil_arprot_i),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .csr_qmgr_ctrl_o     (csr_qmgr_ctrl),
      .csr_qmgr_cfg_o      (csr_qmgr_cfg),
      .csr_qmgr_cmd_o      (csr_qmgr_cmd),
      .qmgr_csr_sts_i      (qmgr_csr_sts),
      .qmgr_csr_glb_i      (qmgr_csr_glb),
      .csr_abort_o         (csr_abort),
      .idle_i              (block_idle),
      .csr_key_valid_o     (csr_key_valid),
      .csr_key_ready_i     (csr_key_ready),
      .csr_key_o           (csr_key),
      .key_csr_done_i      (key_csr_done),
      .key_csr_rpt_i       (key_csr_done_rpt),
      .key_valid_map_i     (key_slot_valid),
      .key_lock_map_i      (key_slot_locked),
      .cpl_fail_i          (cpl_csr_fail_valid),
      .ras_err_i           (ras_irq_err),
      .key_port_ref_i      (key_port_refused),
      // Failed completion-record writes and the completion rings' room (queue manager)
      .cpl_csr_fail_valid_i(cpl_csr_fail_valid),
      .cpl_csr_fail_queue_i(cpl_csr_fail_queue),
      .cpl_csr_fail_slot_i (cpl_csr_fail_slot),
      .cpl_csr_fail_index_i(cpl_csr_fail_index),
      .qmgr_csr_cq_noroom_i(MAX_QUEUES'(qmgr_csr_cq_noroom)),
      .csr_ras_we_o        (csr_ras_we),
      .csr_ras_waddr_o     (csr_ras_waddr),
      .csr_ras_wdata_o     (csr_ras_wdata),
      .csr_ras_wstrb_o     (csr_ras_wstrb),
      .csr_ras_raddr_o     (csr_ras_raddr),
      .ras_csr_rdata_i     (ras_csr_rdata),
      .disp_stall_i        (disp_perf_stall),
      .disp_pair_elig_i    (disp_perf_elig),
      .disp_paired_i       (disp_perf_paired),
      .disp_ctx_multi_i    (disp_ctx_multi),
      .disp_ctx_res_i      (disp_ctx_resident),
      .axi_rd_stall_i      (axi_rd_stall),
      .axi_wr_stall_i      (axi_wr_stall),
      .core_busy_i         (core_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Read DMA: client 0 descriptor fetch, client 1 + 2c + l core c lane l
  // ---------------------------------------------------------------------------------------------
  logic    [NumClients-1:0]                    rd_cmd_valid;
  logic    [NumClients-1:0]                    rd_cmd_ready;
  rd_cmd_t [NumClients-1:0]                    rd_cmd;
  logic    [NumClients-1:0]                    rd_out_valid;
  logic    [NumClients-1:0]                    rd_out_ready;
  logic    [NumClients-1:0][    DataWidth-1:0] rd_out_data;
  logic    [NumClients-1:0][        KeepW-1:0] rd_out_keep;
  logic    [NumClients-1:0]                    rd_out_last;
  logic    [NumClients-1:0]                    rd_out_poison;
  status_e [NumClients-1:0]                    rd_out_status;
  // Failing address of a poisoned beat (the descriptor fetch's is not used: the queue
  // manager's detail of a descriptor read error carries no address)
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NumClients-1:0][RD_ERR_ADDR_W-1:0] rd_out_err_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        rdma_idle;

  hce_rdma #(
      .DataWidth     (DataWidth),
      .NumOutstanding(Cfg.rd_outstanding),
      .BufBytes      (Cfg.rd_buf_bytes),
      .NumClients    (NumClients)
  ) u_rdma (
      .clk_i           (aclk_i),
      .rst_ni          (a_rst_n),
      .cmd_valid_i     (rd_cmd_valid),
      .cmd_ready_o     (rd_cmd_ready),
      .cmd_i           (rd_cmd),
      .out_valid_o     (rd_out_valid),
      .out_ready_i     (rd_out_ready),
      .out_data_o      (rd_out_data),
      .out_keep_o      (rd_out_keep),
      .out_last_o      (rd_out_last),
      .out_poison_o    (rd_out_poison),
      .out_status_o    (rd_out_status),
      .out_err_addr_o  (rd_out_err_addr),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_arregion_o(m_axi_arregion_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .ras_inj_wr_i    (ras_rdbuf_wr_en),
      .ras_inj_wmask_i (ras_rdbuf_wr_mask),
      .ras_inj_rd_i    (ras_rdbuf_rd_en),
      .ras_inj_rmask_i (ras_rdbuf_rd_mask),
      .ras_inj_done_o  (rdbuf_ras_done),
      .ras_buf_valid_o (ras_ev_valid[EvRdbuf]),
      .ras_buf_ev_o    (ras_ev[EvRdbuf]),
      .ras_axi_valid_o (ras_ev_valid[EvRdAxi]),
      .ras_axi_ev_o    (ras_ev[EvRdAxi]),
      .ras_to_tick_i   (ras_to_tick),
      .ras_rd_limit_i  (ras_rd_limit),
      .ras_rd_quar_o   (rdma_ras_quar[RdQuarW-1:0]),
      .ras_stuck_o     (rdma_ras_stuck),
      .ras_to_valid_o  (ras_ev_valid[EvRdTo]),
      .ras_to_ev_o     (ras_ev[EvRdTo]),
      .idle_o          (rdma_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Write DMA: source 0 completion writer, source 1 + c core c
  // ---------------------------------------------------------------------------------------------
  logic     [NumSources-1:0]                  wr_cmd_valid;
  logic     [NumSources-1:0]                  wr_cmd_ready;
  wr_cmd_t  [NumSources-1:0]                  wr_cmd;
  logic     [NumSources-1:0]                  wr_src_valid;
  logic     [NumSources-1:0]                  wr_src_ready;
  logic     [NumSources-1:0][    EBEAT_W-1:0] wr_src_data;
  logic     [NumSources-1:0][EKEEP_CNT_W-1:0] wr_src_keep;
  logic     [NumSources-1:0]                  wr_src_last;
  logic     [NumSources-1:0]                  wr_done_valid;
  logic     [NumSources-1:0]                  wr_done_ready;
  wr_done_t [NumSources-1:0]                  wr_done;
  logic                                       wdma_idle;

  hce_wdma #(
      .DataWidth     (DataWidth),
      .NumOutstanding(Cfg.wr_outstanding),
      .NumSources    (NumSources)
  ) u_wdma (
      .clk_i           (aclk_i),
      .rst_ni          (a_rst_n),
      .cmd_valid_i     (wr_cmd_valid),
      .cmd_ready_o     (wr_cmd_ready),
      .cmd_i           (wr_cmd),
      .src_valid_i     (wr_src_valid),
      .src_ready_o     (wr_src_ready),
      .src_data_i      (wr_src_data),
      .src_keep_i      (wr_src_keep),
      .src_last_i      (wr_src_last),
      .done_valid_o    (wr_done_valid),
      .done_ready_i    (wr_done_ready),
      .done_o          (wr_done),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awregion_o(m_axi_awregion_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .ras_inj_wr_i    (ras_wrbuf_wr_en),
      .ras_inj_wmask_i (ras_wrbuf_wr_mask),
      .ras_inj_rd_i    (ras_wrbuf_rd_en),
      .ras_inj_rmask_i (ras_wrbuf_rd_mask),
      .ras_inj_done_o  (wrbuf_ras_done),
      .ras_buf_valid_o (wdma_buf_ev_valid),
      .ras_buf_ev_o    (ras_ev[EvCore0-1:EvWrbuf0]),
      .ras_b_valid_o   (wdma_b_ev_valid),
      .ras_b_ev_o      (ras_ev[EvWrAxi]),
      .ras_to_tick_i   (ras_to_tick),
      .ras_wr_limit_i  (ras_wr_limit),
      .ras_wr_quar_o   (wdma_ras_quar[WrQuarW-1:0]),
      .ras_stuck_o     (wdma_ras_stuck),
      .ras_to_valid_o  (wdma_to_ev_valid),
      .ras_to_ev_o     (ras_ev[EvWrTo]),
      .idle_o          (wdma_idle)
  );

  // A completion record's failed write is logged once, by the queue manager's failure report
  // (EvCpl: the completion slot and the job's sq_index): the write DMA's own events of that
  // write (AXI_CPL response or time-out, an uncorrectable beat of source 0, the completion
  // writer's buffer) are not passed on, so each failed record counts and logs once.
  assign ras_ev_valid[EvWrAxi] = wdma_b_ev_valid && (ras_ev[EvWrAxi].err.src != RAS_SRC_AXI_CPL);
  assign ras_ev_valid[EvWrTo] = wdma_to_ev_valid && (ras_ev[EvWrTo].err.src != RAS_SRC_AXI_CPL);
  assign ras_ev_valid[EvWrbuf0] = wdma_buf_ev_valid[0] &&
      (ras_ev[EvWrbuf0].err.cls != RAS_CLASS_UNCORR);
  if (NumSources > 1) begin : gen_wrbuf_ev
    assign ras_ev_valid[EvCore0-1:EvWrbuf0+1] = wdma_buf_ev_valid[NumSources-1:1];
  end

  // The failure report as an error event: source AXI_CPL with the response's class, or WRBUF
  // UNCORR for an uncorrectable beat, the completion slot in the address field.
  logic       cpl_fail_ev_valid_q;
  ras_event_t cpl_fail_ev_q;

  always_ff @(posedge aclk_i or negedge a_rst_n) begin : cpl_fail_ev_reg
    if (!a_rst_n) begin
      cpl_fail_ev_valid_q <= 1'b0;
      cpl_fail_ev_q       <= '0;
    end else begin
      cpl_fail_ev_valid_q <= cpl_csr_fail_valid;
      if (cpl_csr_fail_valid) begin
        cpl_fail_ev_q <= '0;
        cpl_fail_ev_q.err.src       <= (cpl_fail_status == ST_ECC_WRBUF) ? RAS_SRC_WRBUF :
            RAS_SRC_AXI_CPL;
        cpl_fail_ev_q.err.cls <= cpl_fail_class(cpl_fail_status);
        cpl_fail_ev_q.err.job_valid <= 1'b1;
        cpl_fail_ev_q.err.queue <= cpl_csr_fail_queue;
        cpl_fail_ev_q.err.addr <= RAS_ADDR_W'(cpl_csr_fail_slot);
        cpl_fail_ev_q.sq_index <= cpl_csr_fail_index;
      end
    end
  end

  assign ras_ev_valid[EvCpl] = cpl_fail_ev_valid_q;
  assign ras_ev[EvCpl]       = cpl_fail_ev_q;

  // ---------------------------------------------------------------------------------------------
  // Queue manager and completion writer
  // ---------------------------------------------------------------------------------------------
  logic                  qm_job_valid;
  logic                  qm_job_ready;
  job_t                  qm_job;
  logic                  cpl_valid;
  logic                  cpl_ready;
  job_id_t               cpl_id;
  logic                  key_acc_ready;  // the key store can take a completion's acceptance
  status_e               cpl_status;
  logic    [  LEN_W-1:0] cpl_out_bytes;
  logic    [  TAG_W-1:0] cpl_tag;
  logic    [        7:0] cpl_opcode;
  logic    [       31:0] cpl_detail;
  logic                  cplw_valid;
  logic                  cplw_ready;
  logic    [ ADDR_W-1:0] cplw_addr;
  cpl_t                  cplw_cpl;
  logic    [QUEUE_W-1:0] cplw_queue;
  logic                  cplw_done_valid;
  logic                  cplw_done_ready;
  logic    [QUEUE_W-1:0] cplw_done_queue;
  status_e               cplw_done_status;
  logic                  qmgr_idle;
  logic                  qmgr_disp_more;  // submitted descriptors not yet handed on

  hce_qmgr #(
      .NumQueues    (NumQueues),
      .DataWidth    (DataWidth),
      .PrefetchDepth(PrefetchDepth),
      .PrefetchReads(PrefetchReads)
  ) u_qmgr (
      .clk_i               (aclk_i),
      .rst_ni              (a_rst_n),
      .csr_qmgr_ctrl_i     (csr_qmgr_ctrl),
      .csr_qmgr_cfg_i      (csr_qmgr_cfg),
      .csr_qmgr_cmd_i      (csr_qmgr_cmd),
      .qmgr_csr_sts_o      (qmgr_csr_sts),
      .qmgr_csr_glb_o      (qmgr_csr_glb),
      .rdma_cmd_valid_o    (rd_cmd_valid[0]),
      .rdma_cmd_ready_i    (rd_cmd_ready[0]),
      .rdma_cmd_o          (rd_cmd[0]),
      .rdma_valid_i        (rd_out_valid[0]),
      .rdma_ready_o        (rd_out_ready[0]),
      .rdma_data_i         (rd_out_data[0]),
      .rdma_keep_i         (rd_out_keep[0]),
      .rdma_last_i         (rd_out_last[0]),
      .rdma_poison_i       (rd_out_poison[0]),
      .rdma_status_i       (rd_out_status[0]),
      .job_valid_o         (qm_job_valid),
      .job_ready_i         (qm_job_ready),
      .job_o               (qm_job),
      .cpl_valid_i         (cpl_valid),
      .cpl_ready_o         (cpl_ready),
      .cpl_id_i            (cpl_id),
      .cpl_status_i        (cpl_status),
      .cpl_out_bytes_i     (cpl_out_bytes),
      .cpl_tag_i           (cpl_tag),
      .cpl_opcode_i        (cpl_opcode),
      .cpl_detail_i        (cpl_detail),
      .key_acc_ready_i     (key_acc_ready),
      .err_strobe_i        (q_err_strobe),
      .disp_hold_i         (disp_ctx_hold),
      .cplw_valid_o        (cplw_valid),
      .cplw_ready_i        (cplw_ready),
      .cplw_addr_o         (cplw_addr),
      .cplw_cpl_o          (cplw_cpl),
      .cplw_queue_o        (cplw_queue),
      .cplw_done_valid_i   (cplw_done_valid),
      .cplw_done_ready_o   (cplw_done_ready),
      .cplw_done_queue_i   (cplw_done_queue),
      .cplw_done_status_i  (cplw_done_status),
      .cpl_csr_fail_valid_o(cpl_csr_fail_valid),
      .cpl_csr_fail_queue_o(cpl_csr_fail_queue),
      .cpl_csr_fail_slot_o (cpl_csr_fail_slot),
      .cpl_csr_fail_index_o(cpl_csr_fail_index),
      .cpl_fail_status_o   (cpl_fail_status),
      .qmgr_csr_cq_noroom_o(qmgr_csr_cq_noroom),
      .ras_inj_wr_i        (ras_prefetch_wr_en),
      .ras_inj_wmask_i     (ras_prefetch_wr_mask),
      .ras_inj_rd_i        (ras_prefetch_rd_en),
      .ras_inj_rmask_i     (ras_prefetch_rd_mask),
      .ras_inj_done_o      (prefetch_ras_done),
      .ras_ev_valid_o      (ras_ev_valid[EvPrefetch]),
      .ras_ev_o            (ras_ev[EvPrefetch]),
      .ras_irq_err_i       (ras_irq_err),
      .ras_scrub_en_i      (ras_scrub_enable[RAS_SCRUB_PREFETCH]),
      .ras_scrub_intvl_i   (ras_scrub_interval),
      .ras_scrub_pass_o    (scrub_ras_pass[RAS_SCRUB_PREFETCH]),
      .ras_scrub_fixed_o   (scrub_ras_fixed[RAS_SCRUB_PREFETCH]),
      .irq_cq_o            (irq_cq_o),
      .irq_err_o           (irq_err_o),
      .qmgr_disp_more_o    (qmgr_disp_more),
      .idle_o              (qmgr_idle)
  );

  hce_cpl_writer #(
      .PendDepth(CplPendDepth),
      .DataWidth(DataWidth)
  ) u_cpl_writer (
      .clk_i          (aclk_i),
      .rst_ni         (a_rst_n),
      .cpl_valid_i    (cplw_valid),
      .cpl_ready_o    (cplw_ready),
      .cpl_addr_i     (cplw_addr),
      .cpl_i          (cplw_cpl),
      .cpl_queue_i    (cplw_queue),
      .wr_cmd_valid_o (wr_cmd_valid[0]),
      .wr_cmd_ready_i (wr_cmd_ready[0]),
      .wr_cmd_o       (wr_cmd[0]),
      .wr_src_valid_o (wr_src_valid[0]),
      .wr_src_ready_i (wr_src_ready[0]),
      .wr_src_data_o  (wr_src_data[0]),
      .wr_src_keep_o  (wr_src_keep[0]),
      .wr_src_last_o  (wr_src_last[0]),
      .wr_done_valid_i(wr_done_valid[0]),
      .wr_done_ready_o(wr_done_ready[0]),
      .wr_done_i      (wr_done[0]),
      .done_valid_o   (cplw_done_valid),
      .done_ready_i   (cplw_done_ready),
      .done_queue_o   (cplw_done_queue),
      .done_status_o  (cplw_done_status)
  );

  // ---------------------------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------------------------
  logic [NumCores-1:0] br_job_valid;
  logic [NumCores-1:0] br_job_ready;
  eng_job_t br_job;
  logic [NumCores-1:0] br_out_valid;
  logic [NumCores-1:0] br_out_ready;
  ebeat_t [NumCores-1:0] br_out;
  logic [NumCores-1:0] br_sts_valid;
  logic [NumCores-1:0] br_sts_ready;
  eng_sts_t [NumCores-1:0] br_sts;
  logic [NumCores-1:0][1:0] br_rderr_valid;
  logic [NumCores-1:0][1:0] br_rderr_ready;
  status_e [NumCores-1:0][1:0] br_rderr_status;
  logic [NumCores-1:0][1:0][RD_ERR_ADDR_W-1:0] br_rderr_addr;
  logic [NumCores-1:0] br_idle;
  logic [NumCores-1:0] br_up;  // engine seen idle since the aclk reset
  logic [NumCores-1:0][1:0] br_abort;
  logic [NumCores-1:0][1:0] disp_rd_valid;
  logic [NumCores-1:0][1:0] disp_rd_ready;
  rd_cmd_t [1:0] disp_rd_cmd;
  logic disp_idle;

  // A queue is disabled when its CTRL.ENABLE falls: the dispatcher sends a queue abort to the
  // cores that hold its jobs, which end that queue's jobs only. Jobs of the queue not yet on a
  // core complete normally, as the queue manager's hand-over rule says.
  logic [NumQueues-1:0] q_enable_q;
  logic [MAX_QUEUES-1:0] q_disable;

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : gen_q_enable
    if (q < NumQueues) begin : gen_present
      always_ff @(posedge aclk_i or negedge a_rst_n) begin : enable_reg
        if (!a_rst_n) begin
          q_enable_q[q] <= 1'b0;
        end else begin
          q_enable_q[q] <= csr_qmgr_cfg[q].enable;
        end
      end
      assign q_disable[q] = q_enable_q[q] && !csr_qmgr_cfg[q].enable;
    end else begin : gen_absent
      assign q_disable[q] = 1'b0;
    end
  end

  logic        [NumCores-1:0][MAX_QUEUES-1:0] br_qabort;  // queue aborts, per core

  // Node stack spill words and their responses between the cores' spill paths and the retire
  // paths (hce_disp_spill, hce_disp_retire).
  logic        [NumCores-1:0]                 sp_valid;
  logic        [NumCores-1:0]                 sp_ready;
  logic        [NumCores-1:0][    ADDR_W-1:0] sp_addr;
  spill_beat_t [NumCores-1:0]                 sp_beat;
  logic        [NumCores-1:0]                 sp_done_valid;
  logic        [NumCores-1:0]                 sp_done_ready;
  status_e     [NumCores-1:0]                 sp_done_sts;
  logic        [NumCores-1:0]                 sp_busy;  // recovering from an eclk reset

  hce_disp #(
      .NumCores           (NumCores),
      .NumQueues          (Cfg.num_queues),
      .NumKeys            (Cfg.num_keys),
      .NumCtx             (Cfg.num_ctx),
      .MaxJobs            (CoreMaxJobs),
      .PairWaitCycles     (PairWaitCycles),
      .PairWaitFetchCycles(PairWaitFetchCycles),
      .LaneJobs           (EngLaneJobs),
      .InStages           (DispInStages)
  ) u_disp (
      .clk_i             (aclk_i),
      .rst_ni            (a_rst_n),
      .job_valid_i       (qm_job_valid),
      .job_ready_o       (qm_job_ready),
      .job_i             (qm_job),
      .eng_job_valid_o   (br_job_valid),
      .eng_job_ready_i   (br_job_ready),
      .eng_job_o         (br_job),
      .eng_out_valid_i   (br_out_valid),
      .eng_out_ready_o   (br_out_ready),
      .eng_out_i         (br_out),
      .eng_sts_valid_i   (br_sts_valid),
      .eng_sts_ready_o   (br_sts_ready),
      .eng_sts_i         (br_sts),
      .rderr_valid_i     (br_rderr_valid),
      .rderr_ready_o     (br_rderr_ready),
      .rderr_status_i    (br_rderr_status),
      .rderr_addr_i      (br_rderr_addr),
      .eng_abort_o       (br_abort),
      .eng_qabort_o      (br_qabort),
      .rd_cmd_valid_o    (disp_rd_valid),
      .rd_cmd_ready_i    (disp_rd_ready),
      .rd_cmd_o          (disp_rd_cmd),
      .wr_cmd_valid_o    (wr_cmd_valid[NumSources-1:1]),
      .wr_cmd_ready_i    (wr_cmd_ready[NumSources-1:1]),
      .wr_cmd_o          (wr_cmd[NumSources-1:1]),
      .wr_src_valid_o    (wr_src_valid[NumSources-1:1]),
      .wr_src_ready_i    (wr_src_ready[NumSources-1:1]),
      .wr_src_data_o     (wr_src_data[NumSources-1:1]),
      .wr_src_keep_o     (wr_src_keep[NumSources-1:1]),
      .wr_src_last_o     (wr_src_last[NumSources-1:1]),
      .wr_done_valid_i   (wr_done_valid[NumSources-1:1]),
      .wr_done_ready_o   (wr_done_ready[NumSources-1:1]),
      .wr_done_i         (wr_done[NumSources-1:1]),
      .spill_valid_i     (sp_valid),
      .spill_ready_o     (sp_ready),
      .spill_addr_i      (sp_addr),
      .spill_i           (sp_beat),
      .spill_done_valid_o(sp_done_valid),
      .spill_done_ready_i(sp_done_ready),
      .spill_done_sts_o  (sp_done_sts),
      .spill_busy_i      (sp_busy),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_id_o          (cpl_id),
      .cpl_status_o      (cpl_status),
      .cpl_out_bytes_o   (cpl_out_bytes),
      .cpl_tag_o         (cpl_tag),
      .cpl_opcode_o      (cpl_opcode),
      .cpl_detail_o      (cpl_detail),
      .ras_ereset_valid_o(ras_ev_valid[EvEreset]),
      .ras_ereset_o      (ras_ev[EvEreset]),
      .abort_i           (csr_abort),
      .queue_disable_i   (q_disable),
      .ring_more_i       (qmgr_disp_more),
      .ctx_hold_o        (disp_ctx_hold),
      .perf_stall_o      (disp_perf_stall),
      .perf_elig_o       (disp_perf_elig),
      .perf_paired_o     (disp_perf_paired),
      .ctx_multi_o       (disp_ctx_multi),
      .ctx_resident_o    (disp_ctx_resident),
      .idle_o            (disp_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Context store ports of each engine (the store itself is below the engines)
  // ---------------------------------------------------------------------------------------------
  logic                           [            NumCores-1:0]                 ctx_req_valid;
  logic                           [            NumCores-1:0]                 ctx_req_ready;
  ctx_req_t                       [            NumCores-1:0]                 ctx_req;
  logic                           [            NumCores-1:0]                 ctx_rsp_valid;
  ctx_rsp_t                       [            NumCores-1:0]                 ctx_rsp;
  logic                           [            NumCores-1:0]                 ctx_ecc_err;
  logic                           [            NumCores-1:0][CTX_ADDR_W-1:0] ctx_ecc_addr;
  logic                           [            NumCores-1:0]                 ctx_core_valid;
  hce_core_pkg::core_state_word_t [            NumCores-1:0]                 ctx_core_word;
  logic                           [            NumCores-1:0][LANE_IDX_W-1:0] ctx_core_rd_idx;
  logic                           [            NumCores-1:0]                 ctx_part_valid;
  ebeat_t                         [            NumCores-1:0]                 ctx_part;
  logic                           [            NumCores-1:0]                 ctx_tail_ready;
  logic                           [            NumCores-1:0]                 ctx_eng_idle;
  logic                           [          KEY_SLOT_W-1:0]                 ctx_key_gen_slot;
  logic                                                                      ctx_scrub_ready;
  logic                                                                      ctx_ras_err_valid;
  ctx_err_t                                                                  ctx_ras_err;
  logic                                                                      ctx_ras_err_job;
  logic                           [clog2_min1(NumCores)-1:0]                 ctx_ras_err_eng;
  localparam int unsigned CtxCodeW = CTX_WORD_W + secded_check_bits(CTX_WORD_W);
  logic                                e_ctx_inj_wr;
  logic     [CtxCodeW-1:0]             e_ctx_inj_wmask;
  logic                                e_ctx_inj_rd;
  logic     [CtxCodeW-1:0]             e_ctx_inj_rmask;
  logic                                e_ctx_inj_done;
  logic                                ctx_zero_done;
  logic     [NumCores-1:0]             ctx_rsp_ready;
  logic     [NumCores-1:0]             ctx_core_ready;
  logic     [NumCores-1:0][LANE_W-1:0] core_ctx_rd_data;
  logic     [NumCores-1:0]             core_ctx_rd_ok;
  logic     [NumCores-1:0]             ctx_part_ready;
  logic     [NumCores-1:0]             ctx_tail_valid;
  ebeat_t   [NumCores-1:0]             ctx_tail;
  logic     [NumCores-1:0]             ctx_abort;

  // ---------------------------------------------------------------------------------------------
  // Engines, each behind its bridge
  // ---------------------------------------------------------------------------------------------
  // Key requests of the engines and the key store's answers (eclk)
  logic     [NumCores-1:0]             e_key_req_valid;
  logic     [NumCores-1:0]             e_key_req_ready;
  key_req_t [NumCores-1:0]             e_key_req;
  logic     [NumCores-1:0]             e_key_rsp_valid;
  key_rsp_t                            e_key_rsp;
  logic     [NumCores-1:0]             e_key_zeroize;
  logic     [NumCores-1:0]             e_key_release;
  job_id_t  [NumCores-1:0]             e_key_release_id;
  logic     [NumCores-1:0]             e_key_out;
  job_id_t  [NumCores-1:0]             e_key_out_id;
  logic     [NumCores-1:0]             e_key_zero_sqz;
  job_id_t  [NumCores-1:0]             e_key_zero_id;
  logic     [NumCores-1:0]             e_key_end;
  job_id_t  [NumCores-1:0]             e_key_end_id;
  // The job in each engine's lane 0 (the lane of session parts and of chain and tree jobs):
  // the job that a context store or node stack read of that engine belongs to.
  job_id_t  [NumCores-1:0]             e_lane0_id;
  // Node stack of each core: injection, scrub port and error reports (eclk)
  localparam int unsigned StkCodeW = STK_WORD_W + secded_check_bits(STK_WORD_W);
  logic     [  NumCores-1:0]                 e_stk_inj_wr;  // per core: one core's access
  logic     [  StkCodeW-1:0]                 e_stk_inj_wmask;
  logic     [  NumCores-1:0]                 e_stk_inj_rd;
  logic     [  StkCodeW-1:0]                 e_stk_inj_rmask;
  logic     [  NumCores-1:0]                 e_stk_inj_done;
  logic     [  NumCores-1:0]                 e_stk_inj_wr_acc;  // node write in this cycle
  logic     [  NumCores-1:0]                 e_stk_inj_rd_acc;  // pop read in this cycle
  logic     [  NumCores-1:0]                 e_stk_scrub_ready;
  logic     [  NumCores-1:0]                 e_stk_scrub_req;
  logic     [  NumCores-1:0][STK_ADDR_W-1:0] e_stk_scrub_addr;
  logic                                      e_ctx_scrub_req;
  logic                                      ctx_scrub_held;
  logic     [CTX_ADDR_W-1:0]                 e_ctx_scrub_addr;
  logic                                      e_key_scrub_req;
  logic     [KEY_ADDR_W-1:0]                 e_key_scrub_addr;
  logic     [KEY_ADDR_W-1:0]                 e_key_err_addr;  // failing word of ST_ECC_KEY
  logic     [  NumCores-1:0]                 e_stk_err_valid;
  stk_err_t [  NumCores-1:0]                 e_stk_err;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    localparam int unsigned Lane0Client = RD_CLIENT_CORE0 + RD_CLIENTS_PER_CORE * c;
    localparam int unsigned Lane1Client = Lane0Client + 1;

    eng_job_t            e_job;
    logic                e_job_valid;
    logic                e_job_ready;
    logic          [1:0] e_dat_valid;
    logic          [1:0] e_dat_ready;
    ebeat_t        [1:0] e_dat;
    logic                e_out_valid;
    logic                e_out_ready;
    ebeat_t              e_out;
    logic                e_sts_valid;
    logic                e_sts_ready;
    eng_sts_t            e_sts;
    logic          [1:0] e_abort;
    logic                e_idle;
    par_inj_t            e_par_inj;  // register parity command from the RAS crossing
    logic                e_par_done;
    logic                e_par_err_valid;
    lane_par_err_t       e_par_err;
    logic                e_par_err_lost;  // a parity status left with no report
    logic                e_parity_err;  // any failing check (covered by e_par_err)

    // Node stack spill and refill of the core's tree job (eclk side, engine ports)
    logic                e_spill_valid;
    logic                e_spill_ready;
    spill_beat_t         e_spill;
    logic                e_spill_done_valid;
    status_e             e_spill_done_sts;
    logic                e_rf_req_valid;
    logic                e_rf_req_ready;
    rf_req_t             e_rf_req;
    logic                e_rf_dat_valid;
    logic                e_rf_dat_ready;
    rf_beat_t            e_rf_dat;
    // Refill reads on the lane 1 client (aclk)
    logic                rf_cmd_valid;
    rd_cmd_t             rf_cmd;
    logic                rf_mode;  // the lane 1 client's stream is the refills'
    logic                rf_rd_ready;
    logic                br_dat1_ready;  // the bridge's lane 1 input

    // Read commands of both lanes come from the dispatcher: lane 0 for whole-core jobs and the
    // lower lane of a pair, lane 1 for the upper lane. A tree job that may spill holds its core
    // (the dispatcher issues no other job to it until it ends), and its refill reads take the
    // lane 1 client meanwhile: its commands, and its stream while a refill read is outstanding.
    assign rd_cmd_valid[Lane0Client] = disp_rd_valid[c][0];
    assign disp_rd_ready[c][0]       = rd_cmd_ready[Lane0Client];
    assign rd_cmd[Lane0Client]       = disp_rd_cmd[0];
    assign rd_cmd_valid[Lane1Client] = rf_cmd_valid || disp_rd_valid[c][1];
    assign disp_rd_ready[c][1]       = rd_cmd_ready[Lane1Client] && !rf_cmd_valid;
    assign rd_cmd[Lane1Client]       = rf_cmd_valid ? rf_cmd : disp_rd_cmd[1];
    assign rd_out_ready[Lane1Client] = rf_mode ? rf_rd_ready : br_dat1_ready;

    hce_disp_spill #(
        .DataWidth(DataWidth),
        .CoreIndex(c)
    ) u_spill (
        .aclk_i              (aclk_i),
        .arst_ni             (a_rst_n),
        .a_job_fire_i        (br_job_valid[c] && br_job_ready[c]),
        .a_job_i             (br_job),
        .a_spill_valid_o     (sp_valid[c]),
        .a_spill_ready_i     (sp_ready[c]),
        .a_spill_addr_o      (sp_addr[c]),
        .a_spill_o           (sp_beat[c]),
        .a_spill_done_valid_i(sp_done_valid[c]),
        .a_spill_done_ready_o(sp_done_ready[c]),
        .a_spill_done_sts_i  (sp_done_sts[c]),
        .a_rd_cmd_valid_o    (rf_cmd_valid),
        .a_rd_cmd_ready_i    (rd_cmd_ready[Lane1Client]),
        .a_rd_cmd_o          (rf_cmd),
        .a_rd_mode_o         (rf_mode),
        .a_rd_valid_i        (rd_out_valid[Lane1Client] && rf_mode),
        .a_rd_ready_o        (rf_rd_ready),
        .a_rd_data_i         (rd_out_data[Lane1Client]),
        .a_rd_keep_i         (rd_out_keep[Lane1Client]),
        .a_rd_last_i         (rd_out_last[Lane1Client]),
        .a_rd_poison_i       (rd_out_poison[Lane1Client]),
        .a_rd_status_i       (rd_out_status[Lane1Client]),
        .a_busy_o            (sp_busy[c]),
        .eclk_i              (eclk_i),
        .erst_ni             (eng_rst_n),
        .e_spill_valid_i     (e_spill_valid),
        .e_spill_ready_o     (e_spill_ready),
        .e_spill_i           (e_spill),
        .e_spill_done_valid_o(e_spill_done_valid),
        .e_spill_done_sts_o  (e_spill_done_sts),
        .e_rf_req_valid_i    (e_rf_req_valid),
        .e_rf_req_ready_o    (e_rf_req_ready),
        .e_rf_req_i          (e_rf_req),
        .e_rf_dat_valid_o    (e_rf_dat_valid),
        .e_rf_dat_ready_i    (e_rf_dat_ready),
        .e_rf_dat_o          (e_rf_dat)
    );

    logic [MAX_QUEUES-1:0] e_qabort;  // queue aborts to the engine

    hce_eng_bridge #(
        .DataWidth(DataWidth),
        .CoreIndex(c),
        .JobDepth (BridgeJobDepth),
        .DatDepth (BridgeDatDepth),
        .RetDepth (BridgeRetDepth)
    ) u_bridge (
        .aclk_i          (aclk_i),
        .arst_ni         (a_rst_n),
        .a_job_valid_i   (br_job_valid[c]),
        .a_job_ready_o   (br_job_ready[c]),
        .a_job_i         (br_job),
        .a_dat_valid_i   ({rd_out_valid[Lane1Client] && !rf_mode, rd_out_valid[Lane0Client]}),
        .a_dat_ready_o   ({br_dat1_ready, rd_out_ready[Lane0Client]}),
        .a_dat_data_i    ({rd_out_data[Lane1Client], rd_out_data[Lane0Client]}),
        .a_dat_keep_i    ({rd_out_keep[Lane1Client], rd_out_keep[Lane0Client]}),
        .a_dat_last_i    ({rd_out_last[Lane1Client], rd_out_last[Lane0Client]}),
        .a_dat_poison_i  ({rd_out_poison[Lane1Client], rd_out_poison[Lane0Client]}),
        .a_dat_status_i  ({rd_out_status[Lane1Client], rd_out_status[Lane0Client]}),
        .a_dat_err_addr_i({rd_out_err_addr[Lane1Client], rd_out_err_addr[Lane0Client]}),
        .a_rderr_valid_o (br_rderr_valid[c]),
        .a_rderr_ready_i (br_rderr_ready[c]),
        .a_rderr_status_o(br_rderr_status[c]),
        .a_rderr_addr_o  (br_rderr_addr[c]),
        .a_out_valid_o   (br_out_valid[c]),
        .a_out_ready_i   (br_out_ready[c]),
        .a_out_beat_o    (br_out[c]),
        .a_sts_valid_o   (br_sts_valid[c]),
        .a_sts_ready_i   (br_sts_ready[c]),
        .a_sts_o         (br_sts[c]),
        .a_abort_i       (br_abort[c]),
        .a_qabort_i      (br_qabort[c]),
        .a_idle_o        (br_idle[c]),
        .a_up_o          (br_up[c]),
        .eclk_i          (eclk_i),
        .erst_ni         (eng_rst_n),
        .e_job_valid_o   (e_job_valid),
        .e_job_ready_i   (e_job_ready),
        .e_job_o         (e_job),
        .e_dat_valid_o   (e_dat_valid),
        .e_dat_ready_i   (e_dat_ready),
        .e_dat_o         (e_dat),
        .e_out_valid_i   (e_out_valid),
        .e_out_ready_o   (e_out_ready),
        .e_out_i         (e_out),
        .e_sts_valid_i   (e_sts_valid),
        .e_sts_ready_o   (e_sts_ready),
        .e_sts_i         (e_sts),
        .e_abort_o       (e_abort),
        .e_qabort_o      (e_qabort),
        .e_idle_i        (e_idle),
        .e_key_valid_i   (e_key_rsp_valid[c]),
        .e_key_rsp_i     (e_key_rsp),
        .e_key_addr_i    (e_key_err_addr)
    );

    hce_engine #(
        .CoreIndex(c),
        .LaneJobs (EngLaneJobs)
    ) u_engine (
        .clk_i                (eclk_i),
        .rst_ni               (eng_rst_n),
        .job_valid_i          (e_job_valid),
        .job_ready_o          (e_job_ready),
        .job_i                (e_job),
        .dat_valid_i          (e_dat_valid),
        .dat_ready_o          (e_dat_ready),
        .dat_i                (e_dat),
        .key_req_valid_o      (e_key_req_valid[c]),
        .key_req_ready_i      (e_key_req_ready[c]),
        .key_req_o            (e_key_req[c]),
        .key_rsp_valid_i      (e_key_rsp_valid[c]),
        .key_rsp_i            (e_key_rsp),
        .key_zeroize_i        (e_key_zeroize[c]),
        .key_release_o        (e_key_release[c]),
        .key_release_id_o     (e_key_release_id[c]),
        .key_out_o            (e_key_out[c]),
        .key_out_id_o         (e_key_out_id[c]),
        .key_zero_sqz_i       (e_key_zero_sqz[c]),
        .key_zero_id_i        (e_key_zero_id[c]),
        .out_valid_o          (e_out_valid),
        .out_ready_i          (e_out_ready),
        .out_o                (e_out),
        .sts_valid_o          (e_sts_valid),
        .sts_ready_i          (e_sts_ready),
        .sts_o                (e_sts),
        .abort_i              (e_abort),
        .qabort_i             (e_qabort),
        .idle_o               (e_idle),
        // The core's zeroization is not driven (key store document, "Zeroization").
        .ctx_zeroize_i        (1'b0),
        // Every parity group, the bank's included, is injected through par_inj_i.
        .ras_inj_valid_i      (1'b0),
        .ras_inj_lane_i       ('0),
        .ras_parity_err_o     (e_parity_err),
        .par_inj_i            (e_par_inj),
        .par_done_o           (e_par_done),
        .par_err_valid_o      (e_par_err_valid),
        .par_err_o            (e_par_err),
        .par_err_lost_o       (e_par_err_lost),
        // Node stack: RAS injection, scrub requests and error reports
        .ras_stk_inj_wr_i     (e_stk_inj_wr[c]),
        .ras_stk_inj_wmask_i  (e_stk_inj_wmask),
        .ras_stk_inj_rd_i     (e_stk_inj_rd[c]),
        .ras_stk_inj_rmask_i  (e_stk_inj_rmask),
        .stk_ras_inj_done_o   (e_stk_inj_done[c]),
        .stk_ras_inj_wr_acc_o (e_stk_inj_wr_acc[c]),
        .stk_ras_inj_rd_acc_o (e_stk_inj_rd_acc[c]),
        .ras_stk_scrub_valid_i(e_stk_scrub_req[c]),
        .ras_stk_scrub_ready_o(e_stk_scrub_ready[c]),
        .ras_stk_scrub_addr_i (e_stk_scrub_addr[c]),
        .stk_ras_err_valid_o  (e_stk_err_valid[c]),
        .stk_ras_err_o        (e_stk_err[c]),
        // Node stack spill and refill
        .spill_valid_o        (e_spill_valid),
        .spill_ready_i        (e_spill_ready),
        .spill_o              (e_spill),
        .spill_done_valid_i   (e_spill_done_valid),
        .spill_done_sts_i     (e_spill_done_sts),
        .rf_req_valid_o       (e_rf_req_valid),
        .rf_req_ready_i       (e_rf_req_ready),
        .rf_req_o             (e_rf_req),
        .rf_dat_valid_i       (e_rf_dat_valid),
        .rf_dat_ready_o       (e_rf_dat_ready),
        .rf_dat_i             (e_rf_dat),
        .ctx_req_valid_o      (ctx_req_valid[c]),
        .ctx_req_ready_i      (ctx_req_ready[c]),
        .ctx_req_o            (ctx_req[c]),
        .ctx_rsp_valid_i      (ctx_rsp_valid[c]),
        .ctx_rsp_ready_o      (ctx_rsp_ready[c]),
        .ctx_rsp_i            (ctx_rsp[c]),
        .ctx_ecc_i            (ctx_ecc_err[c]),
        .ctx_core_valid_i     (ctx_core_valid[c]),
        .ctx_core_ready_o     (ctx_core_ready[c]),
        .ctx_core_word_i      (ctx_core_word[c]),
        .ctx_rd_idx_i         (ctx_core_rd_idx[c]),
        .ctx_rd_data_o        (core_ctx_rd_data[c]),
        .ctx_rd_ok_o          (core_ctx_rd_ok[c]),
        .ctx_part_valid_i     (ctx_part_valid[c]),
        .ctx_part_ready_o     (ctx_part_ready[c]),
        .ctx_part_i           (ctx_part[c]),
        .ctx_tail_valid_o     (ctx_tail_valid[c]),
        .ctx_tail_o           (ctx_tail[c]),
        .ctx_abort_o          (ctx_abort[c])
    );

    // Each failing check of a pass is reported on par_err_*, which the RAS crossing takes.
    logic unused_parity_err;
    assign unused_parity_err = e_parity_err;

    // Parity injection command in and parity error event out, across the clock boundary.
    hce_ras_cdc #(
        .CoreIndex(c)
    ) u_ras_cdc (
        .aclk_i       (aclk_i),
        .arst_ni      (a_rst_n),
        .a_par_inj_i  (ras_core_par_inj[c]),
        .a_par_done_o (core_ras_par_done[c]),
        .a_ev_valid_o (ras_ev_valid[EvCore0+c]),
        .a_ev_o       (ras_ev[EvCore0+c]),
        .a_drops_o    (ras_eng_drops[DropCore0+c]),
        .eclk_i       (eclk_i),
        .erst_ni      (eng_rst_n),
        .e_inj_o      (e_par_inj),
        .e_done_i     (e_par_done),
        .e_err_valid_i(e_par_err_valid),
        .e_err_i      (e_par_err),
        .e_lost_i     (e_par_err_lost)
    );

    // A job ends for the key store when its status leaves the engine.
    assign e_key_end[c]    = e_sts_valid && e_sts_ready;
    assign e_key_end_id[c] = e_sts.id;

    // The session control and the chain and tree sequencer take no other header while their
    // job runs, so the last lane-0 header names the job whose session control or sequencer
    // reads the context store or the node stack.
    always_ff @(posedge eclk_i or negedge eng_rst_n) begin : e_lane0_id_reg
      if (!eng_rst_n) begin
        e_lane0_id[c] <= '0;
      end else if (e_job_valid && e_job_ready && !e_job.lane) begin
        e_lane0_id[c] <= e_job.id;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Key store: load port and CSR path in aclk, slots and key requests in eclk
  // ---------------------------------------------------------------------------------------------
  logic                      key_scrub_ready;
  logic                      key_ras_err_valid;
  key_err_t                  key_ras_err;
  logic        [QUEUE_W-1:0] key_ras_err_queue;
  key_gen_t                  key_ctx_gen;
  key_refuse_e               key_done_reason;

  localparam int unsigned KeyCodeW = KEY_WORD_W + secded_check_bits(KEY_WORD_W);
  ras_inj_t                  ras_key_inj;  // INJ_KEY command (aclk level)
  logic                      key_ras_done;  // aclk pulse: the injected access was taken
  logic                      e_key_inj_wr;
  logic     [  KeyCodeW-1:0] e_key_inj_wmask;
  logic                      e_key_inj_rd;
  logic     [  KeyCodeW-1:0] e_key_inj_rmask;
  logic                      e_key_inj_done;
  logic     [RING_IDX_W-1:0] key_ras_err_index;  // fetch's submission index of an error

  // The key store numbers every completion the queue manager accepts and every record's done
  // report; between the two are at most the queue manager's completion path (its input slice
  // and output register, three records), the completion writer's pending FIFO and its
  // two-entry done slice. The queue manager accepts a completion only while the key store's
  // crossing of acceptances has room (key_acc_ready, a flop in the key store), so that the
  // dispatcher's completion ready stays an AND of two flops. Its eclk
  // side is reset with the engines (either domain's reset), so that the engines' key requests,
  // the user and retiring registers and the slots restart with the engines that use them.
  hce_keys #(
      .NumKeys  (Cfg.num_keys),
      .NumCores (NumCores),
      .NumQueues(NumQueues),
      .RecPend  (CplPendDepth + 5)
  ) u_keys (
      .aclk_i               (aclk_i),
      .arst_ni              (a_rst_n),
      .eclk_i               (eclk_i),
      .erst_ni              (eng_rst_n),
      .key_valid_i          (key_valid_i),
      .key_ready_o          (key_ready_o),
      .key_op_i             (key_op_e'(key_op_i)),
      .key_slot_i           (key_slot_i),
      .key_data_i           (key_data_i),
      .key_len_i            (key_len_i),
      .key_policy_i         (key_policy_t'(key_policy_i)),
      .key_done_o           (key_done_o),
      .key_done_code_o      (key_done_reason),
      .key_done_slot_o      (key_done_slot_o),
      .csr_key_valid_i      (csr_key_valid),
      .csr_key_ready_o      (csr_key_ready),
      .csr_key_i            (csr_key),
      .key_csr_done_o       (key_csr_done),
      .key_csr_done_rpt_o   (key_csr_done_rpt),
      .key_slot_valid_o     (key_slot_valid),
      .key_slot_locked_o    (key_slot_locked),
      .cpl_accept_i         (cpl_valid && cpl_ready),
      .cpl_accept_id_i      (cpl_id),
      .cpl_accept_ready_o   (key_acc_ready),
      .rec_done_i           (cplw_done_valid && cplw_done_ready),
      .eng_key_req_valid_i  (e_key_req_valid),
      .key_eng_req_ready_o  (e_key_req_ready),
      .eng_key_req_i        (e_key_req),
      .key_eng_rsp_valid_o  (e_key_rsp_valid),
      .key_eng_rsp_o        (e_key_rsp),
      .key_eng_err_addr_o   (e_key_err_addr),
      .key_eng_zeroize_o    (e_key_zeroize),
      .key_eng_zero_sqz_o   (e_key_zero_sqz),
      .key_eng_zero_id_o    (e_key_zero_id),
      .eng_key_out_i        (e_key_out),
      .eng_key_out_id_i     (e_key_out_id),
      .eng_key_release_i    (e_key_release),
      .eng_key_release_id_i (e_key_release_id),
      .eng_key_end_i        (e_key_end),
      .eng_key_end_id_i     (e_key_end_id),
      // The context store's read of one slot's load count (keyed sessions).
      .ctx_key_gen_slot_i   (ctx_key_gen_slot),
      .key_ctx_gen_o        (key_ctx_gen),
      // RAS unit: error reports and injection through hce_ras_ram_cdc; scrub reads from the
      // eclk scrubbers (hce_ras_escrub).
      .ras_key_scrub_valid_i(e_key_scrub_req),
      .ras_key_scrub_ready_o(key_scrub_ready),
      .ras_key_scrub_addr_i (e_key_scrub_addr),
      .key_ras_err_valid_o  (key_ras_err_valid),
      .key_ras_err_o        (key_ras_err),
      .key_ras_err_queue_o  (key_ras_err_queue),
      .key_ras_err_index_o  (key_ras_err_index),
      .ras_key_inj_wr_i     (e_key_inj_wr),
      .ras_key_inj_wmask_i  (e_key_inj_wmask),
      .ras_key_inj_rd_i     (e_key_inj_rd),
      .ras_key_inj_rmask_i  (e_key_inj_rmask),
      .key_ras_inj_done_o   (e_key_inj_done)
  );

  // Key store injection command in and error events out, across the clock boundary (one port:
  // its access strobes are tied high, the enable needs no selection).
  hce_ras_ram_cdc #(
      .CodeW   (KeyCodeW),
      .AddrW   (KEY_ADDR_W),
      .NumPorts(1),
      .Src     (RAS_SRC_KEY)
  ) u_ras_key_cdc (
      .aclk_i        (aclk_i),
      .arst_ni       (a_rst_n),
      .a_inj_i       (ras_key_inj),
      .a_inj_done_o  (key_ras_done),
      .a_ev_valid_o  (ras_ev_valid[EvKey]),
      .a_ev_o        (ras_ev[EvKey]),
      .a_drops_o     (ras_eng_drops[DropKey]),
      .a_log_corr_i  (ras_eng_log_corr),
      .eclk_i        (eclk_i),
      .erst_ni       (eng_rst_n),
      .e_inj_wr_acc_i(1'b1),
      .e_inj_rd_acc_i(1'b1),
      .e_inj_wr_o    (e_key_inj_wr),
      .e_inj_wmask_o (e_key_inj_wmask),
      .e_inj_rd_o    (e_key_inj_rd),
      .e_inj_rmask_o (e_key_inj_rmask),
      .e_inj_done_i  (e_key_inj_done),
      .e_err_valid_i (key_ras_err_valid),
      .e_err_uncorr_i(key_ras_err.uncorr),
      .e_err_scrub_i (key_ras_err.scrub),
      .e_err_addr_i  (key_ras_err.addr),
      .e_err_job_i   (1'b1),
      .e_err_queue_i (key_ras_err_queue),
      .e_err_index_i (key_ras_err_index)
  );

  assign key_done_code_o  = key_done_reason;

  // ---------------------------------------------------------------------------------------------
  // Error event for the CSR block's ERR_CAUSE: a key port operation refused. A record whose
  // write failed sets ERR_CAUSE.CPL_FAIL from the queue manager's failure report, the one event
  // that also feeds QERR, CPL_FAIL_IDX and the error log; a record with a status other than
  // ST_OK or a key-use status sets its cause when its write completes, from the queue
  // manager's record report.
  // ---------------------------------------------------------------------------------------------
  assign key_port_refused = key_done_o && (key_done_reason != KEY_REF_NONE);

  // Outputs of the ports whose units are not attached yet (context store, RAS unit).
  logic unused_key_store;

  assign unused_key_store = ^{key_ras_err.corr};

  // ---------------------------------------------------------------------------------------------
  // RAS unit
  // ---------------------------------------------------------------------------------------------
  // Not in this release, so tied here and listed in the README's known issues: the scrubbers
  // of the engine-clock RAMs (no pass or fixed report) and the queue manager's record-write
  // failure report.
  ras_inj_t ras_ctx_inj;  // INJ_CTX command (aclk level)
  logic     ctx_ras_done;  // aclk pulse: the injected context store access was taken
  ras_inj_t ras_stk_inj;  // INJ_STACK command (aclk level), to every core's node stack
  logic     stk_ras_done;  // aclk pulse: the injected node stack access was taken

  hce_ras #(
      .NumCores     (NumCores),
      .NumEv        (NumEv),
      .NumDrop      (NumDrop),
      .PrefetchCodeW(PrefetchCodeW),
      .RdbufCodeW   (RdbufCodeW),
      .WrbufCodeW   (WrbufCodeW),
      .LogMacro     (RasLogMacro)
  ) u_ras (
      .clk_i                 (aclk_i),
      .rst_ni                (a_rst_n),
      .csr_ras_we_i          (csr_ras_we),
      .csr_ras_waddr_i       (csr_ras_waddr),
      .csr_ras_wdata_i       (csr_ras_wdata),
      .csr_ras_wstrb_i       (csr_ras_wstrb),
      .csr_ras_raddr_i       (csr_ras_raddr),
      .ras_csr_rdata_o       (ras_csr_rdata),
      .ev_valid_i            (ras_ev_valid),
      .ev_i                  (ras_ev),
      .cpl_fail_i            (cpl_csr_fail_valid),
      .axi_stuck_i           (wdma_ras_stuck || rdma_ras_stuck),
      .eng_drops_i           (ras_eng_drops),
      .ras_prefetch_wr_en_o  (ras_prefetch_wr_en),
      .ras_prefetch_wr_mask_o(ras_prefetch_wr_mask),
      .ras_prefetch_rd_en_o  (ras_prefetch_rd_en),
      .ras_prefetch_rd_mask_o(ras_prefetch_rd_mask),
      .prefetch_ras_done_i   (prefetch_ras_done),
      .ras_rdbuf_wr_en_o     (ras_rdbuf_wr_en),
      .ras_rdbuf_wr_mask_o   (ras_rdbuf_wr_mask),
      .ras_rdbuf_rd_en_o     (ras_rdbuf_rd_en),
      .ras_rdbuf_rd_mask_o   (ras_rdbuf_rd_mask),
      .rdbuf_ras_done_i      (rdbuf_ras_done),
      .ras_wrbuf_wr_en_o     (ras_wrbuf_wr_en),
      .ras_wrbuf_wr_mask_o   (ras_wrbuf_wr_mask),
      .ras_wrbuf_rd_en_o     (ras_wrbuf_rd_en),
      .ras_wrbuf_rd_mask_o   (ras_wrbuf_rd_mask),
      .wrbuf_ras_done_i      (wrbuf_ras_done),
      .ras_ctx_inj_o         (ras_ctx_inj),
      .ctx_ras_done_i        (ctx_ras_done),
      .ras_key_inj_o         (ras_key_inj),
      .key_ras_done_i        (key_ras_done),
      .ras_stack_inj_o       (ras_stk_inj),
      .stack_ras_done_i      (stk_ras_done),
      .ras_core_par_inj_o    (ras_core_par_inj),
      .core_ras_par_done_i   (core_ras_par_done),
      .ras_eng_log_corr_o    (ras_eng_log_corr),
      .ras_scrub_enable_o    (ras_scrub_enable),
      .ras_scrub_interval_o  (ras_scrub_interval),
      .scrub_ras_pass_i      (scrub_ras_pass),
      .scrub_ras_fixed_i     (scrub_ras_fixed),
      .ras_to_tick_o         (ras_to_tick),
      .ras_rd_limit_o        (ras_rd_limit),
      .ras_wr_limit_o        (ras_wr_limit),
      .rdma_ras_quar_i       (rdma_ras_quar),
      .wdma_ras_quar_i       (wdma_ras_quar),
      .ras_irq_err_o         (ras_irq_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Early error strobes to the queue manager: an engine status taken by a core's retire path
  // whose status, or whose stream's read error, is not ST_OK decides an error completion of
  // that job's queue in this cycle (programming guide, "Halt or continue").
  // ---------------------------------------------------------------------------------------------
  always_comb begin : err_strobe_map
    q_err_strobe = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (br_sts_valid[c] && br_sts_ready[c] && (br_sts[c].id.queue == QUEUE_W'(q)) &&
            ((br_sts[c].status != ST_OK) ||
             (br_rderr_status[c][br_sts[c].lane] != ST_OK))) begin
          q_err_strobe[q] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Context store (eclk): the saved sessions of every engine, in one SECDED RAM
  // ---------------------------------------------------------------------------------------------
  // Each engine's session control (hce_pad_sess) and core are attached here; the dispatcher
  // sends every part of a multi-part session to core 0 (hce_disp_win).
  // Reset with the engines (either domain's reset): its engine ports restart with the engines
  // whose transfers they serve, and a reset of the bus domain alone, which forgets the
  // dispatcher's slot table, empties every slot as the engine-domain reset does.
  hce_ctx #(
      .NumEng(NumCores),
      .NumCtx(Cfg.num_ctx)
  ) u_ctx (
      .clk_i                (eclk_i),
      .rst_ni               (eng_rst_n),
      .eng_ctx_req_valid_i  (ctx_req_valid),
      .eng_ctx_req_ready_o  (ctx_req_ready),
      .eng_ctx_req_i        (ctx_req),
      .ctx_eng_rsp_valid_o  (ctx_rsp_valid),
      .ctx_eng_rsp_ready_i  (ctx_rsp_ready),
      .ctx_eng_rsp_o        (ctx_rsp),
      .ctx_eng_ecc_err_o    (ctx_ecc_err),
      .ctx_eng_ecc_addr_o   (ctx_ecc_addr),
      .ctx_core_valid_o     (ctx_core_valid),
      .ctx_core_ready_i     (ctx_core_ready),
      .ctx_core_word_o      (ctx_core_word),
      .ctx_core_rd_idx_o    (ctx_core_rd_idx),
      .core_ctx_rd_data_i   (core_ctx_rd_data),
      .core_ctx_rd_ok_i     (core_ctx_rd_ok),
      .ctx_pad_part_valid_o (ctx_part_valid),
      .ctx_pad_part_ready_i (ctx_part_ready),
      .ctx_pad_part_o       (ctx_part),
      .pad_ctx_tail_valid_i (ctx_tail_valid),
      .pad_ctx_tail_ready_o (ctx_tail_ready),
      .pad_ctx_tail_i       (ctx_tail),
      .eng_ctx_abort_i      (ctx_abort),
      .ctx_eng_idle_o       (ctx_eng_idle),
      // The key store's load count of the slot named by ctx_key_gen_slot.
      .ctx_key_gen_slot_o   (ctx_key_gen_slot),
      .key_ctx_gen_i        (key_ctx_gen),
      // The RAS unit attaches its scrubber, error log and injection levels here.
      .ras_ctx_scrub_valid_i(e_ctx_scrub_req),
      .ras_ctx_scrub_ready_o(ctx_scrub_ready),
      .ras_ctx_scrub_held_o (ctx_scrub_held),
      .ras_ctx_scrub_i      (ctx_scrub_req_t'(e_ctx_scrub_addr)),
      .ctx_ras_err_valid_o  (ctx_ras_err_valid),
      .ctx_ras_err_o        (ctx_ras_err),
      .ctx_ras_err_job_o    (ctx_ras_err_job),
      .ctx_ras_err_eng_o    (ctx_ras_err_eng),
      .ras_ctx_inj_wr_i     (e_ctx_inj_wr),
      .ras_ctx_inj_wmask_i  (e_ctx_inj_wmask),
      .ras_ctx_inj_rd_i     (e_ctx_inj_rd),
      .ras_ctx_inj_rmask_i  (e_ctx_inj_rmask),
      .ctx_ras_inj_done_o   (e_ctx_inj_done),
      .ctx_zero_done_o      (ctx_zero_done)
  );

  // Context store injection command in and error events out, across the clock boundary (one
  // port, as the key store's); a report of an engine's read names the job in that engine's lane 0.
  hce_ras_ram_cdc #(
      .CodeW   (CtxCodeW),
      .AddrW   (CTX_ADDR_W),
      .NumPorts(1),
      .Src     (RAS_SRC_CTX)
  ) u_ras_ctx_cdc (
      .aclk_i        (aclk_i),
      .arst_ni       (a_rst_n),
      .a_inj_i       (ras_ctx_inj),
      .a_inj_done_o  (ctx_ras_done),
      .a_ev_valid_o  (ras_ev_valid[EvCtx]),
      .a_ev_o        (ras_ev[EvCtx]),
      .a_drops_o     (ras_eng_drops[DropCtx]),
      .a_log_corr_i  (ras_eng_log_corr),
      .eclk_i        (eclk_i),
      .erst_ni       (eng_rst_n),
      .e_inj_wr_acc_i(1'b1),
      .e_inj_rd_acc_i(1'b1),
      .e_inj_wr_o    (e_ctx_inj_wr),
      .e_inj_wmask_o (e_ctx_inj_wmask),
      .e_inj_rd_o    (e_ctx_inj_rd),
      .e_inj_rmask_o (e_ctx_inj_rmask),
      .e_inj_done_i  (e_ctx_inj_done),
      .e_err_valid_i (ctx_ras_err_valid),
      .e_err_uncorr_i(ctx_ras_err.uncorr),
      .e_err_scrub_i (ctx_ras_err.scrub),
      .e_err_addr_i  (ctx_ras_err.addr),
      .e_err_job_i   (ctx_ras_err_job),
      .e_err_queue_i (e_lane0_id[ctx_ras_err_eng].queue),
      .e_err_index_i (e_lane0_id[ctx_ras_err_eng].sq_index)
  );

  // Scrubbers of the engine-clock RAMs. A corrected word found by a scrub read is written back
  // by its RAM (unless the RAM's rule drops it: a transfer or operation on its slot since the
  // read), so FIXED is set by the crossing's scrub event of class CORR.
  hce_ras_escrub #(
      .NumCtx  (Cfg.num_ctx),
      .NumKeys (Cfg.num_keys),
      .NumCores(NumCores)
  ) u_ras_escrub (
      .aclk_i      (aclk_i),
      .arst_ni     (a_rst_n),
      .a_enable_i  (ras_scrub_enable[RAS_SCRUB_STACK:RAS_SCRUB_CTX]),
      .a_interval_i(ras_scrub_interval),
      .a_pass_o    (scrub_ras_pass[RAS_SCRUB_STACK:RAS_SCRUB_CTX]),
      .eclk_i      (eclk_i),
      .erst_ni     (e_rst_n),
      .e_ctx_req_o (e_ctx_scrub_req),
      .e_ctx_addr_o(e_ctx_scrub_addr),
      .e_ctx_gnt_i (ctx_scrub_ready),
      .e_ctx_held_i(ctx_scrub_held),
      .e_key_req_o (e_key_scrub_req),
      .e_key_addr_o(e_key_scrub_addr),
      .e_key_gnt_i (key_scrub_ready),
      .e_stk_req_o (e_stk_scrub_req),
      .e_stk_addr_o(e_stk_scrub_addr),
      .e_stk_gnt_i (e_stk_scrub_ready)
  );

  assign scrub_ras_fixed[RAS_SCRUB_CTX] = ras_ev_valid[EvCtx] && ras_ev[EvCtx].scrub &&
      (ras_ev[EvCtx].err.cls == RAS_CLASS_CORR);
  assign scrub_ras_fixed[RAS_SCRUB_KEY] = ras_ev_valid[EvKey] && ras_ev[EvKey].scrub &&
      (ras_ev[EvKey].err.cls == RAS_CLASS_CORR);
  assign scrub_ras_fixed[RAS_SCRUB_STACK] = ras_ev_valid[EvStack] && ras_ev[EvStack].scrub &&
      (ras_ev[EvStack].err.cls == RAS_CLASS_CORR);

  // Node stack injection command to every core and their error events out: one command, taken
  // by the first node write or pop read of any core (the lowest-numbered core of those that
  // access in that cycle); a report names its core and the job in lane 0.
  logic [NumCores-1:0]                 e_stk_err_uncorr;
  logic [NumCores-1:0]                 e_stk_err_scrub;
  logic [NumCores-1:0][STK_ADDR_W-1:0] e_stk_err_addr;
  logic [NumCores-1:0][   QUEUE_W-1:0] e_stk_err_queue;
  logic [NumCores-1:0][RING_IDX_W-1:0] e_stk_err_index;

  for (genvar c = 0; c < NumCores; c++) begin : gen_stk_rep
    assign e_stk_err_uncorr[c] = e_stk_err[c].uncorr;
    assign e_stk_err_scrub[c]  = e_stk_err[c].scrub;
    assign e_stk_err_addr[c]   = e_stk_err[c].addr;
    assign e_stk_err_queue[c]  = e_lane0_id[c].queue;
    assign e_stk_err_index[c]  = e_lane0_id[c].sq_index;
  end

  hce_ras_ram_cdc #(
      .CodeW   (StkCodeW),
      .AddrW   (STK_ADDR_W),
      .NumPorts(NumCores),
      .Src     (RAS_SRC_STACK)
  ) u_ras_stk_cdc (
      .aclk_i        (aclk_i),
      .arst_ni       (a_rst_n),
      .a_inj_i       (ras_stk_inj),
      .a_inj_done_o  (stk_ras_done),
      .a_ev_valid_o  (ras_ev_valid[EvStack]),
      .a_ev_o        (ras_ev[EvStack]),
      .a_drops_o     (ras_eng_drops[DropStack]),
      .a_log_corr_i  (ras_eng_log_corr),
      .eclk_i        (eclk_i),
      .erst_ni       (eng_rst_n),
      .e_inj_wr_acc_i(e_stk_inj_wr_acc),
      .e_inj_rd_acc_i(e_stk_inj_rd_acc),
      .e_inj_wr_o    (e_stk_inj_wr),
      .e_inj_wmask_o (e_stk_inj_wmask),
      .e_inj_rd_o    (e_stk_inj_rd),
      .e_inj_rmask_o (e_stk_inj_rmask),
      .e_inj_done_i  (e_stk_inj_done),
      .e_err_valid_i (e_stk_err_valid),
      .e_err_uncorr_i(e_stk_err_uncorr),
      .e_err_scrub_i (e_stk_err_scrub),
      .e_err_addr_i  (e_stk_err_addr),
      .e_err_job_i   ({NumCores{1'b1}}),
      .e_err_queue_i (e_stk_err_queue),
      .e_err_index_i (e_stk_err_index)
  );

  logic unused_ctx;

  // The word address of an uncorrectable restore word reaches the completion's detail through
  // the engine's status; the idle flags and the zero fill's end are status.
  assign unused_ctx = ^{ctx_ecc_addr, ctx_tail_ready, ctx_eng_idle,
                        ctx_ras_err.corr, ctx_zero_done, e_stk_err};

  // ---------------------------------------------------------------------------------------------
  // Block status
  // ---------------------------------------------------------------------------------------------
  assign block_idle = qmgr_idle && disp_idle && rdma_idle && wdma_idle && (&br_idle);
  assign core_busy = ~br_idle & br_up;

endmodule

`default_nettype wire
