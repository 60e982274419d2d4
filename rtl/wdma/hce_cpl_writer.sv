// Completion writer: writes 16-byte completion records through write DMA source 0.
//
// Function: a record must never be seen half written by software that polls its phase bit
// (byte 4). Where a bus beat holds the record (DataWidth 128), each record is one write
// command of CPL_BYTES at the ring slot address, one aligned full-width beat. Where it does not
// (DataWidth 64), the record is written phase last: first bytes 8..15 (8 bytes at slot + 8),
// then, only after that write's done (its BRESP), bytes 0..7 with the phase (8 bytes at the
// slot); if the first write failed, the second command has no bytes and writes nothing, so
// the slot keeps its old phase. The record's queue waits until its last write's done; done_*
// then tells the queue manager, in record order, that the record is in memory (ST_OK) or
// failed (the first write error: ST_WR_SLVERR, ST_WR_DECERR, ST_WR_TIMEOUT, ST_ECC_WRBUF). Up
// to PendDepth records are between intake and their done.
// Latency: the first write command and source beat in the cycle the record is taken (FIFOs
// pass them through while empty); done_valid_o in the cycle of the last write's done (an AND
// of FIFO flags: the write DMA's done comes from its done FIFO); phase last, the second
// command one cycle after the first write's done. Throughput: one record every two cycles
// (two source beats, or two commands). Handshakes: cpl, wr_cmd, wr_src, wr_done and done are
// valid/ready; cpl_ready_o depends on registers only; wr_done_ready_o follows done_ready_i.

`default_nettype none

module hce_cpl_writer #(
    parameter int unsigned PendDepth = 8,   // records in flight, 2 or more
    parameter int unsigned DataWidth = 128  // AXI data bits, 64 or 128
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
    output hce_pkg::wr_cmd_t wr_cmd_o,  // addr, length, source 0
    // Record bytes to write DMA source 0
    output logic wr_src_valid_o,  // beat present
    input wire logic wr_src_ready_i,  // beat taken
    output logic [hce_pkg::EBEAT_W-1:0] wr_src_data_o,  // record bytes, byte 0 low
    output logic [hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_o,  // 8
    output logic wr_src_last_o,  // the command's last beat
    // Write done from write DMA source 0, one per command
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
  localparam logic [EKEEP_CNT_W-1:0] BEAT_KEEP = EKEEP_CNT_W'(EBEAT_BYTES);
  // The record is wider than a bus beat: write it phase last.
  localparam bit PhaseLast = (DataWidth < CPL_W);

  if (PendDepth < 2) begin : gen_bad_depth
    $error("hce_cpl_writer: PendDepth must be 2 or more");
  end
  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_cpl_writer: DataWidth must be 64 or 128");
  end
  if (CPL_W != 2 * EBEAT_W) begin : gen_bad_record
    $error("hce_cpl_writer: the completion record must be two source beats");
  end

  // Record done to the queue manager: valid, ready, queue and status.
  logic                  out_valid;
  logic                  out_ready;
  logic    [QUEUE_W-1:0] out_queue;
  status_e               out_status;

  if (!PhaseLast) begin : gen_whole
    // ---------------------------------------------------------------------------------------
    // One command and two source beats per record; the bus writes them as one beat.
    // ---------------------------------------------------------------------------------------
    logic                cmd_in_ready;
    logic                rec_wr_ready;
    logic                pend_wr_ready;
    logic                take;
    wr_cmd_t             cmd_word;
    logic                rec_valid;
    logic                rec_pop;
    logic    [CPL_W-1:0] rec_word;
    logic                beat_hi_q;  // the second beat (bytes 8..15) is next
    logic                pend_valid;

    // A record is taken only when its command, its bytes and its queue can all be stored.
    assign cpl_ready_o = cmd_in_ready && rec_wr_ready && pend_wr_ready;
    assign take = cpl_valid_i && cpl_ready_o;

    always_comb begin : cmd_fields
      cmd_word.addr = cpl_addr_i;
      cmd_word.len = CPL_BYTES;
      cmd_word.source = '0;
      cmd_word.job = '0;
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
        .level_o   ()                 // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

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
        .level_o   ()               // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    assign wr_src_valid_o = rec_valid;
    assign wr_src_data_o = beat_hi_q ? rec_word[CPL_W-1:EBEAT_W] : rec_word[EBEAT_W-1:0];
    assign wr_src_keep_o = BEAT_KEEP;
    assign wr_src_last_o = beat_hi_q;
    assign rec_pop = rec_valid && wr_src_ready_i && beat_hi_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : beat_reg
      if (!rst_ni) begin
        beat_hi_q <= 1'b0;
      end else if (rec_valid && wr_src_ready_i) begin
        beat_hi_q <= !beat_hi_q;
      end
    end

    // Queues awaiting their record's done.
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
        .rd_data_o(out_queue),
        // verilator lint_off PINCONNECTEMPTY
        .level_o()  // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    // A done with no record waiting cannot occur; it is held rather than dropped.
    assign wr_done_ready_o = pend_valid && out_ready;
    assign out_valid = wr_done_valid_i && pend_valid;
    assign out_status = wr_done_i.status;
  end else begin : gen_phase_last
    // ---------------------------------------------------------------------------------------
    // Two one-beat commands per record: the rest (bytes 8..15) at intake, the phase part
    // (bytes 0..7) after the rest's done. Source 0's commands and dones therefore interleave
    // the two parts of different records; a kind FIFO names each done's part.
    // ---------------------------------------------------------------------------------------
    localparam int unsigned LiveW = $clog2(PendDepth + 1);
    localparam int unsigned HoldW = ADDR_W + EBEAT_W + QUEUE_W;
    localparam int unsigned PhaseW = QUEUE_W + STATUS_W;
    localparam logic [ADDR_W-1:0] REST_OFFSET = ADDR_W'(EBEAT_BYTES);

    logic                   cmd_in_ready;
    logic                   beat_in_ready;
    logic                   take;  // a record taken; its rest part is issued
    logic                   phase_issue;  // a record's phase part is issued
    logic                   rest_ok;  // the rest part at the head of the result FIFO was written
    logic                   cmd_wr;
    wr_cmd_t                cmd_word;
    logic                   beat_wr;
    logic    [ EBEAT_W-1:0] beat_word;
    logic    [   LiveW-1:0] live_q;  // records taken and not yet done
    logic                   live_room;
    // Records waiting for their phase part: address, bytes 0..7 and queue.
    logic                   hold_valid;
    logic    [   HoldW-1:0] hold_word;
    logic    [  ADDR_W-1:0] hold_addr;
    logic    [ EBEAT_W-1:0] hold_bytes;
    logic    [ QUEUE_W-1:0] hold_queue;
    // Results of rest parts, in record order, until the phase part is issued.
    logic                   rest_valid;
    logic                   rest_wr_ready;
    logic    [STATUS_W-1:0] rest_bits;
    status_e                rest_status;
    // Records whose phase part is issued: queue and the rest part's result.
    logic                   phase_valid;
    logic    [  PhaseW-1:0] phase_word;
    logic    [ QUEUE_W-1:0] phase_queue;
    logic    [STATUS_W-1:0] phase_rest_bits;
    status_e                phase_rest_status;
    // Part of each issued command, in issue order (1: the phase part).
    logic                   kind_valid;
    logic                   kind_phase;
    logic                   wdone_hs;

    // The phase part goes first: it frees a record, and the rest parts behind it wait for
    // nothing else. hold_valid is high whenever rest_valid is (a record's rest result exists
    // only while the record is held).
    assign phase_issue = rest_valid && hold_valid && cmd_in_ready && beat_in_ready;
    assign live_room = (live_q != LiveW'(PendDepth));
    assign cpl_ready_o = live_room && cmd_in_ready && beat_in_ready && !rest_valid;
    assign take = cpl_valid_i && cpl_ready_o;
    assign rest_ok = (rest_status == ST_OK);
    assign {hold_addr, hold_bytes, hold_queue} = hold_word;
    assign {phase_queue, phase_rest_bits} = phase_word;
    assign rest_status = status_e'(rest_bits);
    assign phase_rest_status = status_e'(phase_rest_bits);

    // Command and beat of the part issued in this cycle. A phase part after a failed rest
    // part has no bytes: the write DMA ends it with no bus traffic, in order.
    always_comb begin : issue_mux
      cmd_wr = take || phase_issue;
      beat_wr = take || (phase_issue && rest_ok);
      cmd_word.source = '0;
      cmd_word.job = '0;
      if (phase_issue) begin
        cmd_word.addr = hold_addr;
        cmd_word.len = rest_ok ? LEN_W'(EBEAT_BYTES) : '0;
        beat_word = hold_bytes;
      end else begin
        cmd_word.addr = cpl_addr_i | REST_OFFSET;
        cmd_word.len = LEN_W'(EBEAT_BYTES);
        beat_word = cpl_i[CPL_W-1:EBEAT_W];
      end
    end

    hce_fifo_sync #(
        .Width      (CmdW),
        .Depth      (2),
        .FallThrough(1'b1)
    ) u_cmd_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(cmd_wr),
        .wr_ready_o(cmd_in_ready),
        .wr_data_i (cmd_word),
        .rd_valid_o(wr_cmd_valid_o),
        .rd_ready_i(wr_cmd_ready_i),
        .rd_data_o (wr_cmd_o),
        // verilator lint_off PINCONNECTEMPTY
        .level_o   ()                 // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    hce_fifo_sync #(
        .Width      (EBEAT_W),
        .Depth      (2),
        .FallThrough(1'b1)
    ) u_beat_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(beat_wr),
        .wr_ready_o(beat_in_ready),
        .wr_data_i (beat_word),
        .rd_valid_o(wr_src_valid_o),
        .rd_ready_i(wr_src_ready_i),
        .rd_data_o (wr_src_data_o),
        // verilator lint_off PINCONNECTEMPTY
        .level_o   ()                 // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    assign wr_src_keep_o = BEAT_KEEP;
    assign wr_src_last_o = 1'b1;

    // Every FIFO below holds at most live_q records' entries (two per record for the kind
    // FIFO), so none is ever full when written.
    hce_fifo_sync #(
        .Width(HoldW),
        .Depth(PendDepth)
    ) u_hold_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clr_i(1'b0),
        .wr_valid_i(take),
        // verilator lint_off PINCONNECTEMPTY
        .wr_ready_o(),  // room by the live count
        // verilator lint_on PINCONNECTEMPTY
        .wr_data_i({cpl_addr_i, cpl_i[EBEAT_W-1:0], cpl_queue_i}),
        .rd_valid_o(hold_valid),
        .rd_ready_i(phase_issue),
        .rd_data_o(hold_word),
        // verilator lint_off PINCONNECTEMPTY
        .level_o()  // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    hce_fifo_sync #(
        .Width(1),
        .Depth(2 * PendDepth)
    ) u_kind_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clr_i(1'b0),
        .wr_valid_i(cmd_wr),
        // verilator lint_off PINCONNECTEMPTY
        .wr_ready_o(),  // room by the live count
        // verilator lint_on PINCONNECTEMPTY
        .wr_data_i(phase_issue),
        .rd_valid_o(kind_valid),
        .rd_ready_i(wdone_hs),
        .rd_data_o(kind_phase),
        // verilator lint_off PINCONNECTEMPTY
        .level_o()  // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    hce_fifo_sync #(
        .Width(STATUS_W),
        .Depth(PendDepth)
    ) u_rest_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clr_i(1'b0),
        .wr_valid_i(wdone_hs && !kind_phase),
        .wr_ready_o(rest_wr_ready),
        .wr_data_i(wr_done_i.status),
        .rd_valid_o(rest_valid),
        .rd_ready_i(phase_issue),
        .rd_data_o(rest_bits),
        // verilator lint_off PINCONNECTEMPTY
        .level_o()  // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    hce_fifo_sync #(
        .Width(PhaseW),
        .Depth(PendDepth)
    ) u_phase_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clr_i(1'b0),
        .wr_valid_i(phase_issue),
        // verilator lint_off PINCONNECTEMPTY
        .wr_ready_o(),  // room by the live count
        // verilator lint_on PINCONNECTEMPTY
        .wr_data_i({hold_queue, rest_status}),
        .rd_valid_o(phase_valid),
        .rd_ready_i(wdone_hs && kind_phase),
        .rd_data_o(phase_word),
        // verilator lint_off PINCONNECTEMPTY
        .level_o()  // fill level not needed: the flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    // A rest part's done is always taken (its FIFO has room by the live count), so source 0's
    // done credits never wait for the queue manager behind a phase part. A phase part's done
    // waits for the output register. A done with no command issued cannot occur; it is held.
    assign wr_done_ready_o = kind_valid && (kind_phase ? (phase_valid && out_ready) :
                                                         rest_wr_ready);
    assign wdone_hs = wr_done_valid_i && wr_done_ready_o;
    assign out_valid = wr_done_valid_i && kind_valid && kind_phase && phase_valid;
    assign out_queue = phase_queue;
    assign out_status = (phase_rest_status != ST_OK) ? phase_rest_status : wr_done_i.status;

    always_ff @(posedge clk_i or negedge rst_ni) begin : live_reg
      if (!rst_ni) begin
        live_q <= '0;
      end else if (take != (out_valid && out_ready)) begin
        live_q <= take ? live_q + 1'b1 : live_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Done output: no register. The record's report reaches the queue manager in the cycle after
  // its last write response, so that the interrupt it sets rises within the periphery
  // specification's bound; the queue manager always takes it.
  // ---------------------------------------------------------------------------------------------
  assign done_valid_o  = out_valid;
  assign out_ready     = done_ready_i;
  assign done_queue_o  = out_queue;
  assign done_status_o = out_status;

endmodule

`default_nettype wire
