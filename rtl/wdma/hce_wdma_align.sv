// Write DMA realigner: a packed 64-bit byte stream onto the AXI data bus.
//
// Function: byte i of a command goes to byte lane (addr + i) mod (DataWidth / 8) of the bus.
// Beats are emitted as they fill; the command's first beat has no strobe below its start lane
// and its last beat none past the final byte. A command of zero bytes takes no source beat.
// The source stream carries exactly the command's bytes: keep (a count, 1 to 8) bytes per
// beat, last on the beat with the final byte. When the final source beat spills into a new
// bus beat, one extra cycle flushes it (the source is held meanwhile).
// Latency: a bus beat is in the output register one cycle after the source beat that fills it.
// Handshakes: cmd, src and out are valid/ready; out comes from registers.

`default_nettype none

module hce_wdma_align #(
  parameter int unsigned DataWidth = 128  // AXI data bits, 64 or 128
) (
  input  wire logic                             clk_i,        // aclk
  input  wire logic                             rst_ni,       // aclk reset, active low
  // Command start lanes, one per command in command order
  input  wire logic                             cmd_valid_i,  // command present
  output logic                                  cmd_ready_o,  // command taken
  input  wire logic [$clog2(DataWidth/8)-1:0]   cmd_lane_i,   // lane of the command's byte 0
  input  wire logic                             cmd_zero_i,   // command of zero bytes
  // Source byte stream
  input  wire logic                             src_valid_i,  // source beat present
  output logic                                  src_ready_o,  // source beat taken
  input  wire logic [hce_pkg::EBEAT_W-1:0]      src_data_i,   // byte 0 in bits [7:0]
  input  wire logic [hce_pkg::EKEEP_CNT_W-1:0]  src_keep_i,   // valid bytes, from byte 0
  input  wire logic                             src_last_i,   // beat with the final byte
  // Bus beats
  output logic                                  out_valid_o,  // beat present
  input  wire logic                             out_ready_i,  // beat taken
  output logic [DataWidth-1:0]                  out_data_o,   // beat data
  output logic [DataWidth/8-1:0]                out_strb_o,   // byte lanes written
  // Status
  output logic                                  idle_o        // no command in progress
);

  import hce_pkg::EBEAT_BYTES;
  import hce_pkg::EKEEP_CNT_W;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned LaneW = $clog2(BeatBytes);  // byte lane index bits
  localparam int unsigned WinBytes = 2 * BeatBytes;   // assembly window: a beat and its spill
  localparam int unsigned SumW = LaneW + 2;           // lane + keep, up to BeatBytes + 7

  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_wdma_align: DataWidth must be 64 or 128");
  end

  logic                  active_q;     // a command of one or more bytes is in progress
  logic                  active_d;
  logic                  flush_q;      // the spill of the final source beat is still held
  logic                  flush_d;
  logic [LaneW-1:0]      lane_q;       // next free byte lane of the beat being assembled
  logic [LaneW-1:0]      lane_d;
  logic [BeatBytes-1:0]  acc_strb_q;   // lanes of acc_data_q that hold command bytes
  logic [BeatBytes-1:0]  acc_strb_d;
  logic [DataWidth-1:0]  acc_data_q;   // beat being assembled
  logic [DataWidth-1:0]  acc_data_d;
  logic                  out_valid_q;  // output beat present
  logic [DataWidth-1:0]  out_data_q;
  logic [BeatBytes-1:0]  out_strb_q;
  logic                  out_load;     // load the output register
  logic [DataWidth-1:0]  out_data_d;
  logic [BeatBytes-1:0]  out_strb_d;
  logic                  out_free;     // the output register can be loaded this cycle
  logic                  take;         // a source beat is taken
  logic                  start;        // a command of one or more bytes begins
  logic [EBEAT_BYTES-1:0] in_strb;     // valid bytes of the source beat
  logic [WinBytes*8-1:0] sh_data;      // source bytes moved to their lanes
  logic [WinBytes-1:0]   sh_strb;
  logic [WinBytes*8-1:0] win_data;     // held bytes merged with the moved source bytes
  logic [WinBytes-1:0]   win_strb;
  logic [SumW-1:0]       lane_sum;     // lane after the source beat, counted in the window
  logic                  fills;        // the source beat completes the assembled beat

  assign out_free = !out_valid_q || out_ready_i;
  assign cmd_ready_o = !active_q && !flush_q;
  assign start = cmd_valid_i && cmd_ready_o && !cmd_zero_i;
  assign src_ready_o = active_q && !flush_q && out_free;
  assign take = src_valid_i && src_ready_o;

  // Source bytes shifted to the next free lane; bytes past keep are cleared so that every lane
  // of a beat is known.
  always_comb begin
    for (int unsigned i = 0; i < EBEAT_BYTES; i++) begin
      in_strb[i] = (EKEEP_CNT_W'(i) < src_keep_i);
    end
  end

  always_comb begin
    logic [EBEAT_BYTES*8-1:0] in_data;
    for (int unsigned i = 0; i < EBEAT_BYTES; i++) begin
      in_data[8*i+:8] = in_strb[i] ? src_data_i[8*i+:8] : 8'h00;
    end
    sh_data = {{(WinBytes * 8 - EBEAT_BYTES * 8) {1'b0}}, in_data} << {lane_q, 3'b000};
    sh_strb = {{(WinBytes - EBEAT_BYTES) {1'b0}}, in_strb} << lane_q;
  end

  // Held lanes win over moved ones (they never overlap); a held lane's data is never X.
  always_comb begin
    for (int unsigned j = 0; j < WinBytes; j++) begin
      if (j < BeatBytes && acc_strb_q[j % BeatBytes]) begin
        win_data[8*j+:8] = acc_data_q[8*(j%BeatBytes)+:8];
        win_strb[j] = 1'b1;
      end else begin
        win_data[8*j+:8] = sh_data[8*j+:8];
        win_strb[j] = sh_strb[j];
      end
    end
  end

  assign lane_sum = SumW'(lane_q) + SumW'(src_keep_i);
  assign fills = (lane_sum >= SumW'(BeatBytes));

  // Assembly state: start a command, absorb a source beat, or flush the final spill.
  always_comb begin
    active_d = active_q;
    flush_d = flush_q;
    lane_d = lane_q;
    acc_strb_d = acc_strb_q;
    acc_data_d = acc_data_q;
    if (start) begin
      active_d = 1'b1;
      lane_d = cmd_lane_i;
      acc_strb_d = '0;
    end else if (take && fills) begin
      lane_d = LaneW'(lane_sum - SumW'(BeatBytes));
      acc_strb_d = win_strb[WinBytes-1:BeatBytes];
      acc_data_d = win_data[WinBytes*8-1:DataWidth];
      if (src_last_i) begin
        flush_d = (lane_sum != SumW'(BeatBytes));
        active_d = 1'b0;
      end
    end else if (take) begin
      lane_d = LaneW'(lane_sum);
      acc_strb_d = src_last_i ? '0 : win_strb[BeatBytes-1:0];
      acc_data_d = win_data[DataWidth-1:0];
      active_d = !src_last_i;
    end else if (flush_q && out_free) begin
      flush_d = 1'b0;
      acc_strb_d = '0;
    end
  end

  // Output beat: a filled beat, the short final beat, or the flushed spill.
  always_comb begin
    out_load = 1'b0;
    out_data_d = win_data[DataWidth-1:0];
    out_strb_d = win_strb[BeatBytes-1:0];
    if (take && (fills || src_last_i)) begin
      out_load = 1'b1;
    end else if (flush_q && out_free) begin
      out_load = 1'b1;
      out_data_d = acc_data_q;
      out_strb_d = acc_strb_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      flush_q <= 1'b0;
      lane_q <= '0;
      acc_strb_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      active_q <= active_d;
      flush_q <= flush_d;
      lane_q <= lane_d;
      acc_strb_q <= acc_strb_d;
      if (out_free) begin
        out_valid_q <= out_load;
      end
    end
  end

  // Assembly data: loaded whenever a source beat is taken.
  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_data_q <= acc_data_d;
    end
  end

  // Output data: loaded with each output beat.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= out_data_d;
      out_strb_q <= out_strb_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_strb_o = out_strb_q;
  assign idle_o = !active_q && !flush_q && !out_valid_q;

endmodule

`default_nettype wire
