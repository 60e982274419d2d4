// Engine bridge: the clock-domain crossing between the dispatcher (aclk) and one engine (eclk).
//
// Function: carries job headers and the two lanes' message streams from aclk to eclk, and the
// engine's output beats and completion statuses back, each through a Gray-code asynchronous
// FIFO. The read streams are downsized to 64-bit engine beats before the crossing, so each lane
// crossing carries 8 bytes per eclk cycle (3.2 GB/s at 400 MHz; a SHAKE256 core at its 28-cycle
// target consumes 1.94 GB/s). Output beats and statuses share one FIFO so that the dispatcher
// sees them in engine order: a status always follows its own output beats. An ST_ECC_KEY
// status takes the failing key word of its lane's last ST_ECC_KEY key response (err_addr).
// A reset of the eclk side alone ends every job in the crossing with ST_ABORTED
// (hce_eng_bridge_rst); erst_ni is also asserted with the aclk reset (hce_top), so an aclk
// reset empties the crossing and holds the engine in reset until the bus side is running.
// Latency: about 2 cycles of the writing clock plus 3 of the reading clock per FIFO, and one
// aclk cycle more on the returns. Handshakes: valid/ready on every stream; each lane's abort
// and each queue's abort is a pulse (one hce_pulse_sync each).

`default_nettype none

module hce_eng_bridge #(
    parameter int unsigned DataWidth = 128,  // bus stream bits, 64 or 128
    parameter int unsigned CoreIndex = 0,  // core behind this bridge
    parameter int unsigned JobDepth  = 4,    // entries of the job header FIFO (power of two)
    parameter int unsigned DatDepth  = 8,    // entries of each lane data FIFO (power of two)
    parameter int unsigned RetDepth  = 8     // entries of the return FIFO (power of two)
) (
    // aclk side
    input wire logic aclk_i,
    input wire logic arst_ni,
    input wire logic a_job_valid_i,  // job header for the engine
    output logic a_job_ready_o,
    input wire hce_pkg::eng_job_t a_job_i,
    input wire logic [1:0] a_dat_valid_i,  // lane streams from the DMA
    output logic [1:0] a_dat_ready_o,
    input wire logic [1:0][DataWidth-1:0] a_dat_data_i,
    input wire logic [1:0][$clog2(DataWidth/8+1)-1:0] a_dat_keep_i,
    input wire logic [1:0] a_dat_last_i,
    input wire logic [1:0] a_dat_poison_i,
    input wire hce_pkg::status_e [1:0] a_dat_status_i,
    input wire logic [1:0][hce_pkg::RD_ERR_ADDR_W-1:0] a_dat_err_addr_i,  // failing address
    output logic [1:0] a_rderr_valid_o,  // first read error per job
    input wire logic [1:0] a_rderr_ready_i,
    output hce_pkg::status_e [1:0] a_rderr_status_o,
    output logic [1:0][hce_pkg::RD_ERR_ADDR_W-1:0] a_rderr_addr_o,
    output logic a_out_valid_o,  // engine output beats
    input wire logic a_out_ready_i,
    output hce_pkg::ebeat_t a_out_beat_o,
    output logic a_sts_valid_o,  // engine statuses
    input wire logic a_sts_ready_i,
    output hce_pkg::eng_sts_t a_sts_o,
    input wire logic [1:0] a_abort_i,  // pulse per lane
    input wire logic [hce_pkg::MAX_QUEUES-1:0] a_qabort_i,  // pulse per queue (disable)
    output logic a_idle_o,  // engine idle, synchronized
    output logic a_up_o,  // the engine has been seen idle since the aclk reset
    // eclk side, to the engine
    input wire logic eclk_i,
    input wire logic erst_ni,  // eclk side and engine reset (with the aclk reset, see header)
    output logic e_job_valid_o,
    input wire logic e_job_ready_i,
    output hce_pkg::eng_job_t e_job_o,
    output logic [1:0] e_dat_valid_o,
    input wire logic [1:0] e_dat_ready_i,
    output hce_pkg::ebeat_t [1:0] e_dat_o,
    input wire logic e_out_valid_i,
    output logic e_out_ready_o,
    input wire hce_pkg::ebeat_t e_out_i,
    input wire logic e_sts_valid_i,
    output logic e_sts_ready_o,
    input wire hce_pkg::eng_sts_t e_sts_i,
    output logic [1:0] e_abort_o,  // pulse per lane
    output logic [hce_pkg::MAX_QUEUES-1:0] e_qabort_o,  // pulse per queue
    input wire logic e_idle_i,
    // eclk side, from the key store: a key response to this engine and its failing word
    input wire logic e_key_valid_i,
    input wire hce_pkg::key_rsp_t e_key_rsp_i,
    input wire logic [hce_pkg::KEY_ADDR_W-1:0] e_key_addr_i
);

  import hce_pkg::*;

  localparam int unsigned BeatW = $bits(ebeat_t);
  localparam int unsigned StsW = $bits(eng_sts_t);
  localparam int unsigned RetW = (BeatW > StsW) ? BeatW : StsW;

  // Return FIFO entry: an output beat or a status.
  typedef struct packed {
    logic            is_sts;
    logic [RetW-1:0] payload;
  } ret_item_t;

  // ---------------------------------------------------------------------------------------------
  // Job headers, aclk to eclk
  // ---------------------------------------------------------------------------------------------
  logic       a_jfifo_valid;
  logic       a_jfifo_ready;
  logic [1:0] a_dsz_valid;
  logic [1:0] a_dsz_ready;
  logic [1:0] a_dsz_last;
  logic [1:0] a_dfifo_valid;
  logic [1:0] a_dfifo_ready;

  hce_fifo_async #(
      .Width($bits(eng_job_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_jfifo_valid),
      .wr_ready_o(a_jfifo_ready),
      .wr_data_i (a_job_i),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_job_valid_o),
      .rd_ready_i(e_job_ready_i),
      .rd_data_o (e_job_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Lane message streams: downsize in aclk, then cross
  // ---------------------------------------------------------------------------------------------
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    ebeat_t dsz_beat;

    hce_beat_dsize #(
        .DataWidth(DataWidth)
    ) u_dsize (
        .clk_i        (aclk_i),
        .rst_ni       (arst_ni),
        .in_valid_i   (a_dat_valid_i[lane]),
        .in_ready_o   (a_dat_ready_o[lane]),
        .in_data_i    (a_dat_data_i[lane]),
        .in_keep_i    (a_dat_keep_i[lane]),
        .in_last_i    (a_dat_last_i[lane]),
        .in_poison_i  (a_dat_poison_i[lane]),
        .in_status_i  (a_dat_status_i[lane]),
        .in_err_addr_i(a_dat_err_addr_i[lane]),
        .lane_i       (lane[0]),
        .out_valid_o  (a_dsz_valid[lane]),
        .out_ready_i  (a_dsz_ready[lane]),
        .out_beat_o   (dsz_beat),
        .err_valid_o  (a_rderr_valid_o[lane]),
        .err_ready_i  (a_rderr_ready_i[lane]),
        .err_status_o (a_rderr_status_o[lane]),
        .err_addr_o   (a_rderr_addr_o[lane])
    );

    hce_fifo_async #(
        .Width(BeatW),
        .Depth(DatDepth)
    ) u_dat_fifo (
        .wr_clk_i  (aclk_i),
        .wr_rst_ni (arst_ni),
        .wr_valid_i(a_dfifo_valid[lane]),
        .wr_ready_o(a_dfifo_ready[lane]),
        .wr_data_i (dsz_beat),
        .rd_clk_i  (eclk_i),
        .rd_rst_ni (erst_ni),
        .rd_valid_o(e_dat_valid_o[lane]),
        .rd_ready_i(e_dat_ready_i[lane]),
        .rd_data_o (e_dat_o[lane])
    );

    assign a_dsz_last[lane] = dsz_beat.last;
  end

  // ---------------------------------------------------------------------------------------------
  // Output beats and statuses, eclk to aclk, in one FIFO
  // ---------------------------------------------------------------------------------------------
  // A status is taken before an output beat offered in the same cycle: the engine raises a
  // lane's status only after that lane's last output beat, so a beat offered together with a
  // status belongs to a later job lane and must follow the status.
  logic                                e_ret_valid;
  logic                                e_ret_ready;
  ret_item_t                           e_ret_item;
  logic                                a_ret_valid;
  logic                                a_ret_ready;
  ret_item_t                           a_ret_item;

  // A key fetch that meets an uncorrectable word ends its job with ST_ECC_KEY; the engine
  // does not know the word, so the failing word {slot, word} of each lane's last such
  // response is kept here and put into that lane's ST_ECC_KEY status (eng_sts_t.err_addr),
  // which the completion record's detail names. Ordering: a lane takes its next header after
  // its job's status, so its next key response comes after that status has passed here and
  // the register still holds the job's word (not checked by an assertion; a later response
  // would change only the detail's address).
  logic      [1:0][ENG_ERR_ADDR_W-1:0] e_key_addr_q;
  eng_sts_t                            e_sts_key;

  for (genvar l = 0; l < 2; l++) begin : gen_key_addr
    always_ff @(posedge eclk_i or negedge erst_ni) begin : key_addr_reg
      if (!erst_ni) begin
        e_key_addr_q[l] <= '0;
      end else if (e_key_valid_i && (e_key_rsp_i.lane == l[0]) &&
                   (e_key_rsp_i.status == ST_ECC_KEY)) begin
        e_key_addr_q[l] <= ENG_ERR_ADDR_W'(e_key_addr_i);
      end
    end
  end

  always_comb begin : sts_key_addr
    e_sts_key = e_sts_i;
    if (e_sts_i.status == ST_ECC_KEY) begin
      e_sts_key.err_addr = e_key_addr_q[e_sts_i.lane];
    end
  end

  // The response's key material and length are the engine's concern only.
  logic unused_key_rsp;
  assign unused_key_rsp = ^{e_key_rsp_i.key, e_key_rsp_i.len};

  always_comb begin
    e_ret_item = '0;
    if (e_sts_valid_i) begin
      e_ret_item.is_sts  = 1'b1;
      e_ret_item.payload = RetW'(e_sts_key);
    end else begin
      e_ret_item.payload = RetW'(e_out_i);
    end
  end

  assign e_ret_valid   = e_sts_valid_i || e_out_valid_i;
  assign e_sts_ready_o = e_ret_ready;
  assign e_out_ready_o = e_ret_ready && !e_sts_valid_i;

  hce_fifo_async #(
      .Width($bits(ret_item_t)),
      .Depth(RetDepth)
  ) u_ret_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_ret_valid),
      .wr_ready_o(e_ret_ready),
      .wr_data_i (e_ret_item),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_ret_valid),
      .rd_ready_i(a_ret_ready),
      .rd_data_o (a_ret_item)
  );

  // ---------------------------------------------------------------------------------------------
  // Recovery from a reset of the eclk side alone, and the return slice
  // ---------------------------------------------------------------------------------------------
  logic a_rst_busy;
  logic a_ret_lane;  // lane of the return at the FIFO head

  // The lane field's bit in each entry type: eng_sts_t ends {lane, status, out_bytes} and
  // ebeat_t ends with lane.
  localparam int unsigned StsLaneBit = $bits(status_e) + LEN_W;
  localparam int unsigned BeatLaneBit = 0;

  assign a_ret_lane = a_ret_item.is_sts ? a_ret_item.payload[StsLaneBit] :
                                          a_ret_item.payload[BeatLaneBit];

  hce_eng_bridge_rst #(
      .CoreIndex(CoreIndex),
      .IdDepth  (JobDepth),
      .RetW     (RetW)
  ) u_rst (
      .aclk_i           (aclk_i),
      .arst_ni          (arst_ni),
      .eclk_i           (eclk_i),
      .erst_ni          (erst_ni),
      .a_job_valid_i    (a_job_valid_i),
      .a_job_ready_o    (a_job_ready_o),
      .a_job_lane_i     (a_job_i.lane),
      .a_job_id_i       (a_job_i.id),
      .a_jfifo_valid_o  (a_jfifo_valid),
      .a_jfifo_ready_i  (a_jfifo_ready),
      .a_dsz_valid_i    (a_dsz_valid),
      .a_dsz_ready_o    (a_dsz_ready),
      .a_dsz_last_i     (a_dsz_last),
      .a_dfifo_valid_o  (a_dfifo_valid),
      .a_dfifo_ready_i  (a_dfifo_ready),
      .a_rfifo_valid_i  (a_ret_valid),
      .a_rfifo_ready_o  (a_ret_ready),
      .a_rfifo_is_sts_i (a_ret_item.is_sts),
      .a_rfifo_lane_i   (a_ret_lane),
      .a_rfifo_payload_i(a_ret_item.payload),
      .a_out_valid_o    (a_out_valid_o),
      .a_out_ready_i    (a_out_ready_i),
      .a_out_beat_o     (a_out_beat_o),
      .a_sts_valid_o    (a_sts_valid_o),
      .a_sts_ready_i    (a_sts_ready_i),
      .a_sts_o          (a_sts_o),
      .a_busy_o         (a_rst_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Control crossings
  // ---------------------------------------------------------------------------------------------
  // One abort crossing per lane: a queue disable aborts only the lanes holding its jobs.
  for (genvar lane = 0; lane < 2; lane++) begin : gen_abort
    hce_pulse_sync u_abort_sync (
        .src_clk_i  (aclk_i),
        .src_rst_ni (arst_ni),
        .src_pulse_i(a_abort_i[lane]),
        .dst_clk_i  (eclk_i),
        .dst_rst_ni (erst_ni),
        .dst_pulse_o(e_abort_o[lane])
    );
  end

  // One queue abort crossing per queue: the engine ends only that queue's jobs. A header that
  // is still in the job FIFO when the pulse arrives is not ended (it runs normally).
  for (genvar q = 0; q < hce_pkg::MAX_QUEUES; q++) begin : gen_qabort
    hce_pulse_sync u_qabort_sync (
        .src_clk_i  (aclk_i),
        .src_rst_ni (arst_ni),
        .src_pulse_i(a_qabort_i[q]),
        .dst_clk_i  (eclk_i),
        .dst_rst_ni (erst_ni),
        .dst_pulse_o(e_qabort_o[q])
    );
  end

  // The engine's idle is an AND of its units' idles: registered in eclk, so that only a flop
  // drives the synchronizer and no glitch can be sampled.
  logic e_idle_q;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      e_idle_q <= 1'b1;
    end else begin
      e_idle_q <= e_idle_i;
    end
  end

  logic a_eng_idle;

  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_idle_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .d_i   (e_idle_q),
      .q_o   (a_eng_idle)
  );

  assign a_idle_o = a_eng_idle && !a_rst_busy;

  // Set the first time the engine is seen idle after a reset, so that the cycles in which the
  // engine is still held in reset or recovering do not count as busy (performance counters).
  logic a_up_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_up_q <= 1'b0;
    end else if (a_idle_o) begin
      a_up_q <= 1'b1;
    end
  end

  assign a_up_o = a_up_q;

endmodule

`default_nettype wire
