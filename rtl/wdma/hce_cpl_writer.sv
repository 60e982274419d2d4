// Completion writer: writes 16-byte completion records through write DMA source 0.
//
// Function: each record taken on cpl_* becomes one write command of CPL_BYTES bytes at the
// ring slot address and two 64-bit source beats (record bytes 0..7, then 8..15). The queue
// of each record waits in a FIFO until the write DMA reports the record's done, which it
// gives only after the record's BRESP; done_* then tells the queue manager, in record order,
// that the record is in memory (status ST_OK) or failed (ST_WR_SLVERR, ST_WR_DECERR,
// ST_WR_TIMEOUT, ST_ECC_WRBUF). Up to PendDepth records are in flight.
// Latency: wr_cmd_valid_o and wr_src_valid_o in the cycle the record is taken (the command
// and record FIFOs pass it through while empty; the record comes from the queue manager's
// output register); done_valid_o one cycle after wr_done. Throughput: one record every two
// cycles (two source beats). Handshakes: cpl, wr_cmd, wr_src, wr_done and done are
// valid/ready; cpl_ready_o and done_valid_o come from registers.

`default_nettype none

module hce_cpl_writer #(
    parameter int unsigned PendDepth = 8  // records in flight, 2 or more
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Completion records from the queue manager
    input wire logic cpl_valid_i,  // record present
    output logic cpl_ready_o,  // record taken
    input wire logic [hce_pkg::ADDR_W-1:0] cpl_addr_i,  // ring slot address, 16-byte
    input hce_pkg::cpl_t cpl_i,  // the record
    input wire logic [hce_pkg::QUEUE_W-1:0] cpl_queue_i,  // its queue
    // Write command to write DMA source 0
    output logic wr_cmd_valid_o,  // command present
    input wire logic wr_cmd_ready_i,  // command taken
    output hce_pkg::wr_cmd_t wr_cmd_o,  // addr, CPL_BYTES, source 0
    // Record bytes to write DMA source 0
    output logic wr_src_valid_o,  // beat present
    input wire logic wr_src_ready_i,  // beat taken
    output logic [hce_pkg::EBEAT_W-1:0] wr_src_data_o,  // record bytes, byte 0 low
    output logic [hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_o,  // 8
    output logic wr_src_last_o,  // second beat
    // Write done from write DMA source 0, one per record
    input wire logic wr_done_valid_i,  // done present
    output logic wr_done_ready_o,  // done taken
    // verilator lint_off UNUSEDSIGNAL
    input hce_pkg::wr_done_t wr_done_i,  // status (source is always 0)
    // verilator lint_on UNUSEDSIGNAL
    // Record written, to the queue manager, in record order
    output logic done_valid_o,  // record in memory or failed
    input wire logic done_ready_i,  // taken
    output logic [hce_pkg::QUEUE_W-1:0] done_queue_o,  // its queue
    output hce_pkg::status_e done_status_o  // write status
);

  import hce_pkg::*;

  localparam int unsigned CmdW = $bits(wr_cmd_t);
  localparam int unsigned DoneW = QUEUE_W + STATUS_W;
  localparam logic [EKEEP_CNT_W-1:0] BEAT_KEEP = EKEEP_CNT_W'(EBEAT_BYTES);

  if (PendDepth < 2) begin : gen_bad_depth
    $error("hce_cpl_writer: PendDepth must be 2 or more");
  end
  if (CPL_W != 2 * EBEAT_W) begin : gen_bad_record
    $error("hce_cpl_writer: the completion record must be two source beats");
  end

  logic    cmd_in_ready;
  logic    rec_wr_ready;
  logic    pend_wr_ready;
  logic    take;
  wr_cmd_t cmd_word;

  // A record is taken only when its command, its bytes and its queue can all be stored.
  assign cpl_ready_o = cmd_in_ready && rec_wr_ready && pend_wr_ready;
  assign take = cpl_valid_i && cpl_ready_o;

  always_comb begin
    cmd_word.addr = cpl_addr_i;
    cmd_word.len = CPL_BYTES;
    cmd_word.source = 3'd0;
  end

  hce_fifo_sync #(
      .Width      (CmdW),
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_cmd_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(take),
      .wr_ready_o(cmd_in_ready),
      .wr_data_i (cmd_word),
      .rd_valid_o(wr_cmd_valid_o),
      .rd_ready_i(wr_cmd_ready_i),
      .rd_data_o (wr_cmd_o),
      // verilator lint_off PINCONNECTEMPTY
      .level_o   ()                 // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------------------------
  // Record bytes: two beats per record
  // ---------------------------------------------------------------------------------------------
  logic             rec_valid;
  logic             rec_pop;
  logic [CPL_W-1:0] rec_word;
  logic             beat_hi_q;  // the second beat (bytes 8..15) is next

  hce_fifo_sync #(
      .Width      (CPL_W),
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_rec_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(take),
      .wr_ready_o(rec_wr_ready),
      .wr_data_i (cpl_i),
      .rd_valid_o(rec_valid),
      .rd_ready_i(rec_pop),
      .rd_data_o (rec_word),
      // verilator lint_off PINCONNECTEMPTY
      .level_o   ()               // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  assign wr_src_valid_o = rec_valid;
  assign wr_src_data_o = beat_hi_q ? rec_word[CPL_W-1:EBEAT_W] : rec_word[EBEAT_W-1:0];
  assign wr_src_keep_o = BEAT_KEEP;
  assign wr_src_last_o = beat_hi_q;
  assign rec_pop = rec_valid && wr_src_ready_i && beat_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_hi_q <= 1'b0;
    end else if (rec_valid && wr_src_ready_i) begin
      beat_hi_q <= !beat_hi_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Queues awaiting done, and the done output
  // ---------------------------------------------------------------------------------------------
  logic               pend_valid;
  logic [QUEUE_W-1:0] pend_queue;
  logic               done_in_ready;
  logic [  DoneW-1:0] done_word;

  hce_fifo_sync #(
      .Width(QUEUE_W),
      .Depth(PendDepth)
  ) u_pend_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(1'b0),
      .wr_valid_i(take),
      .wr_ready_o(pend_wr_ready),
      .wr_data_i(cpl_queue_i),
      .rd_valid_o(pend_valid),
      .rd_ready_i(wr_done_valid_i && wr_done_ready_o),
      .rd_data_o(pend_queue),
      // verilator lint_off PINCONNECTEMPTY
      .level_o()  // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  // A done with no record waiting cannot occur; it is held rather than dropped.
  assign wr_done_ready_o = pend_valid && done_in_ready;

  hce_reg_slice #(
      .Width(DoneW)
  ) u_done_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_done_valid_i && pend_valid),
      .in_ready_o (done_in_ready),
      .in_data_i  ({pend_queue, wr_done_i.status}),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_word)
  );

  assign done_queue_o  = done_word[DoneW-1:STATUS_W];
  assign done_status_o = status_e'(done_word[STATUS_W-1:0]);

endmodule

`default_nettype wire
