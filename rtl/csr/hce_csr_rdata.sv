// Read decode and read-data multiplexer of the CSR block.
//
// Function: checks the read held by the front end against its access rule (hce_csr_rule) and
// selects its value: the capability constants (from the parameters) and the global registers,
// the RAS range (forwarded to the RAS unit, whose data is combinational from the registered
// word index), the key range, the performance counters, or the registers of an existing queue
// block (configuration, the queue manager's state, QERR, CPL_FAIL_IDX and IRQ_COAL). A
// refused read (DECODE or PROT) answers SLVERR and reads 0; any other unlisted offset reads 0.
// Latency: combinational from the held read address; the front end registers the value.
// Handshakes: none.

`default_nettype none

module hce_csr_rdata #(
    parameter int unsigned NumQueues      = 8,    // queues, 1 to 8
    parameter int unsigned NumCores       = 4,    // CAP_CONFIG.CORES, 1 to 4
    parameter int unsigned NumCtx         = 64,   // CAP_CONFIG.CONTEXTS, 1 to 64
    parameter int unsigned NumKeys        = 16,   // CAP_CONFIG.KEYS, 1 to 16
    parameter int unsigned DataWidth      = 128,  // CAP_CONFIG.DATA_BYTES * 8, 64 or 128
    parameter int unsigned RdOutstanding  = 16,   // CAP_SIZES.RD_OUTSTANDING, 1 to 16
    parameter int unsigned WrOutstanding  = 8,    // CAP_SIZES.WR_OUTSTANDING, 1 to 8
    parameter int unsigned TreeStackDepth = 256   // CAP_SIZES.TREE_STACK, 1 to 65535
) (
    // Front end: the read held, its refusal by cause and its value
    input wire hce_csr_map_pkg::csr_rd_t rd_i,  // read
    output hce_csr_map_pkg::csr_refuse_t refuse_o,  // cause
    output logic slverr_o,  // refused
    output logic [31:0] value_o,  // value
    // Performance counters: an allowed read of the counter range (a HI word latch)
    output logic perf_take_o,  // pulse
    // Global registers and the queue registers
    input wire hce_csr_pkg::csr_ctrl_t ctrl_i,  // global
    input wire hce_csr_map_pkg::csr_glb_view_t glb_i,  // global
    input wire hce_csr_pkg::csr_queue_cfg_t [NumQueues-1:0] cfg_i,  // queue
    input wire hce_csr_map_pkg::csr_queue_view_t [NumQueues-1:0] queue_i,  // queue
    // Queue manager and engine state
    input wire hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] sts_i,  // queue
    input wire logic [hce_csr_pkg::IRQ_W-1:0] irq_status_i,
    input wire logic idle_i,  // STATUS.IDLE
    // Read data of the key range, the counter range and the RAS range
    input wire logic [31:0] key_value_i,  // keys
    input wire logic [31:0] perf_value_i,  // counters
    input wire logic [31:0] ras_value_i  // RAS unit
);

  import hce_pkg::*;
  import hce_csr_pkg::*;
  import hce_csr_map_pkg::*;

  // VERSION register value.
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [15:0] VERSION_PATCH = 16'd0;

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

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_rdata: NumQueues must be 1 to 8");
  end

  // ---------------------------------------------------------------------------------------------
  // Access rule of the read
  // ---------------------------------------------------------------------------------------------
  logic rule_decode;
  logic rule_prot;
  logic rule_key;
  logic rule_queue;  // not used by reads
  logic rule_ras_inj;  // not used by reads
  logic rule_perf;

  hce_csr_rule #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_rd_rule (
      .addr_i   (rd_i.addr),
      .high_i   (rd_i.high),
      .write_i  (1'b0),
      .prot_i   (rd_i.prot),
      .decode_o (rule_decode),
      .prot_o   (rule_prot),
      .key_o    (rule_key),
      .ras_inj_o(rule_ras_inj),
      .queue_o  (rule_queue),
      .perf_o   (rule_perf)
  );

  // Refusal causes in ERR_CAUSE priority; a read is never locked.
  always_comb begin : refuse_sel
    refuse_o.decode = rd_i.held && rule_decode;
    refuse_o.prot   = rd_i.held && !rule_decode && rule_prot;
    refuse_o.locked = 1'b0;
    slverr_o        = rule_decode || rule_prot;
    perf_take_o     = rd_i.held && rule_perf && !rule_prot;
  end

  // ---------------------------------------------------------------------------------------------
  // Read views of the global block
  // ---------------------------------------------------------------------------------------------
  logic [31:0] glb_value;
  logic [ 7:0] halted_vec;

  always_comb begin : halted_gather
    halted_vec = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      halted_vec[q] = sts_i[q].halted;
    end
  end

  always_comb begin : glb_read
    case ({
      rd_i.addr[9:2], 2'b00
    })
      ADDR_VERSION[9:0]:      glb_value = VERSION_VALUE;
      ADDR_CAP_CONFIG[9:0]:   glb_value = CAP_CONFIG_VALUE;
      ADDR_CAP_ALGS[9:0]:     glb_value = CAP_ALGS_VALUE;
      ADDR_CAP_SIZES[9:0]:    glb_value = CAP_SIZES_VALUE;
      ADDR_CTRL[9:0]:         glb_value = {31'd0, ctrl_i.enable};
      ADDR_STATUS[9:0]:       glb_value = {16'd0, halted_vec, 7'd0, idle_i};
      ADDR_IRQ_STATUS[9:0]:   glb_value = 32'(irq_status_i);
      ADDR_IRQ_ENABLE[9:0]:   glb_value = 32'(ctrl_i.irq_enable);
      ADDR_IP_ID[9:0]:        glb_value = IP_ID_VALUE;
      ADDR_CAP_FEAT[9:0]:     glb_value = CAP_FEAT_VALUE;
      ADDR_CFG_LOCK[9:0]:     glb_value = 32'(glb_i.cfg_lock);
      ADDR_ERR_CAUSE[9:0]:    glb_value = 32'(glb_i.err_cause);
      ADDR_ERR_CAUSE_EN[9:0]: glb_value = 32'(glb_i.err_enable);
      ADDR_ERR_ADDR[9:0]:     glb_value = glb_i.err_addr;
      ADDR_COAL_CTRL[9:0]:    glb_value = glb_i.coal_ctrl;
      default:                glb_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Read views of the queue blocks
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0][31:0] queue_value;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_read
    always_comb begin : queue_read
      case ({
        rd_i.addr[5:2], 2'b00
      })
        QOFF_SQ_BASE_LO: queue_value[q] = cfg_i[q].sq_base[31:0];
        QOFF_SQ_BASE_HI: queue_value[q] = cfg_i[q].sq_base[63:32];
        QOFF_CQ_BASE_LO: queue_value[q] = cfg_i[q].cq_base[31:0];
        QOFF_CQ_BASE_HI: queue_value[q] = cfg_i[q].cq_base[63:32];
        QOFF_SIZE: begin
          queue_value[q] = {20'd0, cfg_i[q].cq_log2, 4'd0, cfg_i[q].sq_log2};
        end
        QOFF_CTRL: begin
          queue_value[q] = {16'd0, cfg_i[q].weight, 6'd0, cfg_i[q].halt_on_err, cfg_i[q].enable};
        end
        QOFF_SQ_TAIL: queue_value[q] = {16'd0, cfg_i[q].sq_tail};
        QOFF_SQ_HEAD: queue_value[q] = {16'd0, sts_i[q].sq_head};
        QOFF_CQ_TAIL: queue_value[q] = {16'd0, sts_i[q].cq_tail};
        QOFF_CQ_HEAD: queue_value[q] = {16'd0, cfg_i[q].cq_head};
        QOFF_IRQ_COAL: queue_value[q] = queue_i[q].irq_coal;
        QOFF_QERR: queue_value[q] = queue_i[q].qerr;
        QOFF_CPL_FAIL_IDX: queue_value[q] = queue_i[q].fail_idx;
        QOFF_QSTATUS: begin
          queue_value[q] = {16'd0, sts_i[q].last_err, 6'd0, sts_i[q].busy, sts_i[q].halted};
        end
        default: queue_value[q] = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Range select
  // ---------------------------------------------------------------------------------------------
  always_comb begin : rd_select
    value_o = '0;
    if (!rd_i.high && (rd_i.addr[11:8] == RAS_RANGE)) begin
      value_o = ras_value_i;
    end else if (!rd_i.high && (rd_i.addr[11:8] == GLB_RANGE)) begin
      value_o = glb_value;
    end else if (rule_key) begin
      value_o = key_value_i;
    end else if (rule_perf) begin
      value_o = perf_value_i;
    end else if (!rd_i.high && (rd_i.addr[11:10] == ADDR_QUEUE_BASE[11:10])) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (rd_i.addr[9:QUEUE_STRIDE_LOG2] == QSEL_W'(q)) begin
          value_o = queue_value[q];
        end
      end
    end
  end

  // The queue rule and the RAS injection rule concern writes only.
  logic unused_rdata;

  assign unused_rdata = ^{rule_queue, rule_ras_inj, ctrl_i.sq_head_wdata, ctrl_i.irq_clear,
                          ctrl_i.irq_test, ctrl_i.irq_cq_set};

endmodule

`default_nettype wire
