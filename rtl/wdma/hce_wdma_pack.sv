// Write DMA packer: a packed 64-bit byte stream of bus-aligned commands onto the AXI data bus.
//
// Function: for a source whose every command starts on a bus beat boundary (source 0, the
// completion writer: write DMA microarchitecture, "Alignment"), byte i of a command goes to
// lane i mod (DataWidth / 8), so source beats fill each bus beat from lane 0 up, DataWidth / 64
// of them per bus beat, with no rotate and no merge. The source beat that fills the bus beat, or
// the command's last, loads the output register together with the source beats held before it.
// Strobes follow each source beat's keep count; lanes past the command's end have none. A command
// of zero bytes takes no source beat. The command's start lane is not used: it is 0 by the
// source's contract (the write DMA checker's a_cpl_cmd_shape).
// Latency: a bus beat is in the output register one cycle after the source beat that fills it
// or ends its command. Throughput: one source beat per cycle.
// Handshakes: cmd, src and out are valid/ready; out comes from registers.

`default_nettype none

module hce_wdma_pack #(
    parameter int unsigned DataWidth = 128  // AXI data bits, 64 or 128
) (
    input  wire logic                            clk_i,        // aclk
    input  wire logic                            rst_ni,       // aclk reset, active low
    // Commands, one per command in command order
    input  wire logic                            cmd_valid_i,  // command present
    output logic                                 cmd_ready_o,  // command taken
    input  wire logic [ $clog2(DataWidth/8)-1:0] cmd_lane_i,   // lane of byte 0: always 0
    input  wire logic                            cmd_zero_i,   // command of zero bytes
    // Source byte stream
    input  wire logic                            src_valid_i,  // source beat present
    output logic                                 src_ready_o,  // source beat taken
    input  wire logic [    hce_pkg::EBEAT_W-1:0] src_data_i,   // byte 0 in bits [7:0]
    input  wire logic [hce_pkg::EKEEP_CNT_W-1:0] src_keep_i,   // valid bytes, from byte 0
    input  wire logic                            src_last_i,   // beat with the final byte
    // Bus beats
    output logic                                 out_valid_o,  // beat present
    input  wire logic                            out_ready_i,  // beat taken
    output logic      [           DataWidth-1:0] out_data_o,   // beat data
    output logic      [         DataWidth/8-1:0] out_strb_o,   // byte lanes written
    // Status
    output logic                                 idle_o        // no command in progress
);

  import hce_pkg::EBEAT_BYTES;
  import hce_pkg::EBEAT_W;
  import hce_pkg::EKEEP_CNT_W;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned SubBeats = DataWidth / EBEAT_W;  // source beats per bus beat
  localparam int unsigned SubW = hce_pkg::clog2_min1(SubBeats);  // source beat position bits
  localparam logic [SubW-1:0] SubLast = SubW'(SubBeats - 1);

  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_wdma_pack: DataWidth must be 64 or 128");
  end
  if (SubBeats * EBEAT_W != DataWidth) begin : gen_bad_source
    $error("hce_wdma_pack: a bus beat must be a whole number of source beats");
  end

  logic                                    active_q;  // a command of one or more bytes runs
  logic [       SubW-1:0]                  sub_q;  // position of the next source beat
  logic                                    out_valid_q;
  logic [  DataWidth-1:0]                  out_data_q;
  logic [  BeatBytes-1:0]                  out_strb_q;
  logic                                    start;  // a command of one or more bytes begins
  logic                                    take;  // a source beat is taken
  logic                                    emit;  // the bus beat goes to the output register
  logic                                    out_free;
  logic [EBEAT_BYTES-1:0]                  in_strb;  // valid bytes of the source beat
  logic [    EBEAT_W-1:0]                  in_data;  // bytes past keep cleared
  logic [   SubBeats-1:0][    EBEAT_W-1:0] beat_data;  // the bus beat, by source beat position
  logic [   SubBeats-1:0][EBEAT_BYTES-1:0] beat_strb;

  assign out_free = !out_valid_q || out_ready_i;
  assign cmd_ready_o = !active_q;
  assign start = cmd_valid_i && !active_q && !cmd_zero_i;
  // A source beat waits for the output register to be free, whether or not it ends the bus
  // beat: src_ready_o does not depend on the beat's own last flag.
  assign src_ready_o = active_q && out_free;
  assign take = src_valid_i && src_ready_o;
  assign emit = take && (src_last_i || (sub_q == SubLast));

  // Bytes past keep are cleared, so that every lane of a beat is known.
  always_comb begin : keep_mask
    for (int unsigned i = 0; i < EBEAT_BYTES; i++) begin
      in_strb[i] = (EKEEP_CNT_W'(i) < src_keep_i);
      in_data[8*i+:8] = in_strb[i] ? src_data_i[8*i+:8] : 8'h00;
    end
  end

  // The source beats before the one that ends the bus beat are held in their positions.
  if (SubBeats > 1) begin : gen_held
    logic [SubBeats-2:0][    EBEAT_W-1:0] held_data_q;
    logic [SubBeats-2:0][EBEAT_BYTES-1:0] held_strb_q;

    for (genvar p = 0; p < SubBeats - 1; p++) begin : gen_pos
      always_ff @(posedge clk_i) begin : held_reg
        if (take && !emit && (sub_q == SubW'(unsigned'(p)))) begin
          held_data_q[p] <= in_data;
          held_strb_q[p] <= in_strb;
        end
      end
    end

    // Below the beat's position: held beats; at it: the beat; above it: no bytes.
    always_comb begin : beat_assemble
      for (int unsigned p = 0; p < SubBeats - 1; p++) begin
        beat_data[p] = '0;
        beat_strb[p] = '0;
        if (SubW'(p) == sub_q) begin
          beat_data[p] = in_data;
          beat_strb[p] = in_strb;
        end else if (SubW'(p) < sub_q) begin
          beat_data[p] = held_data_q[p];
          beat_strb[p] = held_strb_q[p];
        end
      end
      beat_data[SubBeats-1] = (sub_q == SubLast) ? in_data : '0;
      beat_strb[SubBeats-1] = (sub_q == SubLast) ? in_strb : '0;
    end
  end else begin : gen_single
    assign beat_data = in_data;
    assign beat_strb = in_strb;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      active_q    <= 1'b0;
      sub_q       <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        sub_q    <= '0;
      end else if (take) begin
        active_q <= !src_last_i;
        sub_q    <= emit ? '0 : sub_q + 1'b1;
      end
      if (emit) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : out_data_reg
    if (emit) begin
      out_data_q <= DataWidth'(beat_data);
      out_strb_q <= BeatBytes'(beat_strb);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_strb_o  = out_strb_q;
  assign idle_o      = !active_q && !out_valid_q;

  // The start lane is 0 for every command of this source.
  logic unused_pack;

  assign unused_pack = ^cmd_lane_i;

endmodule

`default_nettype wire
