// Abacus-HCE CSR block: register map and the interfaces between its register groups.
//
// Function: the byte addresses of the global registers, the register offsets of a queue block,
// the AXI4-Lite response codes, the packed structs that carry a write and a read from the
// AXI4-Lite front end (hce_csr_axil) to the register groups and their refusals and read views
// back, and the byte-enable functions every register group applies to a write.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_csr_map_pkg;

  // Register byte addresses (12-bit map).
  localparam int unsigned CSR_ADDR_W = 12;
  localparam logic [11:0] ADDR_VERSION = 12'h000;
  localparam logic [11:0] ADDR_CAP_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_CAP_ALGS = 12'h008;
  localparam logic [11:0] ADDR_CAP_SIZES = 12'h00C;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_STATUS = 12'h014;
  localparam logic [11:0] ADDR_IP_ID = 12'h018;
  localparam logic [11:0] ADDR_CAP_FEAT = 12'h01C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ADDR_IRQ_TEST = 12'h028;
  localparam logic [11:0] ADDR_COAL_CTRL = 12'h02C;
  localparam logic [11:0] ADDR_ERR_CAUSE = 12'h030;
  localparam logic [11:0] ADDR_ERR_CAUSE_EN = 12'h034;
  localparam logic [11:0] ADDR_ERR_ADDR = 12'h038;
  localparam logic [11:0] ADDR_CFG_LOCK = 12'h03C;
  localparam logic [11:0] ADDR_QUEUE_BASE = 12'h400;  // queue q block at base + q * stride
  localparam int unsigned QUEUE_STRIDE_LOG2 = 6;  // 0x40 bytes per queue block
  localparam int unsigned QSEL_W = 10 - QUEUE_STRIDE_LOG2;  // queue field, bits [9:6]

  // Address bits 11:8 of the global block and of the RAS range (0x100 to 0x1FF).
  localparam logic [3:0] GLB_RANGE = 4'h0;
  localparam logic [3:0] RAS_RANGE = 4'h1;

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

  // AXI4-Lite responses.
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned CFG_LOCK_W = 3;  // CFG_LOCK bits (hce_pkg::cfg_lock_e)

  // A write as the front end performs it: valid (fire) in the one cycle in which both its AW
  // and its W are present.
  typedef struct packed {
    logic        fire;  // the write is performed this cycle
    logic [11:2] addr;  // word address
    logic        high;  // address bits above the 12-bit map are not zero
    logic [2:0]  prot;  // AWPROT
    logic [31:0] data;  // WDATA
    logic [3:0]  strb;  // WSTRB
  } csr_wr_t;

  // A read as the front end holds it: valid (held) for one cycle, the cycle before R.
  typedef struct packed {
    logic        held;  // the read address is held this cycle
    logic [11:2] addr;  // word address
    logic        high;  // address bits above the 12-bit map are not zero
    logic [2:0]  prot;  // ARPROT
  } csr_rd_t;

  // Refusal of an access, by ERR_CAUSE cause, at most one bit set; each bit is qualified by the
  // write performed or the read held.
  typedef struct packed {
    logic decode;  // unmapped, or a write to a read-only register
    logic prot;    // AxPROT does not meet the rule
    logic locked;  // refused by CFG_LOCK, by the key path, or a busy queue's ring configuration
  } csr_refuse_t;

  // Read views of the global registers held outside the global register group.
  typedef struct packed {
    logic [CFG_LOCK_W-1:0] cfg_lock;    // CFG_LOCK
    logic [7:0]            err_cause;   // ERR_CAUSE
    logic [7:0]            err_enable;  // ERR_CAUSE_EN
    logic [31:0]           err_addr;    // ERR_ADDR
    logic [31:0]           coal_ctrl;   // COAL_CTRL
  } csr_glb_view_t;

  // Read views of the registers of a queue block held outside the queue register group.
  typedef struct packed {
    logic [31:0] qerr;      // QERR
    logic [31:0] fail_idx;  // CPL_FAIL_IDX
    logic [31:0] irq_coal;  // IRQ_COAL
  } csr_queue_view_t;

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

endpackage

`default_nettype wire
