// Read DMA drain: per-client slot order, read-buffer read arbitration and the read pipeline.
//
// Function: each client keeps its slots in issue order (a FIFO, then a register slice whose
// output register is the client's head slot). The head slot's next item may drain once it is
// available (its beat has arrived, or it is a flush item) and the client's packer has room for
// one more output beat, counting the items already in the read pipeline. The clients with a
// drainable item share the single read port of the read buffer by round-robin, one item per
// cycle, so one client alone drains one beat per cycle.
// Stage 0 (drain grant) issues the buffer read. Stage 1 waits for it and computes the rotation:
// a per-client fill count, advanced by every item's byte count, predicts where the packer's
// fill position will be when the item reaches it. Stage 2 rotates the decoded beat so that its
// first valid byte lands at that position and derives poison (the uncorrectable-ECC flag of the
// buffer word, else the stored RRESP) with its failing address ({slot, beat} of a buffer error,
// else the slot, the AXI ID); stage 3 registers them for the packer, so the variable
// shift and the packer's byte merge sit in different cycles. A fill item (a beat of a timed-out
// burst that never arrived) reads no buffer word and is poisoned with ST_RD_TIMEOUT.
// Latency: an item granted in cycle t reaches its client's packer in cycle t + 3.
// Handshakes: none; pack_item_o is a strobe (the packer always accepts: room was checked).

`default_nettype none

module hce_rdma_drain #(
    parameter int unsigned DataWidth = 128,  // AXI data bits, 64 or 128
    parameter int unsigned NumSlots = 16,  // slots, 1..16
    parameter int unsigned NumClients = 9,  // clients, 1..9
    parameter int unsigned OutDepth = 5,  // output FIFO entries per client
    // Derived widths, not to be overridden
    localparam int unsigned BeatBytes = DataWidth / 8,
    localparam int unsigned BeatIdxW = $clog2(BeatBytes),
    localparam int unsigned KeepW = $clog2(BeatBytes + 1),
    localparam int unsigned SlotW = hce_pkg::clog2_min1(NumSlots),
    localparam int unsigned ClientW = hce_pkg::clog2_min1(NumClients),
    localparam int unsigned BeatW = 4,  // beat index within a 16-beat slot
    localparam int unsigned RamAddrW = $clog2(NumSlots * 16),
    localparam int unsigned RespW = 2,
    localparam int unsigned WordW = DataWidth + RespW,
    localparam int unsigned LevelW = $clog2(OutDepth + 1),
    localparam int unsigned InflightW = 2  // items granted, not yet at the packer: 0..3
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Issued slots, in issue order
    input wire logic push_i,  // a slot was issued
    input wire logic [ClientW-1:0] push_client_i,  // for this client
    input wire logic [SlotW-1:0] push_slot_i,  // slot number
    // Slot items (hce_rdma_slots)
    input wire logic [NumSlots-1:0] item_avail_i,  // next item can drain
    input wire logic [NumSlots-1:0] item_last_i,  // slot's last item
    input wire logic [NumSlots-1:0] item_data_i,  // 1: data; 0: flush
    input wire logic [NumSlots-1:0][BeatW-1:0] item_beat_i,  // beat index
    input wire logic [NumSlots-1:0][BeatIdxW-1:0] item_lo_i,  // first valid byte
    input wire logic [NumSlots-1:0][KeepW-1:0] item_bytes_i,  // valid bytes from lo
    input wire logic [NumSlots-1:0] item_cmd_end_i,  // last data of a command
    input wire logic [NumSlots-1:0] item_fin_i,  // last data of a job
    input wire logic [NumSlots-1:0] item_fill_i,  // data beat never received (time-out)
    output logic adv_o,  // one item drained
    output logic [SlotW-1:0] adv_slot_o,  // from this slot
    output logic adv_last_o,  // it was the slot's last
    output logic [NumClients-1:0] free_client_o,  // that slot's client
    // Read buffer read port
    output logic rbuf_rd_en_o,  // read a beat
    output logic [RamAddrW-1:0] rbuf_rd_addr_o,  // {slot, beat}
    input wire logic rbuf_rd_valid_i,  // two cycles later
    input wire logic [WordW-1:0] rbuf_rd_data_i,  // {RRESP, data}
    input wire logic rbuf_rd_uncorr_i,  // uncorrectable word
    // Packers
    input wire logic [NumClients-1:0][LevelW-1:0] pack_level_i,  // output FIFO levels
    output logic [NumClients-1:0] pack_item_o,  // item for this client
    output logic pack_data_o,  // 1: data; 0: flush
    output logic [KeepW-1:0] pack_bytes_o,  // valid bytes
    output logic pack_cmd_end_o,  // last data of a command
    output logic pack_fin_o,  // last data of a job
    output logic [DataWidth-1:0] pack_rot_o,  // rotated beat
    output logic pack_poison_o,  // beat is poisoned
    output hce_pkg::status_e pack_status_o,  // why, with poison
    output logic [hce_pkg::RD_ERR_ADDR_W-1:0] pack_err_addr_o,  // failing address, with poison
    // Status
    output logic [NumClients-1:0] drain_gnt_o,  // drain grant, one-hot
    output logic [NumClients-1:0][InflightW-1:0] inflight_o,  // items in stages 1..3
    output logic order_overflow_o,  // push to a full FIFO
    output logic busy_o  // items in the pipeline
);

  import hce_pkg::*;

  localparam int unsigned OrderDepth = (NumSlots < 2) ? 2 : NumSlots;
  localparam int unsigned RoomW = LevelW + 1;  // level plus items in flight

  // AXI4 RRESP encodings (AMBA AXI and ACE Protocol Specification, section A3.4.4).
  localparam logic [RespW-1:0] RESP_SLVERR = 2'b10;
  localparam logic [RespW-1:0] RESP_DECERR = 2'b11;

  // -----------------------------------------------------------------------------------------------
  // Per-client slot order: FIFO, then a register slice that holds the head slot in a flop, so
  // that the drain request starts from registers.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0]                order_push;
  logic [NumClients-1:0]                order_not_full;
  logic [NumClients-1:0]                order_pop;  // the head slot's last item drains
  logic [NumClients-1:0]                head_valid;  // client has an issued slot
  logic [NumClients-1:0][    SlotW-1:0] head_slot;  // its oldest slot
  logic [NumClients-1:0]                order_held;  // slots in the FIFO or the slice
  logic [NumClients-1:0][InflightW-1:0] inflight_q;  // items in stages 1..3 per client

  for (genvar c = 0; c < NumClients; c++) begin : gen_order
    logic                            fifo_valid;
    logic                            fifo_ready;
    logic [               SlotW-1:0] fifo_slot;
    logic [$clog2(OrderDepth+1)-1:0] fifo_level;

    assign order_push[c] = push_i && (push_client_i == ClientW'(unsigned'(c)));

    hce_fifo_sync #(
        .Width(SlotW),
        .Depth(OrderDepth)
    ) u_order_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(order_push[c]),
        .wr_ready_o(order_not_full[c]),
        .wr_data_i (push_slot_i),
        .rd_valid_o(fifo_valid),
        .rd_ready_i(fifo_ready),
        .rd_data_o (fifo_slot),
        .level_o   (fifo_level)
    );

    hce_reg_slice #(
        .Width(SlotW)
    ) u_head_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fifo_valid),
        .in_ready_o (fifo_ready),
        .in_data_i  (fifo_slot),
        .out_valid_o(head_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (head_slot[c])
    );

    // The slice's skid register is only ever full while its output register is.
    assign order_held[c] = (fifo_level != '0) || head_valid[c];
  end

  assign order_overflow_o = |(order_push & ~order_not_full);

  // -----------------------------------------------------------------------------------------------
  // Drain requests: the head slot's item, selected per client before the arbiter so that the
  // pop and free strobes after the grant are a one-hot AND-OR, not a second slot multiplexer.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0] head_avail;
  logic [NumClients-1:0] head_last;
  logic [NumClients-1:0] head_data;
  logic [NumClients-1:0] room;  // packer can take one more item
  logic [NumClients-1:0] drain_req;

  always_comb begin : head_items
    for (int unsigned c = 0; c < NumClients; c++) begin
      head_avail[c] = head_valid[c] && item_avail_i[head_slot[c]];
      head_last[c]  = item_last_i[head_slot[c]];
      head_data[c]  = item_data_i[head_slot[c]];
      room[c]       = (RoomW'(inflight_q[c]) + RoomW'(pack_level_i[c])) < RoomW'(OutDepth);
      drain_req[c]  = head_avail[c] && room[c];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Round-robin drain arbitration: every request is served in the cycle it is granted.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0] drain_gnt;
  logic                  drain_gnt_valid;
  logic [   ClientW-1:0] drain_gnt_idx;

  if (NumClients > 1) begin : gen_arb
    hce_arb_rr #(
        .N(NumClients)
    ) u_drain_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (drain_req),
        .ack_i      (drain_gnt_valid),
        .gnt_o      (drain_gnt),
        .gnt_idx_o  (drain_gnt_idx),
        .gnt_valid_o(drain_gnt_valid)
    );
  end else begin : gen_no_arb
    assign drain_gnt       = drain_req;
    assign drain_gnt_valid = drain_req[0];
    assign drain_gnt_idx   = '0;
  end

  assign drain_gnt_o = drain_gnt;

  // -----------------------------------------------------------------------------------------------
  // Stage 0: the granted client's head item; buffer read, slot advance, order pop.
  // -----------------------------------------------------------------------------------------------
  logic [      SlotW-1:0] gnt_slot;
  logic [      BeatW-1:0] gnt_beat;
  logic                   gnt_last;
  logic                   gnt_data;
  logic                   gnt_fill;  // a fill item: no buffer read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotW+BeatW-1:0] gnt_addr;  // {slot, beat}; with one slot its slot bit is unused
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : gnt_mux
    gnt_slot = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      gnt_slot |= drain_gnt[c] ? head_slot[c] : '0;
    end
    gnt_last = |(drain_gnt & head_last);
    gnt_data = |(drain_gnt & head_data);
    gnt_beat = item_beat_i[gnt_slot];
    gnt_fill = gnt_data && item_fill_i[gnt_slot];
  end

  always_comb begin : stage0_out
    adv_o          = drain_gnt_valid;
    adv_slot_o     = gnt_slot;
    adv_last_o     = gnt_last;
    order_pop      = drain_gnt & head_last;
    free_client_o  = order_pop;
    rbuf_rd_en_o   = gnt_data && !gnt_fill;
    gnt_addr       = {gnt_slot, gnt_beat};
    rbuf_rd_addr_o = gnt_addr[RamAddrW-1:0];
  end

  // -----------------------------------------------------------------------------------------------
  // Item description beside the buffer read
  // -----------------------------------------------------------------------------------------------
  // Item at the packer, and at stages 0 and 1 with its first byte (used for the rotation).
  typedef struct packed {
    logic [ClientW-1:0] client;
    logic               data;
    logic [KeepW-1:0]   bytes;
    logic               cmd_end;
    logic               fin;
    logic               fill;
    logic [SlotW-1:0]   slot;
    logic [BeatW-1:0]   beat;
  } pitem_t;

  typedef struct packed {
    pitem_t              pitem;
    logic [BeatIdxW-1:0] lo;
  } item_t;

  logic                  valid_s1;
  logic                  valid_s2;
  logic                  valid_s3;
  item_t                 item_s0;
  item_t                 item_s1;
  pitem_t                item_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  pitem_t                item_s3;  // its fill bit is used in stage 2 only
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [BeatIdxW-1:0] rot_amount_s1;  // byte rotation, from the fill prediction
  logic   [BeatIdxW-1:0] rot_amount_s2;

  always_comb begin : stage0_item
    item_s0.pitem.client  = drain_gnt_idx;
    item_s0.pitem.data    = gnt_data;
    item_s0.pitem.bytes   = item_bytes_i[gnt_slot];
    item_s0.pitem.cmd_end = item_cmd_end_i[gnt_slot];
    item_s0.pitem.fin     = item_fin_i[gnt_slot];
    item_s0.pitem.fill    = gnt_fill;
    item_s0.pitem.slot    = gnt_slot;
    item_s0.pitem.beat    = gnt_beat;
    item_s0.lo            = item_lo_i[gnt_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= drain_gnt_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin : item_s1_reg
    if (drain_gnt_valid) begin
      item_s1 <= item_s0;
    end
  end

  always_ff @(posedge clk_i) begin : item_s2_reg
    if (valid_s1) begin
      item_s2       <= item_s1.pitem;
      rot_amount_s2 <= rot_amount_s1;
    end
  end

  always_ff @(posedge clk_i) begin : item_s3_reg
    if (valid_s2) begin
      item_s3 <= item_s2;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stage 1: fill prediction. The packer's fill position, modulo the beat size, moves by each
  // data item's byte count and returns to 0 after a job's last data beat and after a flush item
  // (hce_rdma_pack). Items of one client reach stage 1 in the order they reach the packer, so
  // this per-client count is the fill the item will meet there.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0][BeatIdxW-1:0] fill_pred_q;
  logic [  BeatIdxW-1:0]               fill_pred_s1;  // fill the stage-1 item will meet
  logic [  BeatIdxW-1:0]               fill_next_s1;  // fill after it

  always_comb begin : fill_predict
    fill_pred_s1 = fill_pred_q[item_s1.pitem.client];
    fill_next_s1  = (item_s1.pitem.data && !item_s1.pitem.fin) ?
                    fill_pred_s1 + BeatIdxW'(item_s1.pitem.bytes) : '0;
    // Byte lo of the beat goes to byte fill, so output byte j takes input byte
    // (j + lo - fill) mod BeatBytes.
    rot_amount_s1 = item_s1.lo - fill_pred_s1;
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_fill_pred
    logic fill_pred_en;

    assign fill_pred_en = valid_s1 && (item_s1.pitem.client == ClientW'(unsigned'(c)));

    always_ff @(posedge clk_i or negedge rst_ni) begin : fill_pred_reg
      if (!rst_ni) begin
        fill_pred_q[c] <= '0;
      end else if (fill_pred_en) begin
        fill_pred_q[c] <= fill_next_s1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // In-flight items per client: +1 at the grant, -1 when the item reaches the packer.
  // -----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumClients; c++) begin : gen_inflight
    logic inc;
    logic dec;

    assign inc = drain_gnt[c];
    assign dec = valid_s3 && (item_s3.client == ClientW'(unsigned'(c)));

    always_ff @(posedge clk_i or negedge rst_ni) begin : inflight_reg
      if (!rst_ni) begin
        inflight_q[c] <= '0;
      end else if (inc != dec) begin
        inflight_q[c] <= inc ? inflight_q[c] + InflightW'(1'b1) : inflight_q[c] - InflightW'(1'b1);
      end
    end
  end

  assign inflight_o = inflight_q;

  // -----------------------------------------------------------------------------------------------
  // Stage 2: rotate the decoded beat by the registered amount; poison from ECC, then RRESP.
  // -----------------------------------------------------------------------------------------------
  logic    [    DataWidth-1:0] rot_in;
  logic    [        RespW-1:0] rot_resp;
  logic    [    DataWidth-1:0] rot_s2;
  logic                        poison_s2;
  status_e                     status_s2;
  logic    [RD_ERR_ADDR_W-1:0] err_addr_s2;

  always_comb begin : rotate
    rot_in   = rbuf_rd_data_i[DataWidth-1:0];
    rot_resp = rbuf_rd_data_i[WordW-1:DataWidth];
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      rot_s2[8*j+:8] = rot_in[8*((j+32'(rot_amount_s2))&(BeatBytes-1))+:8];
    end
  end

  // The failing address as the RAS error word gives it: {slot, beat} of an uncorrectable word,
  // else the AXI ID (the slot).
  logic [SlotW+BeatW-1:0] word_addr_s2;

  always_comb begin : poison
    word_addr_s2 = {item_s2.slot, item_s2.beat};
    err_addr_s2  = RD_ERR_ADDR_W'(item_s2.slot);
    if (rbuf_rd_uncorr_i && !item_s2.fill) begin
      err_addr_s2 = RD_ERR_ADDR_W'(word_addr_s2);
    end
    poison_s2 = 1'b0;
    status_s2 = ST_OK;
    if (item_s2.data && item_s2.fill) begin
      poison_s2 = 1'b1;
      status_s2 = ST_RD_TIMEOUT;
    end else if (item_s2.data && rbuf_rd_valid_i) begin
      if (rbuf_rd_uncorr_i) begin
        poison_s2 = 1'b1;
        status_s2 = ST_ECC_RDBUF;
      end else if (rot_resp == RESP_DECERR) begin
        poison_s2 = 1'b1;
        status_s2 = ST_RD_DECERR;
      end else if (rot_resp == RESP_SLVERR) begin
        poison_s2 = 1'b1;
        status_s2 = ST_RD_SLVERR;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stage 3: registered beat to the packers
  // -----------------------------------------------------------------------------------------------
  logic    [    DataWidth-1:0] rot_s3;
  logic                        poison_s3;
  status_e                     status_s3;
  logic    [RD_ERR_ADDR_W-1:0] err_addr_s3;

  always_ff @(posedge clk_i) begin : beat_s3_reg
    if (valid_s2) begin
      rot_s3      <= rot_s2;
      poison_s3   <= poison_s2;
      status_s3   <= status_s2;
      err_addr_s3 <= err_addr_s2;
    end
  end

  always_comb begin : pack_out
    for (int unsigned c = 0; c < NumClients; c++) begin
      pack_item_o[c] = valid_s3 && (item_s3.client == ClientW'(unsigned'(c)));
    end
    pack_data_o     = item_s3.data;
    pack_bytes_o    = item_s3.bytes;
    pack_cmd_end_o  = item_s3.cmd_end;
    pack_fin_o      = item_s3.fin;
    pack_rot_o      = rot_s3;
    pack_poison_o   = poison_s3;
    pack_status_o   = status_s3;
    pack_err_addr_o = err_addr_s3;
  end

  assign busy_o = (|order_held) || valid_s1 || valid_s2 || valid_s3;

endmodule

`default_nettype wire
