// Read DMA drain: per-client slot order, read-buffer read arbitration and the read pipeline.
//
// Function: each client keeps a FIFO of its slots in issue order. The item of the slot at the
// head of a client's FIFO may drain once it is available (its beat has arrived, or it is a flush
// item) and the client's packer has room for one more output beat, counting the items already
// in the read pipeline. The clients with a drainable item share the single read port of the read
// buffer by round-robin, one item per cycle, so one client alone drains one beat per cycle.
// Stage 0 (drain grant) issues the buffer read, stage 1 waits for it, and in stage 2 the decoded
// beat is rotated so that its first valid byte lands at the packer's fill position, and carries
// poison: the uncorrectable-ECC flag of the buffer word, else the stored RRESP.
// Latency: an item granted in cycle t reaches its client's packer in cycle t + 2.
// Handshakes: none; pack_item_o is a strobe (the packer always accepts: room was checked).

`default_nettype none

module hce_rdma_drain #(
  parameter int unsigned DataWidth      = 128,  // AXI data bits, 64 or 128
  parameter int unsigned NumSlots = 16,   // slots, 1..16
  parameter int unsigned NumClients     = 9,    // clients, 1..9
  parameter int unsigned OutDepth       = 4,    // output FIFO entries per client
  // Derived widths, not to be overridden
  localparam int unsigned BeatBytes = DataWidth / 8,
  localparam int unsigned BeatIdxW  = $clog2(BeatBytes),
  localparam int unsigned KeepW     = $clog2(BeatBytes + 1),
  localparam int unsigned SlotW     = hce_pkg::clog2_min1(NumSlots),
  localparam int unsigned ClientW   = hce_pkg::clog2_min1(NumClients),
  localparam int unsigned LenW      = 4,
  localparam int unsigned RamAddrW  = $clog2(NumSlots * 16),
  localparam int unsigned RespW     = 2,
  localparam int unsigned WordW     = DataWidth + RespW,
  localparam int unsigned LevelW    = $clog2(OutDepth + 1)
) (
  input  wire logic                                   clk_i,            // aclk
  input  wire logic                                   rst_ni,           // aclk reset, active low
  // Issued slots, in issue order
  input  wire logic                                   push_i,           // a slot was issued
  input  wire logic [ClientW-1:0]                     push_client_i,    // for this client
  input  wire logic [SlotW-1:0]                       push_slot_i,      // slot number
  // Slot items (hce_rdma_slots)
  input  wire logic [NumSlots-1:0]              item_avail_i,
  input  wire logic [NumSlots-1:0]              item_last_i,
  input  wire logic [NumSlots-1:0]              item_data_i,
  input  wire logic [NumSlots-1:0][LenW-1:0]    item_beat_i,
  input  wire logic [NumSlots-1:0][BeatIdxW-1:0] item_lo_i,
  input  wire logic [NumSlots-1:0][KeepW-1:0]   item_bytes_i,
  input  wire logic [NumSlots-1:0]              item_cmd_end_i,
  input  wire logic [NumSlots-1:0]              item_fin_i,
  output logic                                        adv_o,            // one item drained
  output logic [SlotW-1:0]                            adv_slot_o,       // from this slot
  // Read buffer read port
  output logic                                        rbuf_rd_en_o,
  output logic [RamAddrW-1:0]                         rbuf_rd_addr_o,
  input  wire logic                                   rbuf_rd_valid_i,
  input  wire logic [WordW-1:0]                       rbuf_rd_data_i,   // {RRESP, data}
  input  wire logic                                   rbuf_rd_uncorr_i,
  // Packers
  input  wire logic [NumClients-1:0][KeepW-1:0]       pack_fill_i,      // bytes held per client
  input  wire logic [NumClients-1:0][LevelW-1:0]      pack_level_i,     // output FIFO levels
  output logic [NumClients-1:0]                       pack_item_o,      // item for this client
  output logic                                        pack_data_o,      // 1: data; 0: flush
  output logic [KeepW-1:0]                            pack_bytes_o,     // valid bytes
  output logic                                        pack_cmd_end_o,   // last data of a command
  output logic                                        pack_fin_o,       // last data of a job
  output logic [DataWidth-1:0]                        pack_rot_o,       // rotated beat
  output logic                                        pack_poison_o,    // beat is poisoned
  output hce_pkg::status_e                            pack_status_o,    // why, with poison
  // Status
  output logic                                        busy_o            // items in the pipeline
);

  import hce_pkg::*;

  localparam int unsigned OrderDepth = (NumSlots < 2) ? 2 : NumSlots;
  localparam int unsigned InflightW  = 2;  // items granted, not yet at the packer: 0..2

  // AXI4 RRESP encodings (AMBA AXI and ACE Protocol Specification, section A3.4.4).
  localparam logic [RespW-1:0] RESP_SLVERR = 2'b10;
  localparam logic [RespW-1:0] RESP_DECERR = 2'b11;

  // -----------------------------------------------------------------------------------------------
  // Per-client slot order FIFOs and drain requests
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0]                 head_valid;   // client has an issued slot
  logic [NumClients-1:0][SlotW-1:0]      head_slot;    // oldest slot of the client
  logic [NumClients-1:0]                 order_pop;
  logic [NumClients-1:0]                 order_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumClients-1:0]                 order_not_full;  // slots bound the FIFO; checked
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumClients-1:0]                 room;         // packer can take one more item
  logic [NumClients-1:0]                 order_held;   // client has slots in its order FIFO
  logic [NumClients-1:0]                 drain_req;
  logic [NumClients-1:0][InflightW-1:0]  inflight_q;   // items in stages 0..2 per client

  for (genvar c = 0; c < NumClients; c++) begin : gen_order
    logic [$clog2(OrderDepth+1)-1:0] order_level;

    assign order_push[c] = push_i && (push_client_i == ClientW'(unsigned'(c)));

    hce_fifo_sync #(
      .Width (SlotW),
      .Depth (OrderDepth)
    ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .wr_valid_i (order_push[c]),
      .wr_ready_o (order_not_full[c]),
      .wr_data_i  (push_slot_i),
      .rd_valid_o (head_valid[c]),
      .rd_ready_i (order_pop[c]),
      .rd_data_o  (head_slot[c]),
      .level_o    (order_level)
    );

    assign order_held[c] = (order_level != '0);
    assign room[c] = (LevelW'(inflight_q[c]) + pack_level_i[c]) < LevelW'(OutDepth);
    assign drain_req[c] = head_valid[c] && item_avail_i[head_slot[c]] && room[c];
  end

  // -----------------------------------------------------------------------------------------------
  // Round-robin drain arbitration: every request is served in the cycle it is granted.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0] drain_gnt;
  logic                  drain_gnt_valid;
  logic [ClientW-1:0]    drain_gnt_idx;

  if (NumClients > 1) begin : gen_arb
    logic [$clog2(NumClients)-1:0] arb_idx;

    hce_arb_rr #(
      .N (NumClients)
    ) u_drain_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (drain_req),
      .ack_i       (drain_gnt_valid),
      .gnt_o       (drain_gnt),
      .gnt_idx_o   (arb_idx),
      .gnt_valid_o (drain_gnt_valid)
    );

    assign drain_gnt_idx = arb_idx;
  end else begin : gen_no_arb
    assign drain_gnt       = drain_req;
    assign drain_gnt_valid = drain_req[0];
    assign drain_gnt_idx   = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Stage 0: the granted client's head item; buffer read and slot advance.
  // -----------------------------------------------------------------------------------------------
  logic [SlotW-1:0]    gnt_slot;
  logic                gnt_data;
  logic [LenW-1:0]     gnt_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotW+LenW-1:0] gnt_addr;  // {slot, beat}; with one slot its slot bit is unused
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : gnt_mux
    gnt_slot = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      gnt_slot |= drain_gnt[c] ? head_slot[c] : '0;
    end
    gnt_data = item_data_i[gnt_slot];
    gnt_beat = item_beat_i[gnt_slot];
  end

  always_comb begin : stage0_out
    adv_o          = drain_gnt_valid;
    adv_slot_o     = gnt_slot;
    rbuf_rd_en_o   = drain_gnt_valid && gnt_data;
    gnt_addr       = {gnt_slot, gnt_beat};
    rbuf_rd_addr_o = gnt_addr[RamAddrW-1:0];
    for (int unsigned c = 0; c < NumClients; c++) begin
      order_pop[c] = drain_gnt[c] && item_last_i[gnt_slot];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stages 1 and 2: item description beside the buffer read
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [ClientW-1:0]  client;
    logic                data;
    logic [BeatIdxW-1:0] lo;
    logic [KeepW-1:0]    bytes;
    logic                cmd_end;
    logic                fin;
  } item_t;

  logic  valid_s1;
  logic  valid_s2;
  item_t item_s0;
  item_t item_s1;
  item_t item_s2;

  always_comb begin : stage0_item
    item_s0.client = drain_gnt_idx;
    item_s0.data   = gnt_data;
    item_s0.lo     = item_lo_i[gnt_slot];
    item_s0.bytes  = item_bytes_i[gnt_slot];
    item_s0.cmd_end = item_cmd_end_i[gnt_slot];
    item_s0.fin    = item_fin_i[gnt_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= drain_gnt_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin : item_s1_reg
    if (drain_gnt_valid) begin
      item_s1 <= item_s0;
    end
  end

  always_ff @(posedge clk_i) begin : item_s2_reg
    if (valid_s1) begin
      item_s2 <= item_s1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // In-flight items per client: +1 at the grant, -1 when the item reaches the packer.
  // -----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumClients; c++) begin : gen_inflight
    logic inc;
    logic dec;

    assign inc = drain_gnt[c];
    assign dec = valid_s2 && (item_s2.client == ClientW'(unsigned'(c)));

    always_ff @(posedge clk_i or negedge rst_ni) begin : inflight_reg
      if (!rst_ni) begin
        inflight_q[c] <= '0;
      end else if (inc != dec) begin
        inflight_q[c] <= inc ? inflight_q[c] + InflightW'(1'b1) : inflight_q[c] - InflightW'(1'b1);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stage 2: rotate the beat to the packer's fill position. Byte lo of the beat goes to byte
  // fill (mod BeatBytes), so output byte j takes input byte (j + lo - fill) mod BeatBytes.
  // -----------------------------------------------------------------------------------------------
  logic [BeatIdxW-1:0]  rot_fill;
  logic [BeatIdxW-1:0]  rot_amount;
  logic [DataWidth-1:0] rot_in;
  logic [RespW-1:0]     rot_resp;

  always_comb begin : rotate
    rot_fill   = pack_fill_i[item_s2.client][BeatIdxW-1:0];
    rot_amount = item_s2.lo - rot_fill;
    rot_in     = rbuf_rd_data_i[DataWidth-1:0];
    rot_resp   = rbuf_rd_data_i[WordW-1:DataWidth];
    pack_rot_o = '0;
    for (int unsigned j = 0; j < BeatBytes; j++) begin
      pack_rot_o[8*j+:8] = rot_in[8*((j + 32'(rot_amount)) & (BeatBytes - 1))+:8];
    end
  end

  always_comb begin : poison
    pack_poison_o = 1'b0;
    pack_status_o = ST_OK;
    if (item_s2.data && rbuf_rd_valid_i) begin
      if (rbuf_rd_uncorr_i) begin
        pack_poison_o = 1'b1;
        pack_status_o = ST_ECC_RDBUF;
      end else if (rot_resp == RESP_DECERR) begin
        pack_poison_o = 1'b1;
        pack_status_o = ST_RD_DECERR;
      end else if (rot_resp == RESP_SLVERR) begin
        pack_poison_o = 1'b1;
        pack_status_o = ST_RD_SLVERR;
      end
    end
  end

  always_comb begin : pack_out
    for (int unsigned c = 0; c < NumClients; c++) begin
      pack_item_o[c] = valid_s2 && (item_s2.client == ClientW'(unsigned'(c)));
    end
    pack_data_o  = item_s2.data;
    pack_bytes_o = item_s2.bytes;
    pack_cmd_end_o = item_s2.cmd_end;
    pack_fin_o   = item_s2.fin;
  end

  assign busy_o = (|order_held) || valid_s1 || valid_s2;

endmodule

`default_nettype wire
