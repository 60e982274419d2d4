// Abacus-HCE CSR block: AXI4-Lite subordinate and register file.
//
// Function: decodes the register map (global block at 0x000, queue q block at 0x400 + 0x40 q)
// on a 32-bit AXI4-Lite port, holds the software-written configuration, generates the
// one-cycle command pulses (CTRL.ABORT, queue RESTART, SQ_HEAD write, completion ring reset on
// a SIZE write, IRQ_STATUS write-1-to-clear, IRQ_TEST) and returns the queue manager's state on
// reads. Capability registers are constants from the parameters. An access that is unmapped,
// writes a read-only register, fails its AxPROT rule (hce_csr_rule) or is refused by CFG_LOCK
// answers SLVERR, writes nothing and reads 0, and so does a write of a ring's SIZE or base
// while the queue is enabled or busy (QERR.CFG_REFUSED records it). The key range is
// hce_csr_key's, coalescing (COAL_CTRL, IRQ_COAL) hce_csr_coal's, QERR and CPL_FAIL_IDX
// hce_csr_qerr's and the counter range hce_csr_perf's.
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

  // ---------------------------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------------------------
  // VERSION register value.
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [15:0] VERSION_PATCH = 16'd0;

  // Register byte addresses (12-bit map).
  localparam int unsigned CSR_ADDR_W = 12;
  localparam logic [11:0] ADDR_VERSION = 12'h000;
  localparam logic [11:0] ADDR_CAP_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_CAP_ALGS = 12'h008;
  localparam logic [11:0] ADDR_CAP_SIZES = 12'h00C;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_STATUS = 12'h014;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ADDR_IRQ_TEST = 12'h028;
  localparam logic [11:0] ADDR_IP_ID = 12'h018;
  localparam logic [11:0] ADDR_CAP_FEAT = 12'h01C;
  localparam logic [11:0] ADDR_CFG_LOCK = 12'h03C;
  localparam logic [11:0] ADDR_ERR_CAUSE = 12'h030;
  localparam logic [11:0] ADDR_ERR_CAUSE_EN = 12'h034;
  localparam logic [11:0] ADDR_ERR_ADDR = 12'h038;
  localparam logic [11:0] ADDR_COAL_CTRL = 12'h02C;
  localparam logic [11:0] ADDR_KEY_BASE = 12'h200;  // key range 0x200 to 0x2FF
  localparam logic [11:0] ADDR_QUEUE_BASE = 12'h400;  // queue q block at base + q * stride
  localparam int unsigned QUEUE_STRIDE_LOG2 = 6;  // 0x40 bytes per queue block

  // Register offsets inside a queue block.
  localparam logic [5:0] QOFF_SQ_BASE_LO = 6'h00;
  localparam logic [5:0] QOFF_SQ_BASE_HI = 6'h04;
  localparam logic [5:0] QOFF_CQ_BASE_LO = 6'h08;
  localparam logic [5:0] QOFF_CQ_BASE_HI = 6'h0C;
  localparam logic [5:0] QOFF_SIZE = 6'h10;
  localparam logic [5:0] QOFF_CTRL = 6'h14;
  localparam logic [5:0] QOFF_SQ_TAIL = 6'h18;
  localparam logic [5:0] QOFF_SQ_HEAD = 6'h1C;
  localparam logic [5:0] QOFF_CQ_TAIL = 6'h20;
  localparam logic [5:0] QOFF_CQ_HEAD = 6'h24;
  localparam logic [5:0] QOFF_QSTATUS = 6'h28;
  localparam logic [5:0] QOFF_QERR = 6'h2C;
  localparam logic [5:0] QOFF_CPL_FAIL_IDX = 6'h30;
  localparam logic [5:0] QOFF_IRQ_COAL = 6'h34;
  localparam int unsigned QERR_CFG_REFUSED_BIT = 1;  // QERR.CFG_REFUSED, write 1 to clear

  // Ring base alignment: submission entries are 64 bytes, completion records 16 bytes.
  localparam int unsigned SQ_BASE_ALIGN_LOG2 = 6;
  localparam int unsigned CQ_BASE_ALIGN_LOG2 = 4;

  // Field positions.
  localparam int unsigned CTRL_ENABLE_BIT = 0;  // CTRL.ENABLE
  localparam int unsigned CTRL_ABORT_BIT = 1;  // CTRL.ABORT
  localparam int unsigned QCTRL_ENABLE_BIT = 0;  // queue CTRL.ENABLE
  localparam int unsigned QCTRL_HALT_BIT = 1;  // queue CTRL.HALT_ON_ERR
  localparam int unsigned QCTRL_RESTART_BIT = 2;  // queue CTRL.RESTART
  localparam int unsigned QCTRL_WEIGHT_LSB = 8;  // queue CTRL.WEIGHT[15:8]
  localparam int unsigned SIZE_SQ_LSB = 0;  // SIZE.SQ_LOG2[3:0]
  localparam int unsigned SIZE_CQ_LSB = 8;  // SIZE.CQ_LOG2[11:8]

  // Interrupt bits that exist: one per queue built, and the error bit. The others read 0.
  localparam logic [IRQ_W-1:0] IRQ_PRESENT = IRQ_W'((1 << NumQueues) - 1) |
                                             IRQ_W'(1 << IRQ_ERR_BIT);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned QSEL_W = 10 - QUEUE_STRIDE_LOG2;  // queue field, bits [9:6]

  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam logic [31:0] CAP_CONFIG_VALUE = {
    4'd0, 8'(DataWidth / 8), 5'(NumKeys), 7'(NumCtx), 4'(NumQueues), 4'(NumCores)
  };
  // CAP_ALGS: the modes and features of this release as built, the same in every
  // configuration (capability rule, CSR periphery specification). Modes 0-5 (SHA-2) and 8-19
  // (SHA-3, SHAKE, cSHAKE, KMAC, KMACXOF), HMAC, dual-lane SHA-224/256, chain and tree jobs,
  // multi-part sessions and the key store are built and run at the top level.
  localparam logic [19:0] CAP_MODES = 20'hF_FF3F;
  localparam logic CAP_HMAC = 1'b1;
  localparam logic CAP_DUAL_LANE = 1'b1;
  localparam logic CAP_CHAIN = 1'b1;
  localparam logic CAP_TREE = 1'b1;
  localparam logic CAP_MULTI_PART = 1'b1;
  localparam logic CAP_KEY_STORE = 1'b1;
  localparam logic [31:0] CAP_ALGS_VALUE = {
    2'd0,
    CAP_KEY_STORE,
    CAP_MULTI_PART,
    CAP_TREE,
    CAP_CHAIN,
    CAP_DUAL_LANE,
    CAP_HMAC,
    4'd0,
    CAP_MODES
  };
  localparam logic [31:0] CAP_SIZES_VALUE = {
    16'(TreeStackDepth), 8'(WrOutstanding), 8'(RdOutstanding)
  };
  // IP_ID: DESIGNER 0x4142 and PRODUCT 0x4845 (CSR periphery specification).
  localparam logic [31:0] IP_ID_VALUE = 32'h4142_4845;
  // CAP_FEAT: SLVERR responses (bit 0), AxPROT rules (1), CFG_LOCK (2), ERR_CAUSE (3),
  // coalescing (4), the RAS unit (6), the key store's CSR path (7) and its load port (8) are
  // built. The performance counters (5) lack BYTES[q] and read 0.
  localparam logic [31:0] CAP_FEAT_VALUE = 32'h0000_01DF;
  localparam int unsigned CFG_LOCK_W = 3;  // CFG_LOCK bits (cfg_lock_e)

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

  // Byte-enable merge of a write into a register's present value.
  function automatic logic [31:0] strb_merge(logic [31:0] old_value, logic [31:0] wdata,
                                             logic [3:0] wstrb);
    logic [31:0] merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = wstrb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Write-1 bits of a write: data bits whose byte lane is enabled.
  function automatic logic [31:0] strb_ones(logic [31:0] wdata, logic [3:0] wstrb);
    logic [31:0] ones;
    for (int unsigned b = 0; b < 4; b++) begin
      ones[8*b+:8] = wstrb[b] ? wdata[8*b+:8] : 8'h00;
    end
    return ones;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write channel: AW and W taken independently; the write is performed in the cycle in which
  // both are present, each either held from an earlier handshake or taken in this cycle
  // ---------------------------------------------------------------------------------------------
  logic                  aw_held_q;
  logic [          11:2] aw_addr_q;  // word address
  logic                  aw_high_q;  // address bits above the 12-bit map are not zero
  logic [           2:0] aw_prot_q;
  logic [           2:0] wr_prot;
  logic                  w_held_q;
  logic [          31:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  b_valid_q;
  logic                  aw_take;  // AW handshake this cycle
  logic                  w_take;  // W handshake this cycle
  logic                  wr_fire;  // register write this cycle
  logic [          11:2] wr_addr;  // address of the write performed
  logic                  wr_high;
  logic [          31:0] wr_data;  // data and strobes of the write performed
  logic [           3:0] wr_strb;

  // Access rules and refusals of the write performed
  logic                  wr_rule_decode;
  logic                  wr_rule_prot;
  logic                  wr_rule_key;
  logic                  wr_rule_queue;
  logic                  wr_rule_ras_inj;  // a RAS injection register (CFG_LOCK.RAS_INJ)
  logic                  wr_ok;  // the write is performed
  logic                  wr_locked;  // refused by CFG_LOCK or by the key path
  logic                  wr_key_refused;
  logic                  wr_key;  // write to the key range that its rule allows
  logic                  wr_rule_perf;
  logic [ NumQueues-1:0] wr_qctrl_locked;  // QCTRL write that tried to change a locked field
  logic [CFG_LOCK_W-1:0] cfg_lock_q;  // CFG_LOCK: QCFG, KEY_CSR, RAS_INJ
  logic [           1:0] b_resp_q;

  // One write outstanding: AW and W are taken only while no B is pending, so a held AW or W
  // always belongs to the write in progress.
  assign s_axil_awready_o = !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = !w_held_q && !b_valid_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign wr_fire = (aw_held_q || aw_take) && (w_held_q || w_take);
  assign wr_addr = aw_held_q ? aw_addr_q : s_axil_awaddr_i[11:2];
  assign wr_high          = aw_held_q ? aw_high_q :
                            ((AddrWidth > CSR_ADDR_W) && ((s_axil_awaddr_i >> CSR_ADDR_W) != '0));
  assign wr_prot = aw_held_q ? aw_prot_q : s_axil_awprot_i;
  assign wr_data = w_held_q ? w_data_q : s_axil_wdata_i;
  assign wr_strb = w_held_q ? w_strb_q : s_axil_wstrb_i;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // A refused ring configuration write (see the queue registers) answers SLVERR.
  logic [NumQueues-1:0] cfg_refuse;  // per queue: this write is a refused SIZE or base write
  logic                 wr_cfg_refused;

  assign wr_cfg_refused = cfg_refuse != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_ctrl_regs
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (wr_fire) begin
        aw_held_q <= 1'b0;
      end else if (aw_take) begin
        aw_held_q <= 1'b1;
      end
      if (wr_fire) begin
        w_held_q <= 1'b0;
      end else if (w_take) begin
        w_held_q <= 1'b1;
      end
      if (wr_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // A channel taken without its partner waits in its holding register.
  always_ff @(posedge clk_i) begin : wr_data_regs
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i[11:2];
      aw_high_q <= (AddrWidth > CSR_ADDR_W) && ((s_axil_awaddr_i >> CSR_ADDR_W) != '0);
      aw_prot_q <= s_axil_awprot_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------------------------
  logic              wr_glb;  // write to the global block
  logic              wr_queue;  // write to an existing queue block
  logic [QSEL_W-1:0] wr_qsel;  // its queue
  logic [       5:0] wr_qoff;  // register offset inside the queue block
  logic [      31:0] wr_ones;  // bits written with 1

  always_comb begin : wr_decode
    wr_glb = wr_ok && !wr_high && (wr_addr[11:8] == 4'h0);
    wr_qsel = wr_addr[9:QUEUE_STRIDE_LOG2];
    wr_qoff = {wr_addr[5:2], 2'b00};
    wr_queue = wr_ok && !wr_high && (wr_addr[11:10] == ADDR_QUEUE_BASE[11:10]) &&
               (32'(wr_qsel) < NumQueues);
    wr_ones = strb_ones(wr_data, wr_strb);
  end

  // ---------------------------------------------------------------------------------------------
  // Access rules and refusals (CSR periphery specification, "Responses"): a refused write
  // answers SLVERR and writes nothing
  // ---------------------------------------------------------------------------------------------

  hce_csr_rule #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_wr_rule (
      .addr_i   (wr_addr),
      .high_i   (wr_high),
      .write_i  (1'b1),
      .prot_i   (wr_prot),
      .decode_o (wr_rule_decode),
      .prot_o   (wr_rule_prot),
      .key_o    (wr_rule_key),
      .ras_inj_o(wr_rule_ras_inj),
      .queue_o  (wr_rule_queue),
      .perf_o   (wr_rule_perf)
  );

  // Queue configuration locked: ring bases, SIZE and SQ_HEAD refuse writes; QCTRL keeps
  // HALT_ON_ERR and WEIGHT and is refused only if it tried to change them.
  always_comb begin : wr_lock_check
    wr_locked = (wr_rule_key && wr_key_refused) ||
                (wr_rule_ras_inj && cfg_lock_q[CFG_LOCK_RAS_INJ]);
    if (wr_rule_queue && cfg_lock_q[CFG_LOCK_QCFG]) begin
      unique case (wr_qoff)
        QOFF_SQ_BASE_LO, QOFF_SQ_BASE_HI, QOFF_CQ_BASE_LO, QOFF_CQ_BASE_HI, QOFF_SIZE, QOFF_SQ_HEAD,
            QOFF_IRQ_COAL:
        wr_locked = 1'b1;
        QOFF_CTRL: wr_locked = |wr_qctrl_locked;
        default: ;
      endcase
    end
    // COAL_CTRL is queue configuration too.
    if (!wr_high && (wr_addr[11:2] == ADDR_COAL_CTRL[11:2]) && cfg_lock_q[CFG_LOCK_QCFG]) begin
      wr_locked = 1'b1;
    end
  end

  assign wr_ok  = wr_fire && !wr_rule_decode && !wr_rule_prot && !wr_locked;
  // The key block refuses some of the writes that its rule allows, from this raw strobe.
  assign wr_key = wr_fire && wr_rule_key && !wr_rule_decode && !wr_rule_prot;

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_resp_regs
    if (!rst_ni) begin
      b_resp_q   <= RESP_OKAY;
      cfg_lock_q <= '0;
    end else begin
      if (wr_fire) begin
        b_resp_q <= (wr_rule_decode || wr_rule_prot || wr_locked || wr_cfg_refused) ? RESP_SLVERR :
                    RESP_OKAY;
      end
      // CFG_LOCK: write 1 to set; cleared only by the bus-domain reset.
      if (wr_glb && (wr_addr[9:2] == ADDR_CFG_LOCK[9:2])) begin
        cfg_lock_q <= cfg_lock_q | wr_ones[CFG_LOCK_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------------------------
  logic                       glb_enable_q;  // CTRL.ENABLE
  logic [    IRQ_W-1:0]       irq_enable_q;  // IRQ_ENABLE
  logic                       abort_q;  // CTRL.ABORT pulse
  logic [    IRQ_W-1:0]       irq_clear_q;  // IRQ_STATUS write-1-to-clear pulse
  logic [    IRQ_W-1:0]       irq_test_q;  // IRQ_TEST pulse
  logic                       err_irq_set;  // an enabled ERR_CAUSE event: set IRQ_STATUS.ERR
  // Coalescing: its IRQ_STATUS.CQ set pulses and read views; the counters' read view.
  logic [         31:0]       coal_ctrl_value;
  logic [NumQueues-1:0][31:0] coal_queue_value;
  logic [NumQueues-1:0]       coal_cq_set;
  logic [         31:0]       perf_value;
  logic                       wr_ctrl;
  logic                       wr_irq_status;
  logic                       wr_irq_enable;
  logic                       wr_irq_test;
  logic [         31:0]       ctrl_merged;
  logic [         31:0]       irq_enable_merged;

  always_comb begin : glb_decode
    wr_ctrl           = wr_glb && (wr_addr[9:2] == ADDR_CTRL[9:2]);
    wr_irq_status     = wr_glb && (wr_addr[9:2] == ADDR_IRQ_STATUS[9:2]);
    wr_irq_enable     = wr_glb && (wr_addr[9:2] == ADDR_IRQ_ENABLE[9:2]);
    wr_irq_test       = wr_glb && (wr_addr[9:2] == ADDR_IRQ_TEST[9:2]);
    ctrl_merged       = strb_merge({31'd0, glb_enable_q}, wr_data, wr_strb);
    irq_enable_merged = strb_merge(32'(irq_enable_q), wr_data, wr_strb);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : glb_regs
    if (!rst_ni) begin
      glb_enable_q <= 1'b0;
      irq_enable_q <= '0;
      abort_q      <= 1'b0;
      irq_clear_q  <= '0;
      irq_test_q   <= '0;
    end else begin
      if (wr_ctrl) begin
        glb_enable_q <= ctrl_merged[CTRL_ENABLE_BIT];
      end
      if (wr_irq_enable) begin
        irq_enable_q <= irq_enable_merged[IRQ_W-1:0] & IRQ_PRESENT;
      end
      abort_q <= wr_ctrl && wr_ones[CTRL_ABORT_BIT];
      irq_clear_q <= wr_irq_status ? (wr_ones[IRQ_W-1:0] & IRQ_PRESENT) : '0;
      irq_test_q  <= (wr_irq_test ? (wr_ones[IRQ_W-1:0] & IRQ_PRESENT) : '0) |
                     (err_irq_set ? IRQ_W'(1 << IRQ_ERR_BIT) : '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Queue registers
  // ---------------------------------------------------------------------------------------------
  logic [RING_IDX_W-1:0] sq_head_wdata_q;  // value of the last SQ_HEAD write

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic [ADDR_W-1:SQ_BASE_ALIGN_LOG2] sq_base_q;
    logic [ADDR_W-1:CQ_BASE_ALIGN_LOG2] cq_base_q;
    logic [            RING_LOG2_W-1:0] sq_log2_q;
    logic [            RING_LOG2_W-1:0] cq_log2_q;
    logic                               enable_q;
    logic                               halt_on_err_q;
    logic [                        7:0] weight_q;
    logic [             RING_IDX_W-1:0] sq_tail_q;
    logic [             RING_IDX_W-1:0] cq_head_q;
    logic                               restart_q;
    logic                               sq_head_we_q;
    logic                               cq_reset_q;
    logic                               wr_this;
    logic [                       31:0] merged;  // write merged into the register's value
    logic [                       31:0] old_value;

    localparam logic [QSEL_W-1:0] QSel = QSEL_W'(q);

    assign wr_this = wr_queue && (wr_qsel == QSel);
    // Under CFG_LOCK.QCFG a QCTRL write may not change HALT_ON_ERR or WEIGHT (from the raw
    // write, ahead of the refusal it decides).
    assign wr_qctrl_locked[q] = wr_fire && (wr_qsel == QSel) && (wr_qoff == QOFF_CTRL) &&
                                cfg_lock_q[CFG_LOCK_QCFG] &&
                                ((merged[QCTRL_HALT_BIT] != halt_on_err_q) ||
                                 (merged[QCTRL_WEIGHT_LSB+:8] != weight_q));

    // SIZE and the ring bases are written only while the queue is disabled and idle
    // (QSTATUS.BUSY = 0); otherwise the register keeps its value and the write answers SLVERR.
    assign cfg_refuse[q] = wr_this && (enable_q || qmgr_csr_sts_i[q].busy) &&
                           ((wr_qoff == QOFF_SIZE) || (wr_qoff == QOFF_SQ_BASE_LO) ||
                            (wr_qoff == QOFF_SQ_BASE_HI) || (wr_qoff == QOFF_CQ_BASE_LO) ||
                            (wr_qoff == QOFF_CQ_BASE_HI));

    // Present value of the addressed register, for the byte-enable merge.
    always_comb begin : old_sel
      case (wr_qoff)
        QOFF_SQ_BASE_LO: old_value = {sq_base_q[31:SQ_BASE_ALIGN_LOG2], 6'd0};
        QOFF_SQ_BASE_HI: old_value = sq_base_q[63:32];
        QOFF_CQ_BASE_LO: old_value = {cq_base_q[31:CQ_BASE_ALIGN_LOG2], 4'd0};
        QOFF_CQ_BASE_HI: old_value = cq_base_q[63:32];
        QOFF_SIZE:       old_value = {20'd0, cq_log2_q, 4'd0, sq_log2_q};
        QOFF_CTRL:       old_value = {16'd0, weight_q, 6'd0, halt_on_err_q, enable_q};
        QOFF_SQ_TAIL:    old_value = {16'd0, sq_tail_q};
        QOFF_SQ_HEAD:    old_value = {16'd0, qmgr_csr_sts_i[q].sq_head};
        QOFF_CQ_HEAD:    old_value = {16'd0, cq_head_q};
        default:         old_value = '0;
      endcase
      merged = strb_merge(old_value, wr_data, wr_strb);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_regs
      if (!rst_ni) begin
        sq_base_q     <= '0;
        cq_base_q     <= '0;
        sq_log2_q     <= '0;
        cq_log2_q     <= '0;
        enable_q      <= 1'b0;
        halt_on_err_q <= 1'b0;
        weight_q      <= '0;
        sq_tail_q     <= '0;
        cq_head_q     <= '0;
      end else if (wr_this && !cfg_refuse[q]) begin
        case (wr_qoff)
          QOFF_SQ_BASE_LO: sq_base_q[31:SQ_BASE_ALIGN_LOG2] <= merged[31:SQ_BASE_ALIGN_LOG2];
          QOFF_SQ_BASE_HI: sq_base_q[63:32] <= merged;
          QOFF_CQ_BASE_LO: cq_base_q[31:CQ_BASE_ALIGN_LOG2] <= merged[31:CQ_BASE_ALIGN_LOG2];
          QOFF_CQ_BASE_HI: cq_base_q[63:32] <= merged;
          QOFF_SIZE: begin
            sq_log2_q <= merged[SIZE_SQ_LSB+:RING_LOG2_W];
            cq_log2_q <= merged[SIZE_CQ_LSB+:RING_LOG2_W];
          end
          QOFF_CTRL: begin
            enable_q <= merged[QCTRL_ENABLE_BIT];
            if (!cfg_lock_q[CFG_LOCK_QCFG]) begin
              halt_on_err_q <= merged[QCTRL_HALT_BIT];
              weight_q      <= merged[QCTRL_WEIGHT_LSB+:8];
            end
          end
          QOFF_SQ_TAIL:    sq_tail_q <= merged[RING_IDX_W-1:0];
          QOFF_CQ_HEAD:    cq_head_q <= merged[RING_IDX_W-1:0];
          default:         ;
        endcase
      end
    end

    // Command pulses, one cycle after the write.
    always_ff @(posedge clk_i or negedge rst_ni) begin : cmd_regs
      if (!rst_ni) begin
        restart_q    <= 1'b0;
        sq_head_we_q <= 1'b0;
        cq_reset_q   <= 1'b0;
      end else begin
        restart_q    <= wr_this && (wr_qoff == QOFF_CTRL) && wr_ones[QCTRL_RESTART_BIT];
        sq_head_we_q <= wr_this && (wr_qoff == QOFF_SQ_HEAD) && !enable_q;
        cq_reset_q   <= wr_this && (wr_qoff == QOFF_SIZE) && !cfg_refuse[q];
      end
    end

    assign csr_qmgr_cfg_o[q].sq_base     = {sq_base_q, SQ_BASE_ALIGN_LOG2'(0)};
    assign csr_qmgr_cfg_o[q].cq_base     = {cq_base_q, CQ_BASE_ALIGN_LOG2'(0)};
    assign csr_qmgr_cfg_o[q].sq_log2     = sq_log2_q;
    assign csr_qmgr_cfg_o[q].cq_log2     = cq_log2_q;
    assign csr_qmgr_cfg_o[q].enable      = enable_q;
    assign csr_qmgr_cfg_o[q].halt_on_err = halt_on_err_q;
    assign csr_qmgr_cfg_o[q].weight      = weight_q;
    assign csr_qmgr_cfg_o[q].sq_tail     = sq_tail_q;
    assign csr_qmgr_cfg_o[q].cq_head     = cq_head_q;
    assign csr_qmgr_cmd_o[q].restart     = restart_q;
    assign csr_qmgr_cmd_o[q].sq_head_we  = sq_head_we_q;
    assign csr_qmgr_cmd_o[q].cq_reset    = cq_reset_q;
  end

  // The SQ_HEAD value travels with the pulse; one register serves every queue.
  logic [31:0] sq_head_merged;
  logic [31:0] sq_head_old;

  always_comb begin : sq_head_merge
    sq_head_old = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (wr_qsel == QSEL_W'(q)) begin
        sq_head_old = {16'd0, qmgr_csr_sts_i[q].sq_head};
      end
    end
    sq_head_merged = strb_merge(sq_head_old, wr_data, wr_strb);
  end

  always_ff @(posedge clk_i) begin : sq_head_data_regs
    if (wr_queue && (wr_qoff == QOFF_SQ_HEAD)) begin
      sq_head_wdata_q <= sq_head_merged[RING_IDX_W-1:0];
    end
  end

  assign csr_qmgr_ctrl_o.enable        = glb_enable_q;
  assign csr_qmgr_ctrl_o.sq_head_wdata = sq_head_wdata_q;
  assign csr_qmgr_ctrl_o.irq_enable    = irq_enable_q;
  assign csr_qmgr_ctrl_o.irq_clear     = irq_clear_q;
  assign csr_qmgr_ctrl_o.irq_test      = irq_test_q;
  assign csr_qmgr_ctrl_o.irq_cq_set    = MAX_QUEUES'(coal_cq_set);
  assign csr_abort_o                   = abort_q;

  // ---------------------------------------------------------------------------------------------
  // Read channel: address registered, data multiplexed and registered one cycle later
  // ---------------------------------------------------------------------------------------------
  logic        ar_held_q;
  logic [11:2] ar_addr_q;  // word address
  logic        ar_high_q;
  logic [ 2:0] ar_prot_q;
  logic [ 1:0] r_resp_q;
  logic        rd_rule_decode;
  logic        rd_rule_prot;
  logic        rd_rule_key;
  logic        rd_rule_queue;
  logic        rd_rule_ras_inj;  // not used by reads
  logic        rd_rule_perf;
  logic [31:0] key_value;  // KEY_STATUS and the slot maps
  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [31:0] rd_value;  // register value at ar_addr_q

  assign s_axil_arready_o = !ar_held_q && !r_valid_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = r_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_ctrl_regs
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end
      if (ar_held_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : rd_data_regs
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_addr_q <= s_axil_araddr_i[11:2];
      ar_high_q <= (AddrWidth > CSR_ADDR_W) && ((s_axil_araddr_i >> CSR_ADDR_W) != '0);
      ar_prot_q <= s_axil_arprot_i;
    end
    if (ar_held_q) begin
      r_data_q <= (rd_rule_decode || rd_rule_prot) ? '0 : rd_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_resp_regs
    if (!rst_ni) begin
      r_resp_q <= RESP_OKAY;
    end else if (ar_held_q) begin
      r_resp_q <= (rd_rule_decode || rd_rule_prot) ? RESP_SLVERR : RESP_OKAY;
    end
  end

  hce_csr_rule #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_rd_rule (
      .addr_i   (ar_addr_q),
      .high_i   (ar_high_q),
      .write_i  (1'b0),
      .prot_i   (ar_prot_q),
      .decode_o (rd_rule_decode),
      .prot_o   (rd_rule_prot),
      .key_o    (rd_rule_key),
      .ras_inj_o(rd_rule_ras_inj),
      .queue_o  (rd_rule_queue),
      .perf_o   (rd_rule_perf)
  );

  // ---------------------------------------------------------------------------------------------
  // Error causes behind the error interrupt (CSR periphery specification, "Error causes")
  // ---------------------------------------------------------------------------------------------
  logic        key_refused;  // a key command refused here or by the key store
  logic [ 7:0] err_event;
  logic        err_wr_refused;  // this cycle's write was refused
  logic        err_rd_refused;  // this cycle's read was refused
  logic [ 7:0] err_cause;
  logic [ 7:0] err_enable;
  logic [31:0] err_addr;
  logic [31:0] err_enable_merged;

  assign err_wr_refused = wr_fire && (wr_rule_decode || wr_rule_prot || wr_locked ||
                                     wr_cfg_refused);
  assign err_rd_refused = ar_held_q && (rd_rule_decode || rd_rule_prot);
  assign err_enable_merged = strb_merge(32'(err_enable), wr_data, wr_strb);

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
    wr_fire && !wr_rule_decode && !wr_rule_prot && (wr_locked || wr_cfg_refused),
    (wr_fire && !wr_rule_decode && wr_rule_prot) || (ar_held_q && !rd_rule_decode && rd_rule_prot),
    (wr_fire && wr_rule_decode) || (ar_held_q && rd_rule_decode),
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
      .refused_prot_i (err_wr_refused ? wr_prot : ar_prot_q),
      .refused_addr_i (err_wr_refused ? {wr_addr, 2'b00} : {ar_addr_q, 2'b00}),
      .wr_cause_i     (wr_glb && (wr_addr[9:2] == ADDR_ERR_CAUSE[9:2])),
      .wr_enable_i    (wr_glb && (wr_addr[9:2] == ADDR_ERR_CAUSE_EN[9:2])),
      .wr_data_i      ((wr_addr[9:2] == ADDR_ERR_CAUSE[9:2]) ? wr_ones : err_enable_merged),
      .cause_o        (err_cause),
      .enable_o       (err_enable),
      .addr_o         (err_addr),
      .irq_err_set_o  (err_irq_set)
  );

  // ---------------------------------------------------------------------------------------------
  // Key range: staging registers, KEY_CMD, KEY_STATUS and the slot maps
  // ---------------------------------------------------------------------------------------------

  hce_csr_key #(
      .NumKeys(NumKeys)
  ) u_key (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_i           (wr_key),
      .wr_off_i       (wr_addr[7:2]),
      .wr_data_i      (wr_data),
      .wr_strb_i      (wr_strb),
      .wr_refused_o   (wr_key_refused),
      .rd_off_i       (ar_addr_q[7:2]),
      .rd_value_o     (key_value),
      .key_csr_off_i  (cfg_lock_q[CFG_LOCK_KEY_CSR]),
      .csr_key_valid_o(csr_key_valid_o),
      .csr_key_ready_i(csr_key_ready_i),
      .csr_key_o      (csr_key_o),
      .key_done_i     (key_csr_done_i),
      .key_done_rpt_i (key_csr_rpt_i),
      .slot_valid_i   (key_valid_map_i),
      .slot_locked_i  (key_lock_map_i),
      .refused_o      (key_refused)
  );

  // Read views of the global block.
  logic [31:0] glb_value;
  logic [ 7:0] halted_vec;

  always_comb begin : glb_read
    halted_vec = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      halted_vec[q] = qmgr_csr_sts_i[q].halted;
    end
    case ({
      ar_addr_q[9:2], 2'b00
    })
      ADDR_VERSION[9:0]:      glb_value = VERSION_VALUE;
      ADDR_CAP_CONFIG[9:0]:   glb_value = CAP_CONFIG_VALUE;
      ADDR_CAP_ALGS[9:0]:     glb_value = CAP_ALGS_VALUE;
      ADDR_CAP_SIZES[9:0]:    glb_value = CAP_SIZES_VALUE;
      ADDR_CTRL[9:0]:         glb_value = {31'd0, glb_enable_q};
      ADDR_STATUS[9:0]:       glb_value = {16'd0, halted_vec, 7'd0, idle_i};
      ADDR_IRQ_STATUS[9:0]:   glb_value = 32'(qmgr_csr_glb_i.irq_status);
      ADDR_IRQ_ENABLE[9:0]:   glb_value = 32'(irq_enable_q);
      ADDR_IP_ID[9:0]:        glb_value = IP_ID_VALUE;
      ADDR_CAP_FEAT[9:0]:     glb_value = CAP_FEAT_VALUE;
      ADDR_CFG_LOCK[9:0]:     glb_value = 32'(cfg_lock_q);
      ADDR_ERR_CAUSE[9:0]:    glb_value = 32'(err_cause);
      ADDR_ERR_CAUSE_EN[9:0]: glb_value = 32'(err_enable);
      ADDR_ERR_ADDR[9:0]:     glb_value = err_addr;
      ADDR_COAL_CTRL[9:0]:    glb_value = coal_ctrl_value;
      default:                glb_value = '0;
    endcase
  end

  // Read views of the queue blocks.
  logic [NumQueues-1:0][31:0] queue_value;
  logic [NumQueues-1:0][31:0] qerr_value;
  logic [NumQueues-1:0][31:0] fail_idx_value;
  logic [NumQueues-1:0]       qerr_clear;  // QERR write of 1 to CFG_REFUSED
  logic [NumQueues-1:0]       q_restart;  // RESTART pulses, as the queue manager sees them

  for (genvar q = 0; q < NumQueues; q++) begin : gen_qerr_wr
    assign qerr_clear[q] = wr_queue && (wr_qsel == QSEL_W'(unsigned'(q))) &&
                           (wr_qoff == QOFF_QERR) && wr_ones[QERR_CFG_REFUSED_BIT];
    assign q_restart[q] = csr_qmgr_cmd_o[q].restart;
  end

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

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_read
    always_comb begin : queue_read
      case ({
        ar_addr_q[5:2], 2'b00
      })
        QOFF_SQ_BASE_LO: queue_value[q] = csr_qmgr_cfg_o[q].sq_base[31:0];
        QOFF_SQ_BASE_HI: queue_value[q] = csr_qmgr_cfg_o[q].sq_base[63:32];
        QOFF_CQ_BASE_LO: queue_value[q] = csr_qmgr_cfg_o[q].cq_base[31:0];
        QOFF_CQ_BASE_HI: queue_value[q] = csr_qmgr_cfg_o[q].cq_base[63:32];
        QOFF_SIZE: begin
          queue_value[q] = {20'd0, csr_qmgr_cfg_o[q].cq_log2, 4'd0, csr_qmgr_cfg_o[q].sq_log2};
        end
        QOFF_CTRL: begin
          queue_value[q] = {
            16'd0,
            csr_qmgr_cfg_o[q].weight,
            6'd0,
            csr_qmgr_cfg_o[q].halt_on_err,
            csr_qmgr_cfg_o[q].enable
          };
        end
        QOFF_SQ_TAIL: queue_value[q] = {16'd0, csr_qmgr_cfg_o[q].sq_tail};
        QOFF_SQ_HEAD: queue_value[q] = {16'd0, qmgr_csr_sts_i[q].sq_head};
        QOFF_CQ_TAIL: queue_value[q] = {16'd0, qmgr_csr_sts_i[q].cq_tail};
        QOFF_CQ_HEAD: queue_value[q] = {16'd0, csr_qmgr_cfg_o[q].cq_head};
        QOFF_IRQ_COAL: queue_value[q] = coal_queue_value[q];
        QOFF_QERR: queue_value[q] = qerr_value[q];
        QOFF_CPL_FAIL_IDX: queue_value[q] = fail_idx_value[q];
        QOFF_QSTATUS: begin
          queue_value[q] = {
            16'd0,
            qmgr_csr_sts_i[q].last_err,
            6'd0,
            qmgr_csr_sts_i[q].busy,
            qmgr_csr_sts_i[q].halted
          };
        end
        default: queue_value[q] = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAS range: writes and reads of 0x100-0x1FF go to the RAS unit, which decodes them; its
  // read data is combinational from the registered read address, as the views here are.
  // ---------------------------------------------------------------------------------------------
  localparam logic [3:0] RAS_RANGE = 4'h1;  // address bits 11:8 of the RAS range
  logic rd_ras;

  assign csr_ras_we_o    = wr_ok && (wr_addr[11:8] == RAS_RANGE);
  assign csr_ras_waddr_o = wr_addr[7:2];
  assign csr_ras_wdata_o = wr_data;
  assign csr_ras_wstrb_o = wr_strb;
  assign csr_ras_raddr_o = ar_addr_q[7:2];
  assign rd_ras          = !ar_high_q && (ar_addr_q[11:8] == RAS_RANGE);

  always_comb begin : rd_select
    rd_value = '0;
    if (rd_ras) begin
      rd_value = ras_csr_rdata_i;
    end else if (!ar_high_q && (ar_addr_q[11:8] == 4'h0)) begin
      rd_value = glb_value;
    end else if (rd_rule_key) begin
      rd_value = key_value;
    end else if (rd_rule_perf) begin
      rd_value = perf_value;
    end else if (!ar_high_q && (ar_addr_q[11:10] == ADDR_QUEUE_BASE[11:10])) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (ar_addr_q[9:QUEUE_STRIDE_LOG2] == QSEL_W'(q)) begin
          rd_value = queue_value[q];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt coalescing and performance counters (CSR periphery specification)
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] wr_irq_coal;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_wr_irq_coal
    assign wr_irq_coal[q] = wr_queue && (wr_qsel == QSEL_W'(unsigned'(q))) &&
                            (wr_qoff == QOFF_IRQ_COAL);
  end

  hce_csr_coal #(
      .NumQueues(NumQueues)
  ) u_coal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_ctrl_i    (wr_glb && (wr_addr[9:2] == ADDR_COAL_CTRL[9:2])),
      .wr_queue_i   (wr_irq_coal),
      .wr_data_i    (wr_data),
      .wr_strb_i    (wr_strb),
      .ctrl_value_o (coal_ctrl_value),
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
      .wr_ctrl_i       (wr_ok && wr_rule_perf),
      .wr_data_i       (wr_data),
      .wr_strb_i       (wr_strb),
      .rd_off_i        (ar_addr_q[7:2]),
      .rd_take_i       (ar_held_q && rd_rule_perf && !rd_rule_prot),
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

  // The upper bits of the merged words hold no field.
  logic unused_csr;

  assign unused_csr = ^{irq_enable_merged[31:IRQ_W], sq_head_merged[31:RING_IDX_W],
                        rd_rule_queue, rd_rule_ras_inj, ADDR_KEY_BASE, qmgr_csr_glb_i.rec,
                        qmgr_csr_cq_noroom_i};

endmodule

`default_nettype wire
