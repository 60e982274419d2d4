// Abacus-HCE write DMA definitions.
//
// Function: the burst plan entry passed between the stages of the write DMA, the AXI4 write ID
// base, the AXI4 encodings the write DMA drives or decodes, and the burst limits.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_wdma_pkg;

  localparam int unsigned BURST_BEATS = 16;  // longest burst, AXI4 INCR beats
  localparam int unsigned BURST_LEN_W = 4;  // beats - 1 of one burst
  localparam int unsigned AXI_LEN_W = 8;  // AxLEN width
  localparam int unsigned MAX_OUTSTANDING = 8;  // write bursts in flight, at most
  localparam int unsigned PAGE_BYTES = 4096;  // no burst crosses this boundary
  localparam logic [hce_pkg::AXI_ID_W-1:0] WR_ID_BASE = 6'h20;  // write ID = base + slot
  localparam int unsigned SRC_ID_W = 3;  // source field of wr_cmd_t and wr_done_t
  localparam logic [1:0] RESP_OKAY = 2'b00;  // BRESP; OKAY and EXOKAY count as success
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0010;  // normal non-cacheable non-bufferable

  // One burst of a command, or a command of zero bytes (zero = 1, no beat, no AXI traffic).
  typedef struct packed {
    logic [hce_pkg::ADDR_W-1:0] addr;    // first byte written by the burst
    logic [BURST_LEN_W-1:0]     len_m1;  // beats - 1
    logic                       last;    // final burst of its command
    logic                       zero;    // command of zero bytes
    hce_pkg::job_id_t           job;     // the command's job (wr_cmd_t.job)
  } burst_t;

endpackage

`default_nettype wire
