// Write DMA burst splitter: one write command into AXI4 bursts.
//
// Function: cuts the byte range [addr, addr + len) at every address that is a multiple of
// 16 beats (BlkBytes = 16 * DataWidth / 8). Each burst therefore has at most 16 beats and,
// because BlkBytes divides 4 KiB, never crosses a 4 KiB boundary. Only the first burst of a
// command may start inside a beat and only the last may end inside one. A command of zero
// bytes gives one plan entry with zero = 1.
// Latency: the first burst one cycle after the command is taken; then one burst per cycle.
// Handshakes: cmd (valid/ready), plan (valid/ready); the plan entry comes from registers.

`default_nettype none

module hce_wdma_split #(
    parameter int unsigned DataWidth = 128  // AXI data bits, 64 or 128
) (
    input  wire logic                                   clk_i,         // aclk
    input  wire logic                                   rst_ni,        // aclk reset, active low
    // Write command of one source
    input  wire logic                                   cmd_valid_i,   // command present
    output logic                                        cmd_ready_o,   // command taken
    input  wire logic             [hce_pkg::ADDR_W-1:0] cmd_addr_i,    // first destination byte
    input  wire logic             [ hce_pkg::LEN_W-1:0] cmd_len_i,     // bytes
    input  wire hce_pkg::job_id_t                       cmd_job_i,     // its job, to each burst
    // Burst plan, in address order
    output logic                                        plan_valid_o,  // burst present
    input  wire logic                                   plan_ready_i,  // burst taken
    output hce_wdma_pkg::burst_t                        plan_o,        // burst
    // Status
    output logic                                        idle_o         // no command in progress
);

  import hce_pkg::ADDR_W;
  import hce_pkg::LEN_W;
  import hce_wdma_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned LaneW = $clog2(BeatBytes);  // byte lane index bits
  localparam int unsigned BlkBytes = BURST_BEATS * BeatBytes;  // one 16-beat block
  localparam int unsigned BlkW = $clog2(BlkBytes);  // byte offset in a block
  localparam int unsigned BlkAddrW = ADDR_W - BlkW;  // block number bits
  localparam logic [BlkW:0] BLK_BYTES = (BlkW + 1)'(BlkBytes);  // BlkBytes in BlkW + 1 bits

  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_wdma_split: DataWidth must be 64 or 128");
  end
  if (PAGE_BYTES % BlkBytes != 0) begin : gen_bad_block
    $error("hce_wdma_split: a 16-beat block must divide the 4 KiB page");
  end

  logic busy_q;  // a command is being cut
  logic busy_d;
  logic [BlkAddrW-1:0] blk_q;  // block of the next burst
  logic [BlkAddrW-1:0] blk_d;
  logic [BlkW-1:0] off_q;  // byte offset of the next burst in its block
  logic [BlkW-1:0] off_d;
  logic [LEN_W-1:0] rem_q;  // bytes left, the next burst's included
  logic [LEN_W-1:0] rem_d;
  logic [BlkW:0] lim_q;  // bytes from the next burst's start to its block's end
  logic [BlkW:0] lim_d;
  hce_pkg::job_id_t job_q;  // job of the command being cut
  logic load;  // take a command of one or more bytes
  logic advance;  // the next burst is taken
  logic last;  // the next burst is the command's last
  burst_t burst_plan;
  burst_t zero_plan;
  // Only the beat-number bits of these two offsets are used.
  // verilator lint_off UNUSEDSIGNAL
  logic [BlkW:0] end_off;  // offset of the last burst's final byte in its block
  logic [BlkW-1:0] off_inv;  // BlkBytes - 1 - off: last byte of a burst that fills its block
  // verilator lint_on UNUSEDSIGNAL

  // The command is taken only while no command is being cut and the plan can take an entry,
  // so that a command of zero bytes passes straight to the plan.
  assign cmd_ready_o = !busy_q && plan_ready_i;
  assign load = cmd_valid_i && cmd_ready_o && (cmd_len_i != '0);
  assign advance = busy_q && plan_ready_i;

  // Burst extent: the whole remainder when it ends inside this block, else up to the block end.
  assign last = ({{(LEN_W - BlkW - 1) {1'b0}}, lim_q} >= rem_q);
  assign end_off = {1'b0, off_q} + rem_q[BlkW:0] - 1'b1;
  assign off_inv = ~off_q;

  // Burst entry while a command is being cut.
  always_comb begin : burst_entry
    burst_plan.addr = {blk_q, off_q};
    burst_plan.len_m1 = last ? (end_off[BlkW-1:LaneW] - off_q[BlkW-1:LaneW])
                             : off_inv[BlkW-1:LaneW];
    burst_plan.last = last;
    burst_plan.zero = 1'b0;
    burst_plan.job = job_q;
  end

  // Entry of a zero-byte command, straight from the input.
  always_comb begin : zero_entry
    zero_plan = '0;
    zero_plan.addr = cmd_addr_i;
    zero_plan.last = 1'b1;
    zero_plan.zero = 1'b1;
    zero_plan.job = cmd_job_i;
  end

  assign plan_valid_o = busy_q || (cmd_valid_i && (cmd_len_i == '0));
  assign plan_o = busy_q ? burst_plan : zero_plan;

  // Next command position: load a command, or step to the next block.
  always_comb begin : position_next
    busy_d = busy_q;
    blk_d  = blk_q;
    off_d  = off_q;
    rem_d  = rem_q;
    lim_d  = lim_q;
    if (load) begin
      busy_d = 1'b1;
      blk_d  = cmd_addr_i[ADDR_W-1:BlkW];
      off_d  = cmd_addr_i[BlkW-1:0];
      rem_d  = cmd_len_i;
      lim_d  = BLK_BYTES - {1'b0, cmd_addr_i[BlkW-1:0]};
    end else if (advance) begin
      busy_d = !last;
      blk_d  = blk_q + 1'b1;
      off_d  = '0;
      rem_d  = rem_q - {{(LEN_W - BlkW - 1) {1'b0}}, lim_q};
      lim_d  = BLK_BYTES;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : busy_reg
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // Position registers: datapath, loaded on a new command or a taken burst.
  always_ff @(posedge clk_i) begin : position_reg
    if (load || advance) begin
      blk_q <= blk_d;
      off_q <= off_d;
      rem_q <= rem_d;
      lim_q <= lim_d;
    end
    if (load) begin
      job_q <= cmd_job_i;
    end
  end

  assign idle_o = !busy_q;

endmodule

`default_nettype wire
