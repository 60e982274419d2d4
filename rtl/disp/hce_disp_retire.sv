// Dispatcher retire path of one core (aclk).
//
// Function: keeps the core's jobs in flight per lane in dispatch order (a whole-core job in
// lane 0), turns the first output beat of a job lane into a write DMA command at that job's
// destination, forwards its output beats to the write DMA, pairs the lane's engine status with
// the job's first read error in that lane and, when the job wrote output, with the write DMA's
// done, and offers one completion per job in the order the engine returned them. The returns
// of the two lanes interleave job by job in any order; each is matched to its own lane.
// A status that arrives before all of the job's output bytes, or an output stream that the
// engine closes short (both after an abort during the output), makes this unit fill the rest
// of the destination with zero bytes, so the write DMA command always gets its length and no
// stale engine data is written; engine bytes past the output length are dropped. A tree job's
// node stack spills are write commands of their own on the same source, between outputs; the
// write DMA's dones are sorted by the kinds of the commands in issue order. While the spill
// paths recover from an eclk reset (spill_busy_i) a lane 0 status waits, so that the tree job
// that reset ended completes after the responses of its spill writes.
// Latency: 1 cycle from the status (or the write done) to the completion request.
// Handshakes: valid/ready on every port.

`default_nettype none

module hce_disp_retire #(
    parameter int unsigned MaxJobs = 2  // jobs in flight per lane
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Job dispatched to this core (one lane per job; a whole-core job in lane 0)
    input wire logic job_valid_i,
    output logic job_ready_o,
    input wire logic job_lane_i,
    input wire logic job_whole_i,  // whole-core job: holds lane 1 as well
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
    // First read error of each job's stream, per lane
    input wire logic [1:0] rderr_valid_i,
    output logic [1:0] rderr_ready_o,
    input wire hce_pkg::status_e [1:0] rderr_status_i,
    input wire logic [1:0][hce_pkg::RD_ERR_ADDR_W-1:0] rderr_addr_i,  // its failing address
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
    // Node stack spill words of the core's tree job (hce_disp_spill), and their responses
    input wire logic spill_valid_i,
    output logic spill_ready_o,
    input wire logic [hce_pkg::ADDR_W-1:0] spill_addr_i,  // the node's write address
    input wire hce_pkg::spill_beat_t spill_i,
    output logic spill_done_valid_o,  // a spill write's response, in issue order
    input wire logic spill_done_ready_i,
    output hce_pkg::status_e spill_done_sts_o,
    input wire logic spill_busy_i,  // the spill paths recover from an eclk reset (from flops)
    // Completion request
    output logic cpl_valid_o,
    input wire logic cpl_ready_i,
    output hce_pkg::job_id_t cpl_id_o,
    output hce_pkg::status_e cpl_status_o,
    output logic [hce_pkg::LEN_W-1:0] cpl_out_bytes_o,
    output logic [hce_pkg::TAG_W-1:0] cpl_tag_o,
    output logic [7:0] cpl_opcode_o,
    output logic [31:0] cpl_detail_o,  // error word (ras_err_word_t) of a RAS status, else 0
    // Lane state for the dispatcher
    output logic [1:0] lane_free_o,  // the lane's status was taken: one job left the engine
    output logic whole_free_o,  // that lane 0 job was a whole-core job
    output logic [1:0][hce_pkg::MAX_QUEUES-1:0] lane_queues_o,  // queues with jobs in the lane
    output logic busy_o  // a job in flight
);

  import hce_pkg::*;

  if (MaxJobs < 1 || MaxJobs > 4) begin : gen_jobs_check
    $error("hce_disp_retire: MaxJobs must be 1 to 4, got %0d", MaxJobs);
  end
  if (ENG_ERR_SRC_W != RAS_SRC_W) begin : gen_src_check
    $error("hce_disp_retire: eng_sts_t.err_src must be as wide as ras_src_e");
  end
  if (RD_ERR_ADDR_W > ENG_ERR_ADDR_W) begin : gen_rd_addr_check
    $error("hce_disp_retire: a read error address must fit the status's err_addr");
  end

  // Job record kept from dispatch to completion.
  typedef struct packed {
    job_id_t           id;
    logic [TAG_W-1:0]  tag;
    logic [7:0]        opcode;
    logic [ADDR_W-1:0] dst;
    logic [LEN_W-1:0]  out_len;
    logic              whole;
  } job_rec_t;

  // Job waiting for its write to be acknowledged.
  typedef struct packed {
    job_rec_t rec;
    status_e status;  // read error, else engine status
    logic [CORE_W-1:0] core;  // core that returned the status (detail of engine errors)
    logic [ENG_ERR_SRC_W-1:0] err_src;  // parity group's source (ST_STATE_PARITY), else 0
    logic [ENG_ERR_ADDR_W-1:0] err_addr;  // failing engine word (ST_ECC_STACK, ST_STATE_PARITY)
    logic [LEN_W-1:0] out_bytes;
    logic wrote;  // a write DMA command was issued for it
  } wait_rec_t;

  localparam int unsigned PtrW = clog2_min1(MaxJobs);
  localparam int unsigned CntW = $clog2(MaxJobs + 1);
  localparam logic [PtrW-1:0] PTR_LAST = PtrW'(MaxJobs - 1);
  localparam logic [CntW-1:0] CNT_MAX = CntW'(MaxJobs);
  // Write commands in flight on the source: outputs of the jobs in flight and the spills of a
  // tree job (a refill waits for every spill's response, so few are in flight at once).
  localparam int unsigned KindDepth = 8;

  // ---------------------------------------------------------------------------------------------
  // Jobs in flight per lane, oldest at the head. A small circular buffer rather than a FIFO
  // cell, because a queue disable needs the queues of every job in the lane.
  // ---------------------------------------------------------------------------------------------
  job_rec_t                    job_rec;
  job_rec_t [1:0][MaxJobs-1:0] rec_q;
  logic     [1:0][   PtrW-1:0] rec_wr_q;
  logic     [1:0][   PtrW-1:0] rec_rd_q;
  logic     [1:0][   CntW-1:0] rec_cnt_q;
  logic     [1:0][MaxJobs-1:0] rec_live;  // entry holds a job
  logic     [1:0]              rec_valid;
  logic     [1:0]              rec_push;
  logic     [1:0]              rec_pop;
  job_rec_t [1:0]              rec_head;

  always_comb begin : job_record
    job_rec.id      = job_id_i;
    job_rec.tag     = job_tag_i;
    job_rec.opcode  = job_opcode_i;
    job_rec.dst     = job_dst_i;
    job_rec.out_len = job_out_len_i;
    job_rec.whole   = job_whole_i;
  end

  assign job_ready_o = rec_cnt_q[job_lane_i] != CNT_MAX;

  for (genvar l = 0; l < 2; l++) begin : gen_rec
    assign rec_push[l]  = job_valid_i && job_ready_o && (job_lane_i == l[0]);
    assign rec_valid[l] = rec_cnt_q[l] != '0;
    assign rec_head[l]  = rec_q[l][rec_rd_q[l]];

    always_ff @(posedge clk_i or negedge rst_ni) begin : rec_ptr_reg
      if (!rst_ni) begin
        rec_wr_q[l]  <= '0;
        rec_rd_q[l]  <= '0;
        rec_cnt_q[l] <= '0;
      end else begin
        if (rec_push[l]) begin
          rec_wr_q[l] <= (rec_wr_q[l] == PTR_LAST) ? '0 : rec_wr_q[l] + PtrW'(1);
        end
        if (rec_pop[l]) begin
          rec_rd_q[l] <= (rec_rd_q[l] == PTR_LAST) ? '0 : rec_rd_q[l] + PtrW'(1);
        end
        if (rec_push[l] != rec_pop[l]) begin
          rec_cnt_q[l] <= rec_push[l] ? rec_cnt_q[l] + CntW'(1) : rec_cnt_q[l] - CntW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin : rec_data_reg
      if (rec_push[l]) begin
        rec_q[l][rec_wr_q[l]] <= job_rec;
      end
    end

    // Entry e is live when it lies between the read pointer and the count (registers only).
    always_comb begin : rec_live_map
      for (int unsigned e = 0; e < MaxJobs; e++) begin
        int unsigned age;
        age = (e >= 32'(rec_rd_q[l])) ? (e - 32'(rec_rd_q[l])) : (e + MaxJobs - 32'(rec_rd_q[l]));
        rec_live[l][e] = age < 32'(rec_cnt_q[l]);
      end
    end

    always_comb begin : lane_queue_map
      lane_queues_o[l] = '0;
      for (int unsigned e = 0; e < MaxJobs; e++) begin
        if (rec_live[l][e]) begin
          lane_queues_o[l][rec_q[l][e].id.queue] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output of the job lane at the head of the returns: write command, beat forwarding, zero
  // fill after an early end. The engine returns one job lane's beats contiguously, followed by
  // its status, so one set of write state serves both lanes; the lane of the job whose output
  // is open is registered with its write command.
  // ---------------------------------------------------------------------------------------------
  // The write DMA command always carries the job's output length, so exactly that many bytes
  // must follow it. The byte count left is a register with two registered flags (8 or fewer,
  // 16 or fewer left), so keep and last come from flops, not from a subtract and compare in
  // the cycle of the beat. The engine's output stream is packed (doc/squeeze.rst, "Output",
  // asserted at the engine port by hce_sqz_pack_chk): every beat but a job lane's last holds
  // 8 bytes, so the count goes down by 8 per beat until the last.
  localparam logic [EKEEP_CNT_W-1:0] KEEP_FULL = EKEEP_CNT_W'(EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_BEAT = LEN_W'(EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_TWO_BEATS = LEN_W'(2 * EBEAT_BYTES);
  localparam logic [LEN_W-1:0] LEN_THREE_BEATS = LEN_W'(3 * EBEAT_BYTES);

  logic                       wr_issued_q;  // the open job's write command was accepted
  logic                       wr_ended_q;  // the open job's last output byte was sent
  logic                       wr_trunc_q;  // the engine ended the output early: send zero bytes
  logic                       wr_lane_q;  // lane of the open job
  logic     [      LEN_W-1:0] wr_left_q;  // bytes of the open job still to send
  logic                       wr_left_le1_q;  // wr_left_q <= 8: the next beat is the last
  logic                       wr_left_le2_q;  // wr_left_q <= 16
  logic                       out_lane;  // lane of the job whose output goes now
  /* verilator lint_off UNUSEDSIGNAL */  // the write command needs the address and length only
  job_rec_t                   out_rec;  // its record
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       wr_cmd_fire;
  logic                       src_open;  // the open job's output is being sent
  logic                       fill;  // no engine beat at the head: send zero bytes
  logic                       beat_fire;
  logic                       src_fire;
  logic                       beat_drop;  // engine beat past the job's output length
  logic     [EBEAT_BYTES-1:0] beat_mask;  // bytes of the engine beat that hold output

  assign out_lane = wr_issued_q ? wr_lane_q : out_beat_i.lane;
  assign out_rec  = rec_head[out_lane];

  // Spill writes: a command per node, its words after it, never inside an output's words
  // (nor an output inside a spill's); the kinds of the commands in flight sort the dones.
  logic spl_open_q;  // a spill command was accepted and its last word not yet sent
  logic spl_cmd_valid;
  logic spl_cmd_fire;
  logic out_cmd_raw;  // the output wants its command
  logic out_cmd_valid;
  logic kind_room;  // the kind FIFO takes a command
  logic kind_valid;
  logic kind_spill;  // the oldest command in flight is a spill
  logic done_spill;  // the write DMA's done at the head is a spill's

  logic out_offer_q;  // the output's command is offered and not taken: a spill waits for it

  // A spill goes first when both want the port; an offered command is held until taken.
  assign out_cmd_raw = out_valid_i && rec_valid[out_beat_i.lane] && !wr_issued_q;
  assign out_cmd_valid = out_cmd_raw && !spl_open_q && kind_room && (!spill_valid_i || out_offer_q);
  assign spl_cmd_valid = spill_valid_i && !spl_open_q && !src_open && !out_offer_q && kind_room;
  assign wr_cmd_valid_o = out_cmd_valid || spl_cmd_valid;
  assign wr_cmd_o.addr = spl_cmd_valid ? spill_addr_i : out_rec.dst;
  assign wr_cmd_o.len = spl_cmd_valid ? LEN_W'(spill_i.len) : out_rec.out_len;
  assign wr_cmd_o.source = '0;  // the write DMA port decides the source
  // A spill is of the lane 0 job at the head: the core's running tree job.
  assign wr_cmd_o.job = spl_cmd_valid ? rec_head[0].id : out_rec.id;
  assign wr_cmd_fire = out_cmd_valid && wr_cmd_ready_i;
  assign spl_cmd_fire = spl_cmd_valid && wr_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_offer_reg
    if (!rst_ni) begin
      out_offer_q <= 1'b0;
    end else begin
      out_offer_q <= out_cmd_valid && !wr_cmd_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : spill_open_reg
    if (!rst_ni) begin
      spl_open_q <= 1'b0;
    end else if (spl_cmd_fire) begin
      spl_open_q <= 1'b1;
    end else if (spill_valid_i && spill_ready_o && spill_i.last) begin
      spl_open_q <= 1'b0;
    end
  end

  hce_fifo_sync #(
      .Width(1),
      .Depth(KindDepth)
  ) u_kind_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(wr_cmd_valid_o && wr_cmd_ready_i),
      .wr_ready_o(kind_room),
      .wr_data_i (spl_cmd_valid),
      .rd_valid_o(kind_valid),
      .rd_ready_i(wr_done_valid_i && wr_done_ready_o),
      .rd_data_o (kind_spill),
      .level_o   ()
  );

  assign done_spill         = kind_valid && kind_spill;
  assign spill_done_valid_o = wr_done_valid_i && done_spill;
  assign spill_done_sts_o   = wr_done_i.status;

  // Zero fill runs when the engine's status came before the job's last byte (an abort during
  // the output) or the engine closed its stream short.
  assign src_open           = wr_issued_q && !wr_ended_q;
  assign fill               = !out_valid_i;

  always_comb begin : beat_bytes
    for (int unsigned b = 0; b < EBEAT_BYTES; b++) begin
      beat_mask[b] = EKEEP_CNT_W'(b) < out_beat_i.keep;
    end
  end

  always_comb begin : src_data
    wr_src_data_o = '0;
    if (spl_open_q) begin
      wr_src_data_o = spill_i.data;
    end else if (!fill) begin
      for (int unsigned b = 0; b < EBEAT_BYTES; b++) begin
        wr_src_data_o[8*b+:8] = beat_mask[b] ? out_beat_i.data[8*b+:8] : 8'h00;
      end
    end
  end

  logic out_src_valid;
  logic out_src_last;

  assign out_src_valid = src_open && (out_valid_i || sts_valid_i || wr_trunc_q);
  assign out_src_last = wr_left_le1_q;
  assign wr_src_valid_o = spl_open_q ? spill_valid_i : out_src_valid;
  assign wr_src_keep_o  = spl_open_q ? KEEP_FULL :
                          (wr_left_le1_q ? wr_left_q[EKEEP_CNT_W-1:0] : KEEP_FULL);
  assign wr_src_last_o = spl_open_q ? spill_i.last : out_src_last;
  assign spill_ready_o = spl_open_q && wr_src_ready_i;

  assign src_fire = out_src_valid && wr_src_ready_i && !spl_open_q;
  assign beat_fire = src_fire && !fill;
  assign beat_drop = out_valid_i && wr_issued_q && wr_ended_q;
  assign out_ready_o = beat_fire || beat_drop;

  logic sts_pop;  // the status at the head is taken

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_state_reg
    if (!rst_ni) begin
      wr_issued_q <= 1'b0;
      wr_ended_q  <= 1'b0;
      wr_trunc_q  <= 1'b0;
      wr_lane_q   <= 1'b0;
    end else if (sts_pop) begin
      wr_issued_q <= 1'b0;
      wr_ended_q  <= 1'b0;
      wr_trunc_q  <= 1'b0;
    end else begin
      if (wr_cmd_fire) begin
        wr_issued_q <= 1'b1;
        wr_lane_q   <= out_beat_i.lane;
      end
      if (src_fire && out_src_last) begin
        wr_ended_q <= 1'b1;
      end
      if (beat_fire && out_beat_i.last && !wr_left_le1_q) begin
        wr_trunc_q <= 1'b1;
      end
    end
  end

  // Byte count left: loaded with the command, one full beat less per beat but the last.
  always_ff @(posedge clk_i) begin : wr_left_reg
    if (wr_cmd_fire) begin
      wr_left_q     <= out_rec.out_len;
      wr_left_le1_q <= out_rec.out_len <= LEN_BEAT;
      wr_left_le2_q <= out_rec.out_len <= LEN_TWO_BEATS;
    end else if (src_fire && !out_src_last) begin
      wr_left_q     <= wr_left_q - LEN_BEAT;
      wr_left_le1_q <= wr_left_le2_q;
      wr_left_le2_q <= wr_left_q <= LEN_THREE_BEATS;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status of a job lane: merge with that lane's read error, wait for its write if it wrote.
  // A status while a write is open belongs to the open job (the engine's return order).
  // ---------------------------------------------------------------------------------------------
  logic      sts_lane;
  logic      wait_push_ready;
  logic      wait_valid;
  logic      wait_pop;
  wait_rec_t wait_push;
  wait_rec_t wait_head;

  assign sts_lane = sts_i.lane;

  always_comb begin : wait_entry
    wait_push.rec       = rec_head[sts_lane];
    wait_push.out_bytes = wr_issued_q ? rec_head[sts_lane].out_len : '0;
    wait_push.wrote     = wr_issued_q;
    wait_push.core      = sts_i.core;
    wait_push.err_src   = '0;
    wait_push.err_addr  = '0;
    if (rderr_status_i[sts_lane] != ST_OK) begin
      wait_push.status   = rderr_status_i[sts_lane];
      wait_push.err_addr = ENG_ERR_ADDR_W'(rderr_addr_i[sts_lane]);
    end else begin
      wait_push.status   = sts_i.status;
      wait_push.err_src  = sts_i.err_src;
      wait_push.err_addr = sts_i.err_addr;
    end
  end

  // A spilling tree job runs in lane 0 and holds its core, so after an eclk reset its status
  // (the bridge's ST_ABORTED) waits for the spill paths: the responses of its spill writes,
  // which the write DMA returns after every output done issued before them, and the streams
  // of its refill reads. Never while an output is open: its write command may be ahead of a
  // spill's on the source, and its done needs the status.
  logic sts_spill_wait;

  assign sts_spill_wait = spill_busy_i && (sts_lane == 1'b0) && !wr_issued_q;
  assign sts_pop = sts_valid_i && rec_valid[sts_lane] && rderr_valid_i[sts_lane] &&
                   wait_push_ready && (!wr_issued_q || wr_ended_q) && !sts_spill_wait;
  assign sts_ready_o = sts_pop;

  for (genvar l = 0; l < 2; l++) begin : gen_pop
    assign rec_pop[l]       = sts_pop && (sts_lane == l[0]);
    assign rderr_ready_o[l] = rec_pop[l];
    assign lane_free_o[l]   = rec_pop[l];
  end

  assign whole_free_o = rec_pop[0] && rec_head[0].whole;

  // Jobs leave the engine in return order and their write commands go out in that order, so
  // one wait FIFO for both lanes keeps completions in write order.
  hce_fifo_sync #(
      .Width($bits(wait_rec_t)),
      .Depth(2 * MaxJobs)
  ) u_wait_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(sts_pop),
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

  assign wait_ready_to_go = wait_valid && (!wait_head.wrote || (wr_done_valid_i && !done_spill));
  assign cpl_valid_o      = wait_ready_to_go;
  assign wait_pop         = wait_ready_to_go && cpl_ready_i;
  assign wr_done_ready_o  = done_spill ? spill_done_ready_i : (wait_pop && wait_head.wrote);

  always_comb begin : cpl_fields
    cpl_id_o     = wait_head.rec.id;
    cpl_tag_o    = wait_head.rec.tag;
    cpl_opcode_o = wait_head.rec.opcode;
    cpl_status_o = wait_head.status;
    if (wait_head.status == ST_OK && wait_head.wrote && wr_done_i.status != ST_OK) begin
      cpl_status_o = wr_done_i.status;
    end
  end

  // Detail: the error word of the status that decided the completion. A write error names
  // the failing burst (wr_done_t.err_addr), ST_ECC_KEY the failing key word and ST_ECC_STACK
  // the failing node stack word (both carried in eng_sts_t.err_addr) and
  // ST_STATE_PARITY the parity group's source and first failing word (the engine's
  // eng_sts_t.err_src and err_addr), and the ST_ABORTED status that the bridge makes for a
  // job lost to a reset of the engine domain alone (err_src ERESET) names ERESET and the core;
  // a read error names the failing read-buffer word or AXI ID (the stream's first poisoned
  // beat, rderr_addr_i); other engine errors carry no address here (the log record has it).
  ras_src_e wait_src;  // the waiting job's parity source

  assign wait_src = ras_src_e'(wait_head.err_src);

  always_comb begin : cpl_detail
    if (wait_head.status == ST_OK && wait_head.wrote && wr_done_i.status != ST_OK) begin
      cpl_detail_o = ras_status_word(wr_done_i.status, wait_head.rec.id.queue, wait_head.core,
                                     RAS_ADDR_W'(wr_done_i.err_addr));
    end else begin
      cpl_detail_o = ras_status_word(
        wait_head.status,
        wait_head.rec.id.queue,
        wait_head.core,
        RAS_ADDR_W'(wait_head.err_addr),
        wait_src
      );
    end
  end

  // The programming model reports 0 output bytes for a job that ended in error.
  assign cpl_out_bytes_o = (cpl_status_o == ST_OK) ? wait_head.out_bytes : '0;

  assign busy_o = (rec_valid != '0) || wait_valid;

  // Fields this unit does not need: the poison of output beats (the engine never sends
  // poisoned output), the status's core, identity and byte count (the job record is the
  // reference), the whole bit of a waiting job, and the write source (the port decides it).
  logic unused_fields;

  assign unused_fields = ^{out_beat_i.poison, sts_i.id, sts_i.out_bytes, spill_i.off,
                           wait_head.rec.whole, wait_head.rec.dst, wait_head.rec.out_len,
                           wr_done_i.source};

endmodule

`default_nettype wire
