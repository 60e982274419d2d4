// Abacus-HCE CSR block to queue manager interface.
//
// Function: the packed structs that carry the queue configuration and the software commands
// from the CSR block (hce_csr) to the queue manager (hce_qmgr), and the queue state back for
// register reads.
// Latency and handshakes: none (definitions only). Configuration fields are levels; the
// command fields (restart, SQ_HEAD write, completion ring reset, interrupt set and clear) are
// one-cycle pulses, one per AXI4-Lite write transaction.

`default_nettype none

package hce_csr_pkg;

  // Interrupt vector: one bit per completion queue, then the error bit.
  localparam int unsigned IRQ_W = hce_pkg::MAX_QUEUES + 1;
  localparam int unsigned IRQ_ERR_BIT = hce_pkg::MAX_QUEUES;

  // Per-queue configuration (levels, straight from the queue block registers).
  typedef struct packed {
    logic [hce_pkg::ADDR_W-1:0]      sq_base;      // SQ_BASE_HI:LO, bits [5:0] zero
    logic [hce_pkg::ADDR_W-1:0]      cq_base;      // CQ_BASE_HI:LO, bits [3:0] zero
    logic [hce_pkg::RING_LOG2_W-1:0] sq_log2;      // SIZE[3:0]
    logic [hce_pkg::RING_LOG2_W-1:0] cq_log2;      // SIZE[11:8]
    logic                            enable;       // CTRL.ENABLE
    logic                            halt_on_err;  // CTRL.HALT_ON_ERR
    logic [7:0]                      weight;       // CTRL.WEIGHT, 0 counts as 1
    logic [hce_pkg::RING_IDX_W-1:0]  sq_tail;      // SQ_TAIL doorbell
    logic [hce_pkg::RING_IDX_W-1:0]  cq_head;      // CQ_HEAD consumer index
  } csr_queue_cfg_t;

  // Per-queue software commands (one-cycle pulses). The queue manager ignores sq_head_we and
  // cq_reset while the queue has work outstanding (QSTATUS.BUSY).
  typedef struct packed {
    logic restart;     // CTRL.RESTART written with 1
    logic sq_head_we;  // SQ_HEAD written while CTRL.ENABLE = 0 (value in csr_ctrl_t)
    logic cq_reset;    // SIZE written while CTRL.ENABLE = 0: CQ_TAIL to 0, phase to 1
  } csr_queue_cmd_t;

  // Global control from the CSR block to the queue manager.
  typedef struct packed {
    logic                           enable;         // CTRL.ENABLE (level)
    logic [hce_pkg::RING_IDX_W-1:0] sq_head_wdata;  // value of an SQ_HEAD write
    logic [IRQ_W-1:0]               irq_enable;     // IRQ_ENABLE (level)
    logic [IRQ_W-1:0]               irq_clear;      // IRQ_STATUS write-1-to-clear (pulse)
    logic [IRQ_W-1:0]               irq_test;       // IRQ_TEST write-1-to-set (pulse)
    logic [hce_pkg::MAX_QUEUES-1:0] irq_cq_set;     // IRQ_STATUS.CQ set by coalescing (pulse)
  } csr_ctrl_t;

  // Per-queue state from the queue manager for register reads.
  typedef struct packed {
    logic [hce_pkg::RING_IDX_W-1:0] sq_head;   // SQ_HEAD
    logic [hce_pkg::RING_IDX_W-1:0] cq_tail;   // CQ_TAIL
    logic                           halted;    // QSTATUS.HALTED
    logic                           busy;      // QSTATUS.BUSY
    logic [hce_pkg::STATUS_W-1:0]   last_err;  // QSTATUS.LAST_ERR
  } qmgr_queue_sts_t;

  // Record reports of the queue manager, for coalescing and the counters (one-cycle pulses,
  // at most one queue per cycle, in the cycle the completion writer reports the record).
  typedef struct packed {
    logic [hce_pkg::MAX_QUEUES-1:0] done;     // a record of queue q written, any status
    logic [hce_pkg::MAX_QUEUES-1:0] irq;      // ... with FLAG_IRQ and ST_OK
    logic [hce_pkg::MAX_QUEUES-1:0] err;      // ... with a status other than ST_OK
    logic                           sts_err;  // a record written with a status other than ST_OK
    logic                           sts_key;  // ... with ST_KEY_POLICY, _ZEROIZED or ST_ECC_KEY
  } qmgr_rec_evt_t;

  // Global state from the queue manager for register reads.
  typedef struct packed {
    logic [IRQ_W-1:0] irq_status;  // IRQ_STATUS
    qmgr_rec_evt_t    rec;         // record reports
  } qmgr_glb_sts_t;

endpackage

`default_nettype wire
