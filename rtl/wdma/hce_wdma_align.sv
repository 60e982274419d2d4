// Write DMA realigner: a packed 64-bit byte stream onto the AXI data bus, in two stages.
//
// Function: byte i of a command goes to byte lane (addr + i) mod (DataWidth / 8) of the bus.
// Stage 1 masks the source beat to its keep bytes and rotates it to the next free lane (the
// rotate amount comes from a register, so the stage is a keep decode and a byte multiplexer).
// Stage 2 merges the rotated lanes at and above the stage-1 lane with the lanes held from
// earlier beats; the lanes below it that the rotate wrapped round start the next bus beat. A
// command's first beat has no strobe below its start lane and its last beat none past its
// final byte. A command of zero bytes takes no source beat. The source stream carries exactly
// the command's bytes: keep (a count, 1 to 8) bytes per beat, last on the beat with the final
// byte. When the final source beat spills into a new bus beat, stage 2 spends one extra cycle
// on the spill (stage 1 holds meanwhile).
// Latency: a bus beat is in the output register two cycles after the source beat that fills
// it. Throughput: one source beat per cycle.
// Handshakes: cmd, src and out are valid/ready; out comes from registers.

`default_nettype none

module hce_wdma_align #(
    parameter int unsigned DataWidth = 128  // AXI data bits, 64 or 128
) (
    input  wire logic                            clk_i,        // aclk
    input  wire logic                            rst_ni,       // aclk reset, active low
    // Command start lanes, one per command in command order
    input  wire logic                            cmd_valid_i,  // command present
    output logic                                 cmd_ready_o,  // command taken
    input  wire logic [ $clog2(DataWidth/8)-1:0] cmd_lane_i,   // lane of the command's byte 0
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
  import hce_pkg::EKEEP_CNT_W;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned LaneW = $clog2(BeatBytes);  // byte lane index bits
  localparam int unsigned SumW = LaneW + 2;  // lane + keep, below 2 * BeatBytes

  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_wdma_align: DataWidth must be 64 or 128");
  end
  if (EBEAT_BYTES > BeatBytes) begin : gen_bad_source
    $error("hce_wdma_align: a source beat must not be wider than a bus beat");
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: keep mask and rotate to the next free lane
  // ---------------------------------------------------------------------------------------------
  logic                 active_q;  // a command of one or more bytes is taking source beats
  logic [    LaneW-1:0] lane_q;  // next free byte lane of the bus beat being assembled
  logic                 s1_valid_q;  // a rotated source beat is in stage 1
  logic [DataWidth-1:0] s1_data_q;  // source bytes in their bus lanes
  logic [BeatBytes-1:0] s1_strb_q;  // lanes of s1_data_q that hold source bytes
  logic [    LaneW-1:0] s1_lane_q;  // lane of the beat's first byte
  logic                 s1_fills_q;  // the beat completes the bus beat being assembled
  logic                 s1_last_q;  // the command's final source beat
  logic                 s1_spill_q;  // final beat with bytes past the end of its bus beat
  logic                 s1_take;  // stage 2 takes the stage-1 beat
  logic                 s1_free;  // stage 1 can be loaded this cycle
  logic                 start;  // a command of one or more bytes begins
  logic                 take;  // a source beat is taken
  logic [BeatBytes-1:0] in_strb;  // valid bytes, zero-extended to the bus width
  logic [DataWidth-1:0] in_data;
  logic [DataWidth-1:0] rot_data;  // source bytes rotated to their lanes
  logic [BeatBytes-1:0] rot_strb;
  logic [     SumW-1:0] lane_sum;  // lane after the source beat, counted over two beats
  logic                 fills;

  assign s1_free = !s1_valid_q || s1_take;
  assign cmd_ready_o = !active_q;
  assign start = cmd_valid_i && !active_q && !cmd_zero_i;
  assign src_ready_o = active_q && s1_free;
  assign take = src_valid_i && src_ready_o;

  // Bytes past keep are cleared, so that every lane of a beat is known.
  always_comb begin : keep_mask
    in_strb = '0;
    in_data = '0;
    for (int unsigned i = 0; i < EBEAT_BYTES; i++) begin
      in_strb[i] = (EKEEP_CNT_W'(i) < src_keep_i);
      in_data[8*i+:8] = in_strb[i] ? src_data_i[8*i+:8] : 8'h00;
    end
  end

  // Lane j takes source byte (j - lane_q) mod BeatBytes; source bytes that run past the top
  // lane wrap round to the low lanes and belong to the next bus beat.
  always_comb begin : lane_rotate
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      logic [LaneW-1:0] src_byte;
      src_byte = LaneW'(j) - lane_q;
      rot_data[8*j+:8] = in_data[{src_byte, 3'b000}+:8];
      rot_strb[j] = in_strb[src_byte];
    end
  end

  assign lane_sum = SumW'(lane_q) + SumW'(src_keep_i);
  assign fills = (lane_sum >= SumW'(BeatBytes));

  // Running lane: the command's start lane, then advanced by each beat's byte count.
  always_ff @(posedge clk_i or negedge rst_ni) begin : lane_reg
    if (!rst_ni) begin
      active_q <= 1'b0;
      lane_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      lane_q   <= cmd_lane_i;
    end else if (take) begin
      active_q <= !src_last_i;
      lane_q   <= lane_sum[LaneW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : s1_valid_reg
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q <= take;
    end
  end

  // Stage-1 payload: datapath, loaded with each source beat.
  always_ff @(posedge clk_i) begin : s1_data_reg
    if (take) begin
      s1_data_q  <= rot_data;
      s1_strb_q  <= rot_strb;
      s1_lane_q  <= lane_q;
      s1_fills_q <= fills;
      s1_last_q  <= src_last_i;
      s1_spill_q <= src_last_i && fills && (lane_sum[LaneW-1:0] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: merge with the held lanes and emit bus beats
  // ---------------------------------------------------------------------------------------------
  logic                 flush_q;  // the spill of the final source beat is still held
  logic [BeatBytes-1:0] acc_strb_q;  // lanes of acc_data_q that hold command bytes
  logic [DataWidth-1:0] acc_data_q;  // bus beat being assembled
  logic [BeatBytes-1:0] cur_mask;  // lanes at and above the stage-1 lane
  logic [DataWidth-1:0] merge_data;  // held lanes, then the stage-1 lanes
  logic [BeatBytes-1:0] merge_strb;
  logic                 out_valid_q;
  logic [DataWidth-1:0] out_data_q;
  logic [BeatBytes-1:0] out_strb_q;
  logic                 out_free;  // the output register can be loaded this cycle
  logic                 out_load;
  logic                 flush_out;  // the held spill goes out this cycle

  assign out_free  = !out_valid_q || out_ready_i;
  assign s1_take   = s1_valid_q && !flush_q && out_free;
  assign flush_out = flush_q && out_free;

  // Held lanes lie below the stage-1 lane and never overlap the lanes at and above it.
  always_comb begin : lane_merge
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      cur_mask[j] = (LaneW'(j) >= s1_lane_q);
      merge_data[8*j+:8] = acc_strb_q[j] ? acc_data_q[8*j+:8] : s1_data_q[8*j+:8];
    end
    merge_strb = acc_strb_q | (s1_strb_q & cur_mask);
  end

  // A bus beat goes out when it fills, at the command's end, and for the final spill.
  assign out_load = (s1_take && (s1_fills_q || s1_last_q)) || flush_out;

  // Held lanes: the wrapped lanes after a full beat, the merged lanes after a partial one,
  // none after the command's end.
  always_ff @(posedge clk_i or negedge rst_ni) begin : acc_ctrl_reg
    if (!rst_ni) begin
      flush_q <= 1'b0;
      acc_strb_q <= '0;
    end else if (flush_out) begin
      flush_q <= 1'b0;
      acc_strb_q <= '0;
    end else if (s1_take) begin
      flush_q <= s1_spill_q;
      if (s1_fills_q) begin
        acc_strb_q <= s1_strb_q & ~cur_mask;
      end else if (s1_last_q) begin
        acc_strb_q <= '0;
      end else begin
        acc_strb_q <= merge_strb;
      end
    end
  end

  // Held data: datapath, loaded with each stage-2 beat.
  always_ff @(posedge clk_i) begin : acc_data_reg
    if (s1_take) begin
      acc_data_q <= s1_fills_q ? s1_data_q : merge_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_valid_reg
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  // Output beat: datapath, loaded with each emitted beat.
  always_ff @(posedge clk_i) begin : out_data_reg
    if (out_load) begin
      out_data_q <= flush_q ? acc_data_q : merge_data;
      out_strb_q <= flush_q ? acc_strb_q : merge_strb;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_strb_o = out_strb_q;
  assign idle_o = !active_q && !s1_valid_q && !flush_q && !out_valid_q;

endmodule

`default_nettype wire
