// Global control and interrupt registers of the CSR block.
//
// Function: holds CTRL.ENABLE and IRQ_ENABLE, generates the one-cycle pulses CTRL.ABORT,
// IRQ_STATUS write-1-to-clear and IRQ_TEST write-1-to-set (with the error bit set by an
// enabled ERR_CAUSE event), passes the coalescing unit's IRQ_STATUS.CQ set pulses on, and
// keeps the value of the last SQ_HEAD write (byte-enable merged into the addressed queue's
// SQ_HEAD) that travels with the queue's SQ_HEAD write pulse. Interrupt bits of queues that
// are not built are not stored and read 0.
// Latency: a register holds its new value, and a pulse is high, the cycle after the write.
// Handshakes: none; the write inputs are one-cycle strobes of the write performed.

`default_nettype none

module hce_csr_glb #(
    parameter int unsigned NumQueues = 8  // queue blocks present, 1 to 8
) (
    input  wire logic                                         clk_i,          // aclk
    input  wire logic                                         rst_ni,         // aclk reset
    // Write decode: the write performed and its allowed targets
    input  wire hce_csr_map_pkg::csr_wr_t                     wr_i,           // write
    input  wire logic                                         wr_glb_i,       // global
    input  wire logic                                         wr_queue_i,     // queue block
    // Queue manager: each queue's SQ_HEAD, for the byte-enable merge of an SQ_HEAD write
    input  wire hce_csr_pkg::qmgr_queue_sts_t [NumQueues-1:0] sts_i,          // read-back
    // Interrupt sources inside the CSR block (pulses)
    input  wire logic                                         err_irq_set_i,  // ERR_CAUSE
    input  wire logic                         [NumQueues-1:0] coal_cq_set_i,  // coalescing
    // Queue manager and engine
    output hce_csr_pkg::csr_ctrl_t                            ctrl_o,         // global
    output logic                                              abort_o         // CTRL.ABORT
);

  import hce_pkg::*;
  import hce_csr_pkg::*;
  import hce_csr_map_pkg::*;

  localparam int unsigned CTRL_ENABLE_BIT = 0;  // CTRL.ENABLE
  localparam int unsigned CTRL_ABORT_BIT = 1;  // CTRL.ABORT

  // Interrupt bits that exist: one per queue built, and the error bit. The others read 0.
  localparam logic [IRQ_W-1:0] IRQ_PRESENT = IRQ_W'((1 << NumQueues) - 1) |
                                             IRQ_W'(1 << IRQ_ERR_BIT);

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_glb: NumQueues must be 1 to 8");
  end

  logic                  glb_enable_q;  // CTRL.ENABLE
  logic [     IRQ_W-1:0] irq_enable_q;  // IRQ_ENABLE
  logic                  abort_q;  // CTRL.ABORT pulse
  logic [     IRQ_W-1:0] irq_clear_q;  // IRQ_STATUS write-1-to-clear pulse
  logic [     IRQ_W-1:0] irq_test_q;  // IRQ_TEST pulse
  logic [RING_IDX_W-1:0] sq_head_wdata_q;  // value of the last SQ_HEAD write
  logic                  wr_ctrl;
  logic                  wr_irq_status;
  logic                  wr_irq_enable;
  logic                  wr_irq_test;
  logic [          31:0] wr_ones;  // bits written with 1
  logic [          31:0] ctrl_merged;
  logic [          31:0] irq_enable_merged;

  // Register select and byte-enable merges of a global write.
  always_comb begin : glb_decode
    wr_ctrl           = wr_glb_i && (wr_i.addr[9:2] == ADDR_CTRL[9:2]);
    wr_irq_status     = wr_glb_i && (wr_i.addr[9:2] == ADDR_IRQ_STATUS[9:2]);
    wr_irq_enable     = wr_glb_i && (wr_i.addr[9:2] == ADDR_IRQ_ENABLE[9:2]);
    wr_irq_test       = wr_glb_i && (wr_i.addr[9:2] == ADDR_IRQ_TEST[9:2]);
    wr_ones           = strb_ones(wr_i.data, wr_i.strb);
    ctrl_merged       = strb_merge({31'd0, glb_enable_q}, wr_i.data, wr_i.strb);
    irq_enable_merged = strb_merge(32'(irq_enable_q), wr_i.data, wr_i.strb);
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
                     (err_irq_set_i ? IRQ_W'(1 << IRQ_ERR_BIT) : '0);
    end
  end

  // The SQ_HEAD value travels with the pulse; one register serves every queue.
  logic [QSEL_W-1:0] wr_qsel;
  logic [      31:0] sq_head_merged;
  logic [      31:0] sq_head_old;

  assign wr_qsel = wr_i.addr[9:QUEUE_STRIDE_LOG2];

  always_comb begin : sq_head_merge
    sq_head_old = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (wr_qsel == QSEL_W'(q)) begin
        sq_head_old = {16'd0, sts_i[q].sq_head};
      end
    end
    sq_head_merged = strb_merge(sq_head_old, wr_i.data, wr_i.strb);
  end

  always_ff @(posedge clk_i) begin : sq_head_data_regs
    if (wr_queue_i && ({wr_i.addr[5:2], 2'b00} == QOFF_SQ_HEAD)) begin
      sq_head_wdata_q <= sq_head_merged[RING_IDX_W-1:0];
    end
  end

  assign ctrl_o.enable        = glb_enable_q;
  assign ctrl_o.sq_head_wdata = sq_head_wdata_q;
  assign ctrl_o.irq_enable    = irq_enable_q;
  assign ctrl_o.irq_clear     = irq_clear_q;
  assign ctrl_o.irq_test      = irq_test_q;
  assign ctrl_o.irq_cq_set    = MAX_QUEUES'(coal_cq_set_i);
  assign abort_o              = abort_q;

  // The upper bits of the merged words hold no field; a global write needs no rule fields.
  logic unused_glb;

  assign unused_glb = ^{irq_enable_merged[31:IRQ_W], sq_head_merged[31:RING_IDX_W],
                        ctrl_merged[31:1], wr_ones[31:IRQ_W], wr_i.fire, wr_i.high, wr_i.prot,
                        wr_i.addr[11:10]};

endmodule

`default_nettype wire
