// Read DMA command splitter, one per client.
//
// Function: buffers two read commands of one client and cuts the command at the head into AXI4
// INCR bursts of at most BurstBeats beats. A burst never crosses a boundary of BurstBytes bytes
// (BurstBeats full beats); BurstBytes divides 4096, so no burst crosses a 4 KiB boundary (AMBA
// AXI and ACE Protocol Specification, section A3.4.1). The first burst of a command starts at the
// beat that holds the command's first byte; every later burst starts on a BurstBytes boundary.
// A command of 0 bytes with last = 0 is dropped; one with last = 1 gives one burst request
// without AXI traffic (has_data = 0) that closes the client's stream.
// Latency: a command accepted in cycle t is offered as a burst request from cycle t + 1; the next
// burst of the same command is offered in the cycle after a grant (one burst per cycle).
// Handshakes: cmd_valid_i/cmd_ready_o (valid/ready, two-entry FIFO); burst_valid_o/burst_ready_i
// (the request and its payload stay until burst_ready_i, the issue grant of that cycle).

`default_nettype none

module hce_rdma_split #(
    parameter  int unsigned DataWidth  = 128,                    // AXI data bits, 64 or 128
    parameter  int unsigned BurstBeats = 16,                     // beats per full burst
    // Derived widths, not to be overridden
    localparam int unsigned BeatBytes  = DataWidth / 8,
    localparam int unsigned BeatIdxW   = $clog2(BeatBytes),
    localparam int unsigned KeepW      = $clog2(BeatBytes + 1),
    localparam int unsigned LenW       = $clog2(BurstBeats)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Commands from the client
    input wire logic cmd_valid_i,  // command valid
    output logic cmd_ready_o,  // command FIFO has room
    input wire hce_pkg::rd_cmd_t cmd_i,  // command (client field ignored)
    // Burst request to the issue arbiter
    output logic burst_valid_o,  // a burst request is offered
    input wire logic burst_ready_i,  // the request is issued this cycle
    output logic [hce_pkg::ADDR_W-1:0] burst_addr_o,  // beat-aligned start address
    output logic [LenW-1:0] burst_len_o,  // AXI4 ARLEN: beats - 1
    output logic [BeatIdxW-1:0] burst_first_o,  // first valid byte of beat 0
    output logic [KeepW-1:0] burst_end_o,  // valid bytes of the last beat
    output logic burst_data_o,  // 1: AXI burst; 0: 0-byte close
    output logic burst_cmd_end_o,  // last burst of the command
    output logic burst_close_o,  // last burst of a cmd.last command
    // Status
    output logic busy_o  // a command is held
);

  import hce_pkg::*;

  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned WinW = $clog2(BurstBytes);  // byte offset within a window
  localparam int unsigned CmdFifoDepth = 2;

  // -----------------------------------------------------------------------------------------------
  // Command FIFO
  // -----------------------------------------------------------------------------------------------
  logic fifo_split_valid;  // a command is at the FIFO head
  logic split_fifo_pop;  // the head command is finished or dropped
  /* verilator lint_off UNUSEDSIGNAL */
  rd_cmd_t fifo_split_cmd;  // head command (its client field is not used: the port decides)
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(CmdFifoDepth+1)-1:0] fifo_level;

  hce_fifo_sync #(
      .Width($bits(rd_cmd_t)),
      .Depth(CmdFifoDepth)
  ) u_cmd_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(cmd_valid_i),
      .wr_ready_o(cmd_ready_o),
      .wr_data_i (cmd_i),
      .rd_valid_o(fifo_split_valid),
      .rd_ready_i(split_fifo_pop),
      .rd_data_o (fifo_split_cmd),
      .level_o   (fifo_level)
  );

  // -----------------------------------------------------------------------------------------------
  // Progress through the head command: after its first burst, the next burst's address and the
  // bytes still to read come from these registers instead of the FIFO head.
  // -----------------------------------------------------------------------------------------------
  logic              started_q;  // at least one burst of the head command was issued
  logic              started_d;
  logic [ADDR_W-1:0] addr_q;  // next burst's window-aligned address
  logic [ADDR_W-1:0] addr_d;
  logic [ LEN_W-1:0] rem_q;  // bytes of the head command not yet requested
  logic [ LEN_W-1:0] rem_d;
  logic              progress_en;

  logic [ADDR_W-1:0] cur_addr;  // byte address of this burst's first byte
  logic [ LEN_W-1:0] cur_len;  // bytes of the command from cur_addr on

  always_comb begin : cur_sel
    cur_addr = started_q ? addr_q : fifo_split_cmd.addr;
    cur_len  = started_q ? rem_q : fifo_split_cmd.len;
  end

  // -----------------------------------------------------------------------------------------------
  // Burst arithmetic. Only narrow adders depend on the offset; the remaining length needs one
  // LEN_W-bit subtraction, which feeds only the progress registers.
  // -----------------------------------------------------------------------------------------------
  logic [WinW-1:0] win_off;  // offset of cur_addr within its BurstBytes window
  logic [  WinW:0] win_left;  // bytes from cur_addr to the window end, 1..BurstBytes
  logic            fits;  // the rest of the command ends in this window
  logic [  WinW:0] burst_bytes;  // bytes of this burst, 0..BurstBytes
  logic [WinW-1:0] end_off;  // offset of the burst's last byte within the window
  logic            len_zero;  // 0-byte command
  logic            drop;  // 0-byte command without last: no request

  always_comb begin : burst_calc
    win_off     = cur_addr[WinW-1:0];
    win_left    = (WinW + 1)'(BurstBytes) - {1'b0, win_off};
    fits        = (cur_len[LEN_W-1:WinW+1] == '0) && (cur_len[WinW:0] <= win_left);
    burst_bytes = fits ? cur_len[WinW:0] : win_left;
    // burst_bytes >= 1 whenever end_off is used, so the last byte stays in the window.
    end_off     = WinW'({1'b0, win_off} + burst_bytes - (WinW + 1)'(1'b1));
    len_zero    = (cur_len == '0);
    drop        = fifo_split_valid && len_zero && !fifo_split_cmd.last;
  end

  always_comb begin : burst_out
    burst_valid_o = fifo_split_valid && !drop;
    burst_addr_o = {cur_addr[ADDR_W-1:BeatIdxW], {BeatIdxW{1'b0}}};
    burst_len_o = end_off[WinW-1:BeatIdxW] - win_off[WinW-1:BeatIdxW];
    burst_first_o = win_off[BeatIdxW-1:0];
    burst_end_o = KeepW'(end_off[BeatIdxW-1:0]) + KeepW'(1'b1);
    burst_data_o = !len_zero;
    burst_cmd_end_o = fits;
    burst_close_o = fits && fifo_split_cmd.last;
  end

  // -----------------------------------------------------------------------------------------------
  // Next state of the progress registers
  // -----------------------------------------------------------------------------------------------
  logic granted;

  always_comb begin : progress_next
    granted        = burst_valid_o && burst_ready_i;
    split_fifo_pop = (granted && fits) || drop;
    progress_en    = granted || drop;
    started_d      = granted && !fits;
    addr_d         = {cur_addr[ADDR_W-1:WinW] + (ADDR_W - WinW)'(1'b1), {WinW{1'b0}}};
    rem_d          = cur_len - LEN_W'(win_left);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : started_reg
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (progress_en) begin
      started_q <= started_d;
    end
  end

  // Datapath: loaded with every grant that leaves the command unfinished.
  always_ff @(posedge clk_i) begin : progress_reg
    if (granted && !fits) begin
      addr_q <= addr_d;
      rem_q  <= rem_d;
    end
  end

  assign busy_o = fifo_split_valid || (fifo_level != '0);

endmodule

`default_nettype wire
