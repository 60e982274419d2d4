// Read DMA command splitter, one per client.
//
// Function: buffers CmdDepth read commands of one client and cuts the command at the head into
// AXI4 INCR bursts of at most BurstBeats beats. A burst never crosses a boundary of BurstBytes
// bytes (BurstBeats full beats); BurstBytes divides 4096, so no burst crosses a 4 KiB boundary
// (AMBA AXI and ACE Protocol Specification, section A3.4.1). The first burst of a command starts
// at the beat that holds the command's first byte; every later burst starts on a BurstBytes
// boundary. A command of 0 bytes with last = 0 is dropped; one with last = 1 gives one burst
// request without AXI traffic (has_data = 0) that closes the client's stream. Each request
// names the command's job; with DescIndex (the descriptor fetch, whose command reads consecutive
// 64-byte ring entries) its sq_index is that of the descriptor the burst starts in.
// Latency: a command offered while the FIFO is empty has its first burst computed in the same
// cycle (the FIFO is passed through; it is written only if the command outlives that cycle) and
// registered in the request slice: the request is offered in the next cycle. The slice takes
// the command's next burst in the cycle after, or two cycles after when the burst crossed a
// 4 KiB page (the page number is incremented in a cycle of its own).
// Handshakes: cmd_valid_i/cmd_ready_o (valid/ready, CmdDepth-entry FIFO);
// burst_valid_o/burst_ready_i (the request and its payload come from the slice's registers and
// stay until burst_ready_i, the issue grant of that cycle).

`default_nettype none

module hce_rdma_split #(
    parameter  int unsigned DataWidth  = 128,                    // AXI data bits, 64 or 128
    parameter  int unsigned BurstBeats = 16,                     // beats per full burst
    parameter  int unsigned CmdDepth   = 4,                      // command FIFO entries
    parameter  bit          DescIndex  = 1'b0,                   // commands read descriptors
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
    output logic burst_job_valid_o,  // the command names a job
    output hce_pkg::job_id_t burst_job_o,  // that job (DescIndex: the burst's first descriptor)
    // Status
    output logic busy_o  // a command or a burst request is held
);

  import hce_pkg::*;

  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned WinW = $clog2(BurstBytes);  // byte offset within a window
  localparam int unsigned PageW = 12;  // byte offset within a 4 KiB page
  localparam int unsigned DescShift = $clog2(DESC_BYTES);  // descriptor bytes, log2
  localparam int unsigned DescOffW = PageW - DescShift;  // descriptor offset within 4 KiB
  // A core lane client holds at most MaxJobs (2) jobs reserved by the dispatcher, each with at
  // most two commands (N and S, then the message): four entries take every command of a lane's
  // jobs, so the dispatcher's shared issue stage never waits on a lane busy with a long read.
  localparam int unsigned CmdFifoDepth = CmdDepth;

  if (CmdDepth < 2) begin : gen_depth_check
    $error("hce_rdma_split: CmdDepth must be at least 2, got %0d", CmdDepth);
  end
  if (WinW >= PageW) begin : gen_win_check
    $error("hce_rdma_split: BurstBeats x DataWidth/8 must be less than 4 KiB");
  end
  if (DescIndex && WinW < DescShift) begin : gen_desc_check
    $error("hce_rdma_split: a burst window must hold whole descriptors");
  end

  // -----------------------------------------------------------------------------------------------
  // Command FIFO, passed through while empty: a command is offered as a burst request in the
  // cycle it arrives and stored only if it is not finished (or dropped) in that cycle.
  // -----------------------------------------------------------------------------------------------
  logic head_valid;  // a command is at the head, stored or passed through
  logic split_head_done;  // the head command is finished or dropped this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  rd_cmd_t head_cmd;  // head command (its client field is not used: the port decides)
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(CmdFifoDepth+1)-1:0] fifo_level;

  hce_fifo_sync #(
      .Width      ($bits(rd_cmd_t)),
      .Depth      (CmdFifoDepth),
      .FallThrough(1'b1)
  ) u_cmd_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(cmd_valid_i),
      .wr_ready_o(cmd_ready_o),
      .wr_data_i (cmd_i),
      .rd_valid_o(head_valid),
      .rd_ready_i(split_head_done),
      .rd_data_o (head_cmd),
      .level_o   (fifo_level)
  );

  // -----------------------------------------------------------------------------------------------
  // Progress through the head command: after its first burst, the next burst's address and the
  // bytes still to read come from these registers instead of the head. A started command is
  // always a stored one (a passed-through command that outlives its first cycle is stored).
  // -----------------------------------------------------------------------------------------------
  logic              started_q;  // at least one burst of the head command was issued
  logic              started_d;
  logic [ADDR_W-1:0] addr_q;  // next burst's window-aligned address
  logic [ADDR_W-1:0] addr_d;
  logic              page_inc_q;  // addr_q's page number is still to be incremented
  logic [ LEN_W-1:0] rem_q;  // bytes of the head command not yet requested
  logic [ LEN_W-1:0] rem_d;
  logic              progress_en;

  logic [ADDR_W-1:0] cur_addr;  // byte address of this burst's first byte
  logic [ LEN_W-1:0] cur_len;  // bytes of the command from cur_addr on

  always_comb begin : cur_sel
    cur_addr = started_q ? addr_q : head_cmd.addr;
    cur_len  = started_q ? rem_q : head_cmd.len;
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
    drop        = head_valid && !started_q && len_zero && !head_cmd.last;
  end

  // One burst request: what the issue stage and the slot table take with a grant.
  typedef struct packed {
    logic [ADDR_W-1:BeatIdxW] beat_addr;   // start address in beats
    logic [LenW-1:0]          len;         // AXI4 ARLEN
    logic [BeatIdxW-1:0]      first;       // first valid byte of beat 0
    logic [KeepW-1:0]         last_bytes;  // valid bytes of the last beat
    logic                     data;        // AXI burst (not a close)
    logic                     cmd_end;     // last burst of the command
    logic                     close;       // last burst of a cmd.last command
    logic                     job_valid;   // the command names a job
    job_id_t                  job;         // that job
  } burst_req_t;

  // Descriptor fetch: a started command's next burst starts on a window boundary, so a whole
  // number of descriptors past the command's first (a descriptor fetch reads less than 4 KiB,
  // so the offset within the page is the offset within the command). Registers only: the
  // offset is 0 while the command is not started (and possibly passed through).
  logic [RING_IDX_W-1:0] desc_first;  // sq_index of the descriptor this burst starts in
  logic [  DescOffW-1:0] desc_off;

  always_comb begin : desc_index
    desc_off   = '0;
    desc_first = head_cmd.job.sq_index;
    if (DescIndex) begin
      if (started_q) begin
        desc_off = addr_q[PageW-1:DescShift] - head_cmd.addr[PageW-1:DescShift];
      end
      desc_first = head_cmd.job.sq_index + RING_IDX_W'(desc_off);
    end
  end

  logic       split_req_valid;  // a burst is computed this cycle
  logic       req_split_ready;  // the request slice takes it
  burst_req_t split_req;
  burst_req_t req_out;

  always_comb begin : burst_out
    split_req_valid        = head_valid && !drop && !page_inc_q;
    split_req.beat_addr    = cur_addr[ADDR_W-1:BeatIdxW];
    split_req.len          = end_off[WinW-1:BeatIdxW] - win_off[WinW-1:BeatIdxW];
    split_req.first        = win_off[BeatIdxW-1:0];
    split_req.last_bytes   = KeepW'(end_off[BeatIdxW-1:0]) + KeepW'(1'b1);
    split_req.data         = !len_zero;
    split_req.cmd_end      = fits;
    split_req.close        = fits && head_cmd.last;
    split_req.job_valid    = head_cmd.job_valid;
    split_req.job.queue    = head_cmd.job.queue;
    split_req.job.sq_index = desc_first;
  end

  // Request slice. The burst arithmetic (the length's zero and window tests, the end offset's
  // carry chain, ARLEN) ends in its registers, and the issue arbiter, the grant multiplexer, the
  // slot table and the AR slice start from them: the two halves are not one path. Its ready
  // comes from a flop, so no path runs from the issue grant into the FIFO or the progress
  // registers either. It takes a burst every cycle while its output drains. Cost: a command's
  // first request one cycle after the command.
  hce_reg_slice #(
      .Width($bits(burst_req_t))
  ) u_req_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (split_req_valid),
      .in_ready_o (req_split_ready),
      .in_data_i  (split_req),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_ready_i),
      .out_data_o (req_out)
  );

  always_comb begin : burst_port
    burst_addr_o      = {req_out.beat_addr, {BeatIdxW{1'b0}}};
    burst_len_o       = req_out.len;
    burst_first_o     = req_out.first;
    burst_end_o       = req_out.last_bytes;
    burst_data_o      = req_out.data;
    burst_cmd_end_o   = req_out.cmd_end;
    burst_close_o     = req_out.close;
    burst_job_valid_o = req_out.job_valid;
    burst_job_o       = req_out.job;
  end

  // -----------------------------------------------------------------------------------------------
  // Next state of the progress registers. The next window is the window index inside the page
  // plus one; at the end of a page the page number is incremented in the following cycle, from
  // addr_q alone, while no burst is offered. No wide carry chain starts at the head.
  // -----------------------------------------------------------------------------------------------
  logic granted;  // the request slice takes this burst
  logic page_end;  // this burst's window is the last of its page

  // Bytes left after this burst, cur_len - win_left, with win_left at most one window: a
  // (WinW + 1)-bit subtraction and, for the bits above, either cur_len's bits or those bits
  // minus one (the borrow), the decrement built as ~(~x + 1) on the prefix incrementer. The
  // path from the head (possibly the client's command register) stays short.
  logic [WinW+1:0] rem_low;  // low difference and its borrow in the top bit
  logic [LEN_W-1:WinW+1] len_high_dec;  // cur_len's high bits minus one
  logic [LEN_W-1:WinW+1] len_high_inv_inc;
  logic [LEN_W-1:WinW+1] rem_high;

  assign rem_low = {1'b0, cur_len[WinW:0]} - {1'b0, win_left};

  hce_inc_prefix #(
      .Width(LEN_W - WinW - 1)
  ) u_len_dec (
      .a_i    (~cur_len[LEN_W-1:WinW+1]),
      .sum_o  (len_high_inv_inc),
      // verilator lint_off PINCONNECTEMPTY
      // carry out unused: no borrow out of the top while bytes remain
      .carry_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign len_high_dec = ~len_high_inv_inc;
  assign rem_high     = rem_low[WinW+1] ? len_high_dec : cur_len[LEN_W-1:WinW+1];

  always_comb begin : progress_next
    granted = split_req_valid && req_split_ready;
    split_head_done = (granted && fits) || drop;
    progress_en = granted || drop;
    started_d = granted && !fits;
    page_end = &cur_addr[PageW-1:WinW];
    addr_d = {
      cur_addr[ADDR_W-1:PageW], cur_addr[PageW-1:WinW] + (PageW - WinW)'(1'b1), {WinW{1'b0}}
    };
    rem_d = {rem_high, rem_low[WinW:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : started_reg
    if (!rst_ni) begin
      started_q  <= 1'b0;
      page_inc_q <= 1'b0;
    end else begin
      if (progress_en) begin
        started_q <= started_d;
      end
      page_inc_q <= page_inc_q ? 1'b0 : (started_d && page_end);
    end
  end

  // Loaded with every burst taken by the request slice that leaves the command unfinished; the
  // page number once more in the cycle after a burst that ended a page. Reset although only
  // read while started_q is set: the address mux is mapped to cells that read addr_q on paths
  // that cancel only for a known value, so an unknown addr_q reaches ARADDR in a gate-level
  // simulation from an unknown start.
  logic [ADDR_W-1:PageW] page_next;  // addr_q's page number plus one

  // A wide "+ 1" maps to a ripple chain in the flat design; the prefix incrementer keeps even
  // this register-to-register path a few gate levels deep.
  hce_inc_prefix #(
      .Width(ADDR_W - PageW)
  ) u_page_inc (
      .a_i    (addr_q[ADDR_W-1:PageW]),
      .sum_o  (page_next),
      // verilator lint_off PINCONNECTEMPTY
      // carry out unused: the address wraps at 2^64
      .carry_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : progress_reg
    if (!rst_ni) begin
      addr_q <= '0;
      rem_q  <= '0;
    end else if (started_d) begin
      addr_q <= addr_d;
      rem_q  <= rem_d;
    end else if (page_inc_q) begin
      addr_q[ADDR_W-1:PageW] <= page_next;
    end
  end

  assign busy_o = (fifo_level != '0) || burst_valid_o;

endmodule

`default_nettype wire
