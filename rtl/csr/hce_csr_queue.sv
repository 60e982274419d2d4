// Configuration registers and command pulses of one queue block of the CSR block.
//
// Function: holds the queue's SQ_BASE (bits [63:6]), CQ_BASE (bits [63:4]), SIZE, CTRL
// (ENABLE, HALT_ON_ERR, WEIGHT), SQ_TAIL and CQ_HEAD, byte-enable merged, and generates its
// command pulses: RESTART (CTRL written with RESTART = 1), SQ_HEAD write (while CTRL.ENABLE is
// 0) and completion ring reset (a SIZE write that is performed). SIZE and the ring bases are
// written only while the queue is disabled and idle (QSTATUS.BUSY = 0); otherwise the register
// keeps its value and the write answers SLVERR (cfg_refused_o, recorded in QERR.CFG_REFUSED).
// Under CFG_LOCK.QCFG a CTRL write keeps HALT_ON_ERR and WEIGHT, and qctrl_locked_o refuses it
// if it tried to change them. Also decodes the queue's IRQ_COAL writes and QERR clears.
// Latency: a register holds its new value, and a pulse is high, the cycle after the write.
// Handshakes: none; the write inputs are one-cycle strobes of the write performed.

`default_nettype none

module hce_csr_queue #(
    parameter int unsigned QueueIdx = 0  // this queue, 0 to 7
) (
    input  wire logic                         clk_i,           // aclk
    input  wire logic                         rst_ni,          // aclk reset
    // Write decode: the write performed, its queue-block target and CFG_LOCK.QCFG
    input  wire hce_csr_map_pkg::csr_wr_t     wr_i,            // write
    input  wire logic                         wr_queue_i,      // queue block
    input  wire logic                         lock_qcfg_i,     // CFG_LOCK.QCFG
    // Refusals decided here, from the raw write
    output logic                              qctrl_locked_o,  // QCTRL locked
    output logic                              cfg_refused_o,   // ring refused
    // Register groups: this queue's IRQ_COAL write and QERR.CFG_REFUSED clear (pulses)
    output logic                              wr_irq_coal_o,   // IRQ_COAL
    output logic                              qerr_clear_o,    // QERR clear
    // Queue manager
    input  wire hce_csr_pkg::qmgr_queue_sts_t sts_i,           // read-back
    output hce_csr_pkg::csr_queue_cfg_t       cfg_o,           // queue regs
    output hce_csr_pkg::csr_queue_cmd_t       cmd_o            // queue pulses
);

  import hce_pkg::*;
  import hce_csr_pkg::*;
  import hce_csr_map_pkg::*;

  // Ring base alignment: submission entries are 64 bytes, completion records 16 bytes.
  localparam int unsigned SQ_BASE_ALIGN_LOG2 = 6;
  localparam int unsigned CQ_BASE_ALIGN_LOG2 = 4;

  // Field positions.
  localparam int unsigned QCTRL_ENABLE_BIT = 0;  // queue CTRL.ENABLE
  localparam int unsigned QCTRL_HALT_BIT = 1;  // queue CTRL.HALT_ON_ERR
  localparam int unsigned QCTRL_RESTART_BIT = 2;  // queue CTRL.RESTART
  localparam int unsigned QCTRL_WEIGHT_LSB = 8;  // queue CTRL.WEIGHT[15:8]
  localparam int unsigned SIZE_SQ_LSB = 0;  // SIZE.SQ_LOG2[3:0]
  localparam int unsigned SIZE_CQ_LSB = 8;  // SIZE.CQ_LOG2[11:8]
  localparam int unsigned QERR_CFG_REFUSED_BIT = 1;  // QERR.CFG_REFUSED, write 1 to clear

  localparam logic [QSEL_W-1:0] QSel = QSEL_W'(QueueIdx);

  if (QueueIdx >= MAX_QUEUES) begin : gen_idx_check
    $error("hce_csr_queue: QueueIdx must be 0 to 7");
  end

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
  logic [                 QSEL_W-1:0] wr_qsel;  // queue of the write
  logic [                        5:0] wr_qoff;  // register offset inside the queue block
  logic [                       31:0] wr_ones;  // bits written with 1
  logic                               wr_this;  // allowed write to this queue block
  logic [                       31:0] merged;  // write merged into the register's value
  logic [                       31:0] old_value;

  assign wr_qsel = wr_i.addr[9:QUEUE_STRIDE_LOG2];
  assign wr_qoff = {wr_i.addr[5:2], 2'b00};
  assign wr_ones = strb_ones(wr_i.data, wr_i.strb);
  assign wr_this = wr_queue_i && (wr_qsel == QSel);
  assign wr_irq_coal_o = wr_this && (wr_qoff == QOFF_IRQ_COAL);
  assign qerr_clear_o = wr_this && (wr_qoff == QOFF_QERR) && wr_ones[QERR_CFG_REFUSED_BIT];

  // Under CFG_LOCK.QCFG a QCTRL write may not change HALT_ON_ERR or WEIGHT (from the raw
  // write, ahead of the refusal it decides).
  assign qctrl_locked_o = wr_i.fire && (wr_qsel == QSel) && (wr_qoff == QOFF_CTRL) &&
                          lock_qcfg_i &&
                          ((merged[QCTRL_HALT_BIT] != halt_on_err_q) ||
                           (merged[QCTRL_WEIGHT_LSB+:8] != weight_q));

  // SIZE and the ring bases are written only while the queue is disabled and idle.
  assign cfg_refused_o = wr_this && (enable_q || sts_i.busy) &&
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
      QOFF_SQ_HEAD:    old_value = {16'd0, sts_i.sq_head};
      QOFF_CQ_HEAD:    old_value = {16'd0, cq_head_q};
      default:         old_value = '0;
    endcase
    merged = strb_merge(old_value, wr_i.data, wr_i.strb);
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
    end else if (wr_this && !cfg_refused_o) begin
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
          if (!lock_qcfg_i) begin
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
      cq_reset_q   <= wr_this && (wr_qoff == QOFF_SIZE) && !cfg_refused_o;
    end
  end

  assign cfg_o.sq_base     = {sq_base_q, SQ_BASE_ALIGN_LOG2'(0)};
  assign cfg_o.cq_base     = {cq_base_q, CQ_BASE_ALIGN_LOG2'(0)};
  assign cfg_o.sq_log2     = sq_log2_q;
  assign cfg_o.cq_log2     = cq_log2_q;
  assign cfg_o.enable      = enable_q;
  assign cfg_o.halt_on_err = halt_on_err_q;
  assign cfg_o.weight      = weight_q;
  assign cfg_o.sq_tail     = sq_tail_q;
  assign cfg_o.cq_head     = cq_head_q;
  assign cmd_o.restart     = restart_q;
  assign cmd_o.sq_head_we  = sq_head_we_q;
  assign cmd_o.cq_reset    = cq_reset_q;

  // A queue register needs no rule fields of the write and reads only SQ_HEAD and BUSY here.
  logic unused_queue;

  assign unused_queue = ^{wr_i.high, wr_i.prot, sts_i.cq_tail, sts_i.halted, sts_i.last_err};

endmodule

`default_nettype wire
