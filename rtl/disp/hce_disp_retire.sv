// Dispatcher retire path of one core (aclk).
//
// Function: keeps the core's jobs in flight in dispatch order, turns the first output beat of
// a job into a write DMA command at the job's destination, forwards the job's output beats to
// the write DMA, pairs the engine status with the job's first read error and, when the job
// wrote output, with the write DMA's done, and offers one completion per job in order.
// A status that arrives before all of the job's output bytes, or an output stream that the
// engine closes short (both after an abort during the output), makes this unit fill the rest
// of the destination with zero bytes, so the write DMA command always gets its length and no
// stale engine data is written; engine bytes past the output length are dropped.
// Latency: 1 cycle from the status (or the write done) to the completion request.
// Handshakes: valid/ready on every port.

`default_nettype none

module hce_disp_retire #(
    parameter int unsigned MaxJobs = 2  // jobs in flight on the core
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Job dispatched to this core
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire hce_pkg::job_id_t job_id_i,
    input wire logic [hce_pkg::TAG_W-1:0] job_tag_i,
    input wire logic [7:0] job_opcode_i,
    input wire logic [hce_pkg::ADDR_W-1:0] job_dst_i,
    input wire logic [hce_pkg::LEN_W-1:0] job_out_len_i,
    // Engine returns, in engine order (from the bridge)
    input wire logic out_valid_i,
    output logic out_ready_o,
    input wire hce_pkg::ebeat_t out_beat_i,
    input wire logic sts_valid_i,
    output logic sts_ready_o,
    input wire hce_pkg::eng_sts_t sts_i,
    // First read error of each job's stream (lane 0)
    input wire logic rderr_valid_i,
    output logic rderr_ready_o,
    input wire hce_pkg::status_e rderr_status_i,
    // Write DMA source port of this core
    output logic wr_cmd_valid_o,
    input wire logic wr_cmd_ready_i,
    output hce_pkg::wr_cmd_t wr_cmd_o,
    output logic wr_src_valid_o,
    input wire logic wr_src_ready_i,
    output logic [hce_pkg::EBEAT_W-1:0] wr_src_data_o,
    output logic [hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_o,
    output logic wr_src_last_o,
    input wire logic wr_done_valid_i,
    output logic wr_done_ready_o,
    input wire hce_pkg::wr_done_t wr_done_i,
    // Completion request
    output logic cpl_valid_o,
    input wire logic cpl_ready_i,
    output hce_pkg::job_id_t cpl_id_o,
    output hce_pkg::status_e cpl_status_o,
    output logic [hce_pkg::LEN_W-1:0] cpl_out_bytes_o,
    output logic [hce_pkg::TAG_W-1:0] cpl_tag_o,
    output logic [7:0] cpl_opcode_o,
    // Status
    output logic busy_o,  // a job in flight
    output logic full_o  // MaxJobs jobs in flight
);

  import hce_pkg::*;

  // Job record kept from dispatch to completion.
  typedef struct packed {
    job_id_t           id;
    logic [TAG_W-1:0]  tag;
    logic [7:0]        opcode;
    logic [ADDR_W-1:0] dst;
    logic [LEN_W-1:0]  out_len;
  } job_rec_t;

  // Job waiting for its write to be acknowledged.
  typedef struct packed {
    job_rec_t         rec;
    status_e          status;     // read error, else engine status
    logic [LEN_W-1:0] out_bytes;
    logic             wrote;      // a write DMA command was issued for it
  } wait_rec_t;

  localparam int unsigned CntW = $clog2(MaxJobs + 1);
  localparam logic [CntW-1:0] CNT_ONE = 1;
  localparam logic [CntW-1:0] CNT_MAX = CntW'(MaxJobs);

  logic      [CntW-1:0] inflight_q;
  logic                 rec_valid;
  logic                 rec_pop;
  job_rec_t             rec_head;
  logic                 wait_push_ready;
  logic                 wait_valid;
  logic                 wait_pop;
  wait_rec_t            wait_push;
  wait_rec_t            wait_head;

  // ---------------------------------------------------------------------------------------------
  // Jobs in flight, oldest at the head
  // ---------------------------------------------------------------------------------------------
  job_rec_t             job_rec;

  always_comb begin
    job_rec.id      = job_id_i;
    job_rec.tag     = job_tag_i;
    job_rec.opcode  = job_opcode_i;
    job_rec.dst     = job_dst_i;
    job_rec.out_len = job_out_len_i;
  end

  hce_fifo_sync #(
      .Width($bits(job_rec_t)),
      .Depth(MaxJobs)
  ) u_rec_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(job_valid_i),
      .wr_ready_o(job_ready_o),
      .wr_data_i (job_rec),
      .rd_valid_o(rec_valid),
      .rd_ready_i(rec_pop),
      .rd_data_o (rec_head),
      .level_o   ()
  );

  // ---------------------------------------------------------------------------------------------
  // Output of the head job: write command, beat forwarding, zero fill after an early end
  // ---------------------------------------------------------------------------------------------
  // The write DMA command always carries the job's output length, so exactly that many bytes
  // must follow it. The byte count left is a register with two registered flags (8 or fewer,
  // 16 or fewer left), so keep and last come from flops, not from a subtract and compare in
  // the cycle of the beat. Every beat but the last of a packed stream holds 8 bytes.
  localparam logic [EKEEP_CNT_W-1:0] KEEP_FULL = EKEEP_CNT_W'(EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_BEAT = LEN_W'(EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_TWO_BEATS = LEN_W'(2 * EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_THREE_BEATS = LEN_W'(3 * EBEAT_BYTES);

  logic                   wr_issued_q;  // the head job's write command was accepted
  logic                   wr_ended_q;  // the head job's last output byte was sent
  logic                   wr_trunc_q;  // the engine ended the output early: send zero bytes
  logic [      LEN_W-1:0] wr_left_q;  // bytes of the head job still to send
  logic                   wr_left_le1_q;  // wr_left_q <= 8: the next beat is the last
  logic                   wr_left_le2_q;  // wr_left_q <= 16
  logic                   wr_cmd_fire;
  logic                   src_open;  // the head job's output is being sent
  logic                   fill;  // no engine beat at the head: send zero bytes
  logic                   beat_fire;
  logic                   src_fire;
  logic                   beat_drop;  // engine beat past the job's output length
  logic [EBEAT_BYTES-1:0] beat_mask;  // bytes of the engine beat that hold output

  assign wr_cmd_valid_o  = out_valid_i && rec_valid && !wr_issued_q;
  assign wr_cmd_o.addr   = rec_head.dst;
  assign wr_cmd_o.len    = rec_head.out_len;
  assign wr_cmd_o.source = '0;  // the write DMA port decides the source
  assign wr_cmd_fire     = wr_cmd_valid_o && wr_cmd_ready_i;

  // Zero fill runs when the engine's status came before the job's last byte (an abort during
  // the output) or the engine closed its stream short.
  assign src_open        = wr_issued_q && !wr_ended_q;
  assign fill            = !out_valid_i;

  always_comb begin
    for (int unsigned b = 0; b < EBEAT_BYTES; b++) begin
      beat_mask[b] = EKEEP_CNT_W'(b) < out_beat_i.keep;
    end
  end

  always_comb begin
    wr_src_data_o = '0;
    if (!fill) begin
      for (int unsigned b = 0; b < EBEAT_BYTES; b++) begin
        wr_src_data_o[8*b+:8] = beat_mask[b] ? out_beat_i.data[8*b+:8] : 8'h00;
      end
    end
  end

  assign wr_src_valid_o = src_open && (out_valid_i || sts_valid_i || wr_trunc_q);
  assign wr_src_keep_o  = wr_left_le1_q ? wr_left_q[EKEEP_CNT_W-1:0] : KEEP_FULL;
  assign wr_src_last_o  = wr_left_le1_q;

  assign src_fire    = wr_src_valid_o && wr_src_ready_i;
  assign beat_fire   = src_fire && !fill;
  assign beat_drop   = out_valid_i && wr_issued_q && wr_ended_q;
  assign out_ready_o = beat_fire || beat_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_issued_q <= 1'b0;
      wr_ended_q  <= 1'b0;
      wr_trunc_q  <= 1'b0;
    end else if (rec_pop) begin
      wr_issued_q <= 1'b0;
      wr_ended_q  <= 1'b0;
      wr_trunc_q  <= 1'b0;
    end else begin
      if (wr_cmd_fire) begin
        wr_issued_q <= 1'b1;
      end
      if (src_fire && wr_src_last_o) begin
        wr_ended_q <= 1'b1;
      end
      if (beat_fire && out_beat_i.last && !wr_left_le1_q) begin
        wr_trunc_q <= 1'b1;
      end
    end
  end

  // Byte count left: loaded with the command, one full beat less per beat but the last.
  always_ff @(posedge clk_i) begin
    if (wr_cmd_fire) begin
      wr_left_q     <= rec_head.out_len;
      wr_left_le1_q <= rec_head.out_len <= LEN_BEAT;
      wr_left_le2_q <= rec_head.out_len <= LEN_TWO_BEATS;
    end else if (src_fire && !wr_src_last_o) begin
      wr_left_q     <= wr_left_q - LEN_BEAT;
      wr_left_le1_q <= wr_left_le2_q;
      wr_left_le2_q <= wr_left_q <= LEN_THREE_BEATS;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status of the head job: merge with its read error, wait for its write if it wrote
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    wait_push.rec       = rec_head;
    wait_push.out_bytes = wr_issued_q ? rec_head.out_len : '0;
    wait_push.wrote     = wr_issued_q;
    if (rderr_status_i != ST_OK) begin
      wait_push.status = rderr_status_i;
    end else begin
      wait_push.status = sts_i.status;
    end
  end

  assign rec_pop       = sts_valid_i && rec_valid && rderr_valid_i && wait_push_ready &&
                         (!wr_issued_q || wr_ended_q);
  assign sts_ready_o = rec_pop;
  assign rderr_ready_o = rec_pop;

  hce_fifo_sync #(
      .Width($bits(wait_rec_t)),
      .Depth(MaxJobs)
  ) u_wait_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(rec_pop),
      .wr_ready_o(wait_push_ready),
      .wr_data_i (wait_push),
      .rd_valid_o(wait_valid),
      .rd_ready_i(wait_pop),
      .rd_data_o (wait_head),
      .level_o   ()
  );

  // ---------------------------------------------------------------------------------------------
  // Completion: the first error of read, engine and write decides the status
  // ---------------------------------------------------------------------------------------------
  logic wait_ready_to_go;

  assign wait_ready_to_go = wait_valid && (!wait_head.wrote || wr_done_valid_i);
  assign cpl_valid_o      = wait_ready_to_go;
  assign wait_pop         = wait_ready_to_go && cpl_ready_i;
  assign wr_done_ready_o  = wait_pop && wait_head.wrote;

  always_comb begin
    cpl_id_o     = wait_head.rec.id;
    cpl_tag_o    = wait_head.rec.tag;
    cpl_opcode_o = wait_head.rec.opcode;
    cpl_status_o = wait_head.status;
    if (wait_head.status == ST_OK && wait_head.wrote && wr_done_i.status != ST_OK) begin
      cpl_status_o = wr_done_i.status;
    end
  end

  // The programming model reports 0 output bytes for a job that ended in error.
  assign cpl_out_bytes_o = (cpl_status_o == ST_OK) ? wait_head.out_bytes : '0;

  // ---------------------------------------------------------------------------------------------
  // Jobs in flight, for the dispatcher's core choice
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if ((job_valid_i && job_ready_o) != wait_pop) begin
      inflight_q <= wait_pop ? inflight_q - CNT_ONE : inflight_q + CNT_ONE;
    end
  end

  assign busy_o = inflight_q != '0;

  // Fields this unit does not need: the lane and poison of output beats (one lane, and the
  // engine never sends poisoned output), the status's identity and byte count (the job record
  // is the reference), and the write source (the port decides it).
  logic unused_fields;

  assign unused_fields = ^{out_beat_i.lane, out_beat_i.poison, sts_i.core, sts_i.id, sts_i.lane,
                           sts_i.out_bytes, wr_done_i.source};
  assign full_o = inflight_q >= CNT_MAX;

endmodule

`default_nettype wire
