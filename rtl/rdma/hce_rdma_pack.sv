// Read DMA packer and output FIFO, one per client.
//
// Function: packs the valid bytes of the client's beats (already rotated by the drain to the
// fill position this packer will have) into full output beats, across command boundaries, up to
// the data beat that ends a job (cmd.last). That beat closes the job (last = 1) when its bytes
// fit in one beat; otherwise the full beat goes out and the flush item that follows every job's
// end sends the rest with last = 1. A flush item after a closed job sends nothing; one that finds
// the job open (0-byte last command) sends the held bytes, possibly none, with last = 1. A full
// beat that ends a command but not the job is held, so that a following 0-byte last command marks
// it last instead of adding an empty beat. A beat is poisoned when any of its bytes is; its status
// and failing address are those of its first poisoned bytes. Each item
// gives at most one beat; the drain's room check keeps the FIFO from overflowing (overflow_o
// tells the bound checker). The merge is a per-byte 2:1 multiplexer selected by fill_q.
// Latency: an item in cycle t is at the output in cycle t + 1 (registered FIFO output).
// Handshakes: item_i is a strobe; out_valid_o/out_ready_i is valid/ready.

`default_nettype none

module hce_rdma_pack #(
    parameter  int unsigned DataWidth = 128,                    // AXI data bits, 64 or 128
    parameter  int unsigned OutDepth  = 5,                      // output FIFO entries
    // Derived widths, not to be overridden
    localparam int unsigned BeatBytes = DataWidth / 8,
    localparam int unsigned KeepW     = $clog2(BeatBytes + 1),
    localparam int unsigned LevelW    = $clog2(OutDepth + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Items from the drain
    input wire logic item_i,  // an item for this client
    input wire logic data_i,  // 1: data beat; 0: flush item
    input wire logic [KeepW-1:0] bytes_i,  // valid bytes of the data beat, 1..BeatBytes
    input wire logic cmd_end_i,  // the data beat ends a command
    input wire logic fin_i,  // the data beat ends a job
    input wire logic [DataWidth-1:0] rot_i,  // beat rotated to the fill position
    input wire logic poison_i,  // the data beat is poisoned
    input wire hce_pkg::status_e status_i,  // its status
    input wire logic [hce_pkg::RD_ERR_ADDR_W-1:0] err_addr_i,  // its failing address
    output logic [LevelW-1:0] level_o,  // output FIFO level
    // Output stream
    output logic out_valid_o,
    input wire logic out_ready_i,
    output logic [DataWidth-1:0] out_data_o,  // bytes 0..keep-1 valid
    output logic [KeepW-1:0] out_keep_o,  // byte count
    output logic out_last_o,  // last beat of a job
    output logic out_poison_o,  // bytes of a failed read
    output hce_pkg::status_e out_status_o,  // reason, with poison
    output logic [hce_pkg::RD_ERR_ADDR_W-1:0] out_err_addr_o,  // failing address, with poison
    // Status
    output logic overflow_o,  // a beat was written to a full FIFO
    output logic busy_o  // bytes held or beats queued
);

  import hce_pkg::*;

  localparam int unsigned SumW = KeepW + 1;  // fill + bytes, up to 2 * BeatBytes - 1

  typedef struct packed {
    logic [DataWidth-1:0]     data;
    logic [KeepW-1:0]         keep;
    logic                     last;
    logic                     poison;
    status_e                  status;
    logic [RD_ERR_ADDR_W-1:0] err_addr;
  } beat_t;

  // -----------------------------------------------------------------------------------------------
  // Held bytes
  // -----------------------------------------------------------------------------------------------
  logic    [    DataWidth-1:0] hold_q;  // bytes 0..fill_q-1 valid
  logic    [    DataWidth-1:0] hold_d;
  logic    [        KeepW-1:0] fill_q;
  logic    [        KeepW-1:0] fill_d;
  logic                        hold_poison_q;  // a held byte is poisoned
  logic                        hold_poison_d;
  status_e                     hold_status_q;
  status_e                     hold_status_d;
  logic    [RD_ERR_ADDR_W-1:0] hold_err_addr_q;  // failing address of the held poisoned bytes
  logic    [RD_ERR_ADDR_W-1:0] hold_err_addr_d;
  logic                        closed_q;  // the job's last beat is out; its flush item is void
  logic                        closed_d;

  // -----------------------------------------------------------------------------------------------
  // Merge: bytes below the fill position from the hold register, the rest from the new beat.
  // -----------------------------------------------------------------------------------------------
  logic    [    DataWidth-1:0] merged;
  logic    [         SumW-1:0] total;  // held plus new bytes
  logic                        full;  // at least one full beat
  logic                        over;  // more than one beat: the rest stays held
  logic                        hold_full;  // a full beat ends a command inside a job: hold it
  logic                        held_poison;  // poison of the held bytes, if any are held
  logic                        new_in_beat;  // the new beat has bytes in this output beat
  logic                        new_poison;  // poisoned bytes of the new beat in this output beat

  always_comb begin : merge
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      merged[8*j+:8] = (KeepW'(j) < fill_q) ? hold_q[8*j+:8] : rot_i[8*j+:8];
    end
    total       = SumW'(fill_q) + SumW'(bytes_i);
    full        = (total >= SumW'(BeatBytes));
    over        = (total > SumW'(BeatBytes));
    hold_full   = cmd_end_i && !fin_i && (total == SumW'(BeatBytes));
    held_poison = hold_poison_q && (fill_q != '0);
    new_in_beat = (fill_q != KeepW'(BeatBytes));
    new_poison  = poison_i && new_in_beat;
  end

  // -----------------------------------------------------------------------------------------------
  // Output beat of this item. Its status comes from the bytes that poison it, so that a beat
  // with no poisoned byte is ST_OK: a full beat held at a command end and sent at the next data
  // item holds none of that item's bytes, whatever that item's status.
  // -----------------------------------------------------------------------------------------------
  logic  emit;
  beat_t beat;

  always_comb begin : out_beat
    emit          = 1'b0;
    beat.data     = merged;
    beat.keep     = full ? KeepW'(BeatBytes) : KeepW'(total);
    beat.last     = 1'b0;
    beat.poison   = held_poison || new_poison;
    beat.status   = held_poison ? hold_status_q : new_poison ? status_i : ST_OK;
    beat.err_addr = held_poison ? hold_err_addr_q : err_addr_i;
    if (item_i && data_i) begin
      emit      = (full && !hold_full) || fin_i;
      beat.last = fin_i && !over;
    end else if (item_i) begin
      emit          = !closed_q;
      beat.data     = hold_q;
      beat.keep     = fill_q;
      beat.last     = 1'b1;
      beat.poison   = held_poison;
      beat.status   = held_poison ? hold_status_q : ST_OK;
      beat.err_addr = hold_err_addr_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Next held state
  // -----------------------------------------------------------------------------------------------
  always_comb begin : hold_next
    hold_d          = hold_q;
    fill_d          = fill_q;
    hold_poison_d   = hold_poison_q;
    hold_status_d   = hold_status_q;
    hold_err_addr_d = hold_err_addr_q;
    closed_d        = closed_q;
    if (item_i && data_i) begin
      closed_d = fin_i && !over;
      if (over) begin
        // Rotated bytes 0..total-BeatBytes-1 are the ones past the full beat.
        hold_d          = rot_i;
        fill_d          = KeepW'(total - SumW'(BeatBytes));
        hold_poison_d   = poison_i;
        hold_status_d   = status_i;
        hold_err_addr_d = err_addr_i;
      end else if ((full && !hold_full) || fin_i) begin
        fill_d        = '0;
        hold_poison_d = 1'b0;
      end else begin
        hold_d          = merged;
        fill_d          = KeepW'(total);
        hold_poison_d   = held_poison || poison_i;
        hold_status_d   = held_poison ? hold_status_q : status_i;
        hold_err_addr_d = held_poison ? hold_err_addr_q : err_addr_i;
      end
    end else if (item_i) begin
      closed_d      = 1'b0;
      fill_d        = '0;
      hold_poison_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      fill_q        <= '0;
      hold_poison_q <= 1'b0;
      closed_q      <= 1'b0;
    end else if (item_i) begin
      fill_q        <= fill_d;
      hold_poison_q <= hold_poison_d;
      closed_q      <= closed_d;
    end
  end

  always_ff @(posedge clk_i) begin : hold_reg
    if (item_i) begin
      hold_q          <= hold_d;
      hold_status_q   <= hold_status_d;
      hold_err_addr_q <= hold_err_addr_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Output FIFO
  // -----------------------------------------------------------------------------------------------
  logic  fifo_wr_ready;  // always high on a write (drain room check)
  beat_t out_beat_q;

  hce_fifo_sync #(
      .Width($bits(beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(emit),
      .wr_ready_o(fifo_wr_ready),
      .wr_data_i (beat),
      .rd_valid_o(out_valid_o),
      .rd_ready_i(out_ready_i),
      .rd_data_o (out_beat_q),
      .level_o   (level_o)
  );

  always_comb begin : out_fields
    out_data_o = out_beat_q.data;
    out_keep_o = out_beat_q.keep;
    out_last_o = out_beat_q.last;
    out_poison_o = out_beat_q.poison;
    out_status_o = out_beat_q.status;
    out_err_addr_o = out_beat_q.err_addr;
  end

  assign overflow_o = emit && !fifo_wr_ready;
  assign busy_o = (fill_q != '0) || out_valid_o || (level_o != '0);

endmodule

`default_nettype wire
