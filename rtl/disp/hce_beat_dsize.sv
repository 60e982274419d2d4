// Byte stream downsizer: bus-width read stream to the 64-bit engine stream (aclk).
//
// Function: splits each DataWidth-bit packed beat (bytes 0..keep-1 valid) into DataWidth/64
// engine beats, dropping empty trailing halves; poison and last follow their bytes. Records
// the first error status of each job's stream (up to the beat with last), with that beat's
// failing address, for the dispatcher.
// Latency: 0 cycles (combinational split, the engine-side FIFO registers it).
// Handshakes: in_valid_i/in_ready_o and out_valid_o/out_ready_i, valid/ready; err_* is the
// per-job read status (valid/ready, one per stream last).

`default_nettype none

module hce_beat_dsize #(
    parameter int unsigned DataWidth = 128  // bus stream bits, 64 or 128
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Bus-width stream from the read DMA
    input wire logic in_valid_i,
    output logic in_ready_o,
    input wire logic [DataWidth-1:0] in_data_i,
    input wire logic [$clog2(DataWidth/8+1)-1:0] in_keep_i,  // byte count
    input wire logic in_last_i,
    input wire logic in_poison_i,
    input wire hce_pkg::status_e in_status_i,  // read status with poison
    input wire logic [hce_pkg::RD_ERR_ADDR_W-1:0] in_err_addr_i,  // its failing address
    input wire logic lane_i,  // lane tag for the engine beat
    // 64-bit engine stream
    output logic out_valid_o,
    input wire logic out_ready_i,
    output hce_pkg::ebeat_t out_beat_o,
    // First read error of each finished job stream (ST_OK if none)
    output logic err_valid_o,
    input wire logic err_ready_i,
    output hce_pkg::status_e err_status_o,
    output logic [hce_pkg::RD_ERR_ADDR_W-1:0] err_addr_o
);

  import hce_pkg::*;

  localparam int unsigned Parts = DataWidth / EBEAT_W;
  localparam int unsigned KeepW = $clog2(DataWidth / 8 + 1);
  localparam int unsigned PartW = (Parts > 1) ? $clog2(Parts) : 1;

  if (DataWidth != 64 && DataWidth != 128) begin : gen_width_check
    $error("hce_beat_dsize: DataWidth must be 64 or 128, got %0d", DataWidth);
  end

  logic [PartW-1:0] part_q;  // part of the input beat sent next
  logic [PartW-1:0] part_last;  // last part that holds bytes (or part 0 for an empty beat)
  logic part_final;  // the part sent now is the input beat's last
  /* verilator lint_off UNUSEDSIGNAL */  // the count of a part never exceeds 8
  logic [KeepW-1:0] part_keep;  // bytes in the part sent now
  /* verilator lint_on UNUSEDSIGNAL */
  logic err_seen_q;  // an error was seen in the present job stream
  status_e err_first_q;  // the first one
  logic [RD_ERR_ADDR_W-1:0] err_first_addr_q;  // its failing address
  logic in_fire;
  logic out_fire;

  // Part selection: part p carries bytes 8p .. 8p+7 of the input beat.
  always_comb begin
    part_last = '0;
    if (in_keep_i > KeepW'(EBEAT_BYTES)) begin
      part_last = PartW'(Parts - 1);
    end
  end

  assign part_final = (part_q == part_last) || (Parts == 1);

  always_comb begin
    if (Parts == 1) begin
      part_keep = in_keep_i;
    end else if (part_q == '0) begin
      part_keep = (in_keep_i > KeepW'(EBEAT_BYTES)) ? KeepW'(EBEAT_BYTES) : in_keep_i;
    end else begin
      part_keep = in_keep_i - KeepW'(EBEAT_BYTES);
    end
  end

  always_comb begin
    out_beat_o        = '0;
    out_beat_o.data   = in_data_i[EBEAT_W*part_q+:EBEAT_W];
    out_beat_o.keep   = part_keep[EKEEP_CNT_W-1:0];
    out_beat_o.last   = in_last_i && part_final;
    out_beat_o.poison = in_poison_i;
    out_beat_o.lane   = lane_i;
  end

  // The error FIFO always has room: it holds one entry per job in flight on this lane and the
  // dispatcher allows at most two; a full FIFO stalls the stream rather than drop an entry.
  logic err_push_ready;

  assign out_valid_o = in_valid_i && (!in_last_i || !part_final || err_push_ready);
  assign out_fire    = out_valid_o && out_ready_i;
  assign in_ready_o  = out_ready_i && part_final && (!in_last_i || err_push_ready);
  assign in_fire     = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else if (out_fire) begin
      part_q <= part_final ? '0 : part_q + PartW'(1);
    end
  end

  // First error of the job stream.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q  <= 1'b0;
      err_first_q <= ST_OK;
    end else if (in_fire) begin
      if (in_last_i) begin
        err_seen_q  <= 1'b0;
        err_first_q <= ST_OK;
      end else if (in_poison_i && !err_seen_q) begin
        err_seen_q  <= 1'b1;
        err_first_q <= in_status_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : err_addr_reg
    if (in_fire && in_poison_i && !err_seen_q) begin
      err_first_addr_q <= in_err_addr_i;
    end
  end

  typedef struct packed {
    status_e                  status;
    logic [RD_ERR_ADDR_W-1:0] addr;
  } err_rec_t;

  err_rec_t                        err_push;
  logic     [$bits(err_rec_t)-1:0] err_pop_bits;
  err_rec_t                        err_pop;

  always_comb begin : err_push_build
    err_push.status = err_seen_q ? err_first_q : (in_poison_i ? in_status_i : ST_OK);
    err_push.addr   = err_seen_q ? err_first_addr_q : (in_poison_i ? in_err_addr_i : '0);
  end

  hce_fifo_sync #(
      .Width($bits(err_rec_t)),
      .Depth(2)
  ) u_err_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(in_fire && in_last_i),
      .wr_ready_o(err_push_ready),
      .wr_data_i (err_push),
      .rd_valid_o(err_valid_o),
      .rd_ready_i(err_ready_i),
      .rd_data_o (err_pop_bits),
      .level_o   ()
  );

  assign err_pop      = err_rec_t'(err_pop_bits);
  assign err_status_o = err_pop.status;
  assign err_addr_o   = err_pop.addr;

endmodule

`default_nettype wire
