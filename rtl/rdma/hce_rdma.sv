// Read DMA: per-client byte-range reads over an AXI4 manager read channel.
//
// Function: each client's commands are split into INCR bursts of at most 16 beats that never
// cross a 4 KiB boundary (hce_rdma_split). The clients share burst issue by round-robin; a burst
// takes one 16-beat read-buffer slot (a credit; AXI ID = slot; a client holding live slots
// leaves one free for each client holding none: hce_rdma_resv) and, unless it is a 0-byte close,
// one of NumOutstanding AXI credits, returned with its RLAST (hce_rdma_slots). R beats go into
// their slot by ID, so responses of different IDs may return in any order. Each client drains
// its slots in issue order (hce_rdma_drain, which also rotates each beat) into a packer that
// merges and packs its bytes (hce_rdma_pack). SLVERR, DECERR and uncorrectable read-buffer
// words poison the beats.
// A burst whose response stops for RD_LIMIT time-out ticks times out (hce_rdma_timeout): its
// missing beats drain as beats poisoned with ST_RD_TIMEOUT; its slot, AXI ID and AXI credit stay
// quarantined, out of its client's reservation, until the late RLAST, whose beats are dropped.
// Each slot keeps its burst's job, which the RAS events name (hce_rdma_jobs); poisoned beats carry
// their address. The buffer has BufBytes / (16 * DataWidth / 8) slots.
// Latency (aligned data): a command accepted in cycle t gives ARVALID in t + 2; an R beat
// accepted in cycle u is at out_valid_o in u + 6 (unaligned data with more bytes to come: u + 7).
// Handshakes: valid/ready on commands, output streams and both AXI channels; ARVALID and the
// AR payload come from a register slice; RREADY is high out of reset (slots reserve room).

`default_nettype none

module hce_rdma #(
    parameter int unsigned DataWidth = 128,  // AXI data bits, 64 or 128
    parameter int unsigned NumOutstanding = 16,  // bursts in flight, 1..16
    parameter int unsigned BufBytes = 4096,  // read buffer; 16 beats per outstanding burst
    parameter int unsigned NumClients = 9,  // 1 + 2 * cores
    parameter logic [2:0] ArProt = 3'b010,  // ARPROT of every burst
    // Derived widths, not to be overridden
    localparam int unsigned KeepW = $clog2(DataWidth / 8 + 1),
    localparam int unsigned CodeW = DataWidth + 2 + hce_pkg::secded_check_bits(DataWidth + 2)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Commands, one port per client (cmd_i.client is ignored: the port decides)
    input wire logic [NumClients-1:0] cmd_valid_i,
    output logic [NumClients-1:0] cmd_ready_o,
    input wire hce_pkg::rd_cmd_t [NumClients-1:0] cmd_i,
    // Output streams, one per client, packed, in command order
    output logic [NumClients-1:0] out_valid_o,
    input wire logic [NumClients-1:0] out_ready_i,
    output logic [NumClients-1:0][DataWidth-1:0] out_data_o,  // bytes 0..keep-1 valid
    output logic [NumClients-1:0][KeepW-1:0] out_keep_o,  // byte count
    output logic [NumClients-1:0] out_last_o,  // last beat of a job
    output logic [NumClients-1:0] out_poison_o,  // bytes of a failed read
    output hce_pkg::status_e [NumClients-1:0] out_status_o,  // why poisoned, else ST_OK
    output logic [NumClients-1:0][hce_pkg::RD_ERR_ADDR_W-1:0] out_err_addr_o,  // its address
    // AXI4 read address channel
    output logic [hce_pkg::AXI_ID_W-1:0] m_axi_arid_o,
    output logic [hce_pkg::ADDR_W-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic m_axi_arlock_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic [3:0] m_axi_arqos_o,
    output logic [3:0] m_axi_arregion_o,
    output logic m_axi_arvalid_o,
    input wire logic m_axi_arready_i,
    // AXI4 read data channel
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_rid_i,
    input wire logic [DataWidth-1:0] m_axi_rdata_i,
    input wire logic [1:0] m_axi_rresp_i,
    input wire logic m_axi_rlast_i,
    input wire logic m_axi_rvalid_i,
    output logic m_axi_rready_o,
    // RAS: read buffer SECDED injection, read buffer and AXI response error events
    input wire logic ras_inj_wr_i,  // mask the next R beat written
    input wire logic [CodeW-1:0] ras_inj_wmask_i,
    input wire logic ras_inj_rd_i,  // mask the next beat drained
    input wire logic [CodeW-1:0] ras_inj_rmask_i,
    output logic ras_inj_done_o,  // pulse: the injection was applied
    output logic ras_buf_valid_o,  // pulse: read buffer corrected or uncorrectable
    output hce_pkg::ras_event_t ras_buf_ev_o,
    output logic ras_axi_valid_o,  // pulse: a burst ended with SLVERR or DECERR
    output hce_pkg::ras_event_t ras_axi_ev_o,
    // RAS: response time-outs (tick and RD_LIMIT in; quarantine, no-room and time-out events
    // out)
    input wire logic ras_to_tick_i,
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_rd_limit_i,
    output logic [$clog2(BufBytes/(16*DataWidth/8)+1)-1:0] ras_rd_quar_o,  // slots quarantined
    output logic ras_stuck_o,  // pulse: a time-out found no quarantine room
    output logic ras_to_valid_o,  // pulse: a burst timed out
    output hce_pkg::ras_event_t ras_to_ev_o,
    // Status
    output logic idle_o  // nothing held or in flight
);

  import hce_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BeatIdxW = $clog2(BeatBytes);
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned LenW = $clog2(BurstBeats);
  localparam int unsigned SlotBytes = BurstBeats * BeatBytes;
  localparam int unsigned NumSlots = BufBytes / SlotBytes;
  localparam int unsigned SlotW = clog2_min1(NumSlots);
  localparam int unsigned ClientW = clog2_min1(NumClients);
  localparam int unsigned RamDepth = NumSlots * BurstBeats;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned RespW = 2;
  localparam int unsigned WordW = DataWidth + RespW;
  // Output FIFO entries per client: an item counts against the room check from its grant until
  // its beat leaves the FIFO, at least DrainLoop cycles (3 in the drain, 1 in the FIFO), so
  // DrainLoop + 1 entries keep one beat per cycle flowing for good and N entries let N items
  // go back to back, then 4 of every 5 cycles. A 64-byte transfer (a descriptor, a 64-byte
  // job) must drain at one beat per cycle for the specification's 64-byte latency, which it
  // does with as many entries as it has beats: 4 on the 128-bit bus, 5 (the cap) on the 64-bit
  // bus. No client needs more than 4 beats in 5 cycles for bandwidth (read DMA document,
  // "Sizing").
  localparam int unsigned DrainLoop = 4;
  // Command FIFO entries per client (hce_rdma_split). A core lane client takes every command of
  // its dispatcher's two jobs (4). The descriptor fetch's commands wait only for AXI credits:
  // each holds at least one burst and at most NumOutstanding bursts are in flight, so more
  // than NumOutstanding queued commands only wait a round trip, behind the queue manager's own
  // command register: NumOutstanding entries, 2 to 4 (read DMA document, "Sizing").
  localparam int unsigned LaneCmdDepth = 4;
  localparam int unsigned DescCmdDepth = (NumOutstanding < 2) ? 2 :
                                         (NumOutstanding > 4) ? 4 : NumOutstanding;
  localparam int unsigned ShortBeats = 64 / BeatBytes;  // beats of a 64-byte transfer
  localparam int unsigned OutDepth = (ShortBeats < DrainLoop + 1) ? ShortBeats : DrainLoop + 1;
  localparam int unsigned LevelW = $clog2(OutDepth + 1);
  localparam int unsigned InflightW = 2;

  // AXI4 encodings (AMBA AXI and ACE Protocol Specification, sections A3.4.1 and A4.4).
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0010;
  localparam logic [3:0] QOS_NONE = 4'b0000;  // no QoS identifier
  localparam logic [3:0] REGION_NONE = 4'b0000;  // no region identifier

  // -----------------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------------
  if (DataWidth != 64 && DataWidth != 128) begin : gen_chk_data_width
    $error("hce_rdma: DataWidth must be 64 or 128, got %0d", DataWidth);
  end
  if (NumOutstanding < 1 || NumOutstanding > 16) begin : gen_chk_outstanding
    $error("hce_rdma: NumOutstanding must be 1..16 (AXI IDs 0..15), got %0d", NumOutstanding);
  end
  if (BufBytes % SlotBytes != 0 || NumSlots < NumOutstanding || NumSlots > 16)
  begin : gen_chk_buf_bytes
    $error(
        {
          "hce_rdma: BufBytes must be a multiple of 16 * DataWidth / 8 = %0d bytes, from ",
          "NumOutstanding * %0d = %0d to 16 * %0d = %0d; got %0d"
        },
        SlotBytes,
        SlotBytes,
        NumOutstanding * SlotBytes,
        SlotBytes,
        16 * SlotBytes,
        BufBytes
    );
  end
  if (NumClients < 1 || NumClients > 9) begin : gen_chk_clients
    $error("hce_rdma: NumClients must be 1..9 (1 + 2 * cores), got %0d", NumClients);
  end
  if (NumSlots < NumClients) begin : gen_chk_slots_clients
    $error(
        {
          "hce_rdma: BufBytes = %0d gives %0d slots; the slot reservation needs one per ",
          "client, NumClients = %0d"
        },
        BufBytes,
        NumSlots,
        NumClients
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Command splitters, one per client
  // -----------------------------------------------------------------------------------------------
  logic    [NumClients-1:0]               split_iss_valid;
  logic    [NumClients-1:0]               iss_split_ready;
  logic    [NumClients-1:0][  ADDR_W-1:0] split_iss_addr;
  logic    [NumClients-1:0][    LenW-1:0] split_iss_len;
  logic    [NumClients-1:0][BeatIdxW-1:0] split_iss_first;
  logic    [NumClients-1:0][   KeepW-1:0] split_iss_end;
  logic    [NumClients-1:0]               split_iss_data;
  logic    [NumClients-1:0]               split_iss_cmd_end;
  logic    [NumClients-1:0]               split_iss_close;
  logic    [NumClients-1:0]               split_iss_job_valid;
  job_id_t [NumClients-1:0]               split_iss_job;
  logic    [NumClients-1:0]               split_busy;

  for (genvar c = 0; c < NumClients; c++) begin : gen_split
    hce_rdma_split #(
        .DataWidth (DataWidth),
        .BurstBeats(BurstBeats),
        .CmdDepth  ((c == RD_CLIENT_DESC) ? DescCmdDepth : LaneCmdDepth),
        .DescIndex (c == RD_CLIENT_DESC)
    ) u_split (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cmd_valid_i      (cmd_valid_i[c]),
        .cmd_ready_o      (cmd_ready_o[c]),
        .cmd_i            (cmd_i[c]),
        .burst_valid_o    (split_iss_valid[c]),
        .burst_ready_i    (iss_split_ready[c]),
        .burst_addr_o     (split_iss_addr[c]),
        .burst_len_o      (split_iss_len[c]),
        .burst_first_o    (split_iss_first[c]),
        .burst_end_o      (split_iss_end[c]),
        .burst_data_o     (split_iss_data[c]),
        .burst_cmd_end_o  (split_iss_cmd_end[c]),
        .burst_close_o    (split_iss_close[c]),
        .burst_job_valid_o(split_iss_job_valid[c]),
        .burst_job_o      (split_iss_job[c]),
        .busy_o           (split_busy[c])
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Burst issue: round-robin between clients with a burst request, while the client may take a
  // slot and, for an AXI burst, an AXI credit is free and the AR slice has room. One burst per
  // cycle; the requests and their payloads come from the splitters' request slices, the other
  // request terms from registers, so the burst arithmetic is not on this path.
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LenW-1:0]     len;
  } ar_t;

  logic                  slots_iss_avail;  // a slot credit is free
  logic                  axi_iss_avail;  // an AXI outstanding credit is free
  logic [     SlotW-1:0] slots_iss_slot;  // the slot a burst issued now takes
  logic                  ar_iss_ready;  // AR slice has room
  logic [NumClients-1:0] resv_iss_ok;  // the client may take a slot (reservation)
  logic [NumClients-1:0] iss_req;
  logic [NumClients-1:0] iss_gnt;
  logic                  iss_gnt_valid;
  logic [   ClientW-1:0] iss_gnt_idx;

  always_comb begin : iss_request
    for (int unsigned c = 0; c < NumClients; c++) begin
      iss_req[c] = split_iss_valid[c] && resv_iss_ok[c] &&
                   ((ar_iss_ready && axi_iss_avail) || !split_iss_data[c]);
    end
  end

  if (NumClients > 1) begin : gen_iss_arb
    hce_arb_rr #(
        .N(NumClients)
    ) u_iss_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (iss_req),
        .ack_i      (iss_gnt_valid),
        .gnt_o      (iss_gnt),
        .gnt_idx_o  (iss_gnt_idx),
        .gnt_valid_o(iss_gnt_valid)
    );
  end else begin : gen_iss_no_arb
    assign iss_gnt       = iss_req;
    assign iss_gnt_valid = iss_req[0];
    assign iss_gnt_idx   = '0;
  end

  // Granted burst (AND-OR multiplexer on the one-hot grant).
  logic    [  ADDR_W-1:0] iss_addr;
  logic    [    LenW-1:0] iss_len;
  logic    [BeatIdxW-1:0] iss_first;
  logic    [   KeepW-1:0] iss_end;
  logic                   iss_data;
  logic                   iss_cmd_end;
  logic                   iss_close;
  logic                   iss_job_valid;
  job_id_t                iss_job;
  logic                   iss_ar_valid;
  ar_t                    iss_ar;

  always_comb begin : iss_mux
    iss_addr  = '0;
    iss_len   = '0;
    iss_first = '0;
    iss_end   = '0;
    iss_job   = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      iss_addr |= iss_gnt[c] ? split_iss_addr[c] : '0;
      iss_len |= iss_gnt[c] ? split_iss_len[c] : '0;
      iss_first |= iss_gnt[c] ? split_iss_first[c] : '0;
      iss_end |= iss_gnt[c] ? split_iss_end[c] : '0;
      iss_job = job_id_t'(iss_job | (iss_gnt[c] ? split_iss_job[c] : job_id_t'('0)));
    end
    iss_job_valid = |(iss_gnt & split_iss_job_valid);
    iss_data    = |(iss_gnt & split_iss_data);
    iss_cmd_end = |(iss_gnt & split_iss_cmd_end);
    iss_close   = |(iss_gnt & split_iss_close);
  end

  always_comb begin : iss_ar_build
    iss_split_ready = iss_gnt;
    iss_ar_valid    = iss_data;
    iss_ar.id       = AXI_ID_W'(slots_iss_slot);
    iss_ar.addr     = iss_addr;
    iss_ar.len      = iss_len;
  end

  // -----------------------------------------------------------------------------------------------
  // Slot reservation (hce_rdma_resv): a client holding no live slot may take a slot whenever one
  // is free, a client holding live slots only while more slots are free than clients hold none.
  // The drain's end of a slot and the slot table's free come from registers, so no path runs from
  // the drain arbiter through the issue grant into the counts in one cycle.
  // -----------------------------------------------------------------------------------------------
  logic [NumClients-1:0] drain_free_client;  // the drain ended a slot of the client
  logic                  slots_free;  // a slot's credit returns (freed last cycle)

  hce_rdma_resv #(
      .NumSlots  (NumSlots),
      .NumClients(NumClients)
  ) u_resv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_avail_i(slots_iss_avail),
      .slot_free_i (slots_free),
      .iss_gnt_i   (iss_gnt),
      .iss_ok_o    (resv_iss_ok),
      .end_client_i(drain_free_client)
  );

  // -----------------------------------------------------------------------------------------------
  // AR channel register slice
  // -----------------------------------------------------------------------------------------------
  ar_t ar_q;

  hce_reg_slice #(
      .Width($bits(ar_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_ar_valid),
      .in_ready_o (ar_iss_ready),
      .in_data_i  (iss_ar),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_q)
  );

  always_comb begin : ar_out
    m_axi_arid_o     = ar_q.id;
    m_axi_araddr_o   = ar_q.addr;
    m_axi_arlen_o    = 8'(ar_q.len);
    m_axi_arsize_o   = 3'(BeatIdxW);
    m_axi_arburst_o  = BURST_INCR;
    m_axi_arlock_o   = 1'b0;
    m_axi_arcache_o  = CACHE_MODIFIABLE;
    m_axi_arprot_o   = ArProt;
    m_axi_arqos_o    = QOS_NONE;
    m_axi_arregion_o = REGION_NONE;
  end

  // -----------------------------------------------------------------------------------------------
  // R channel input register. RREADY is high out of reset: every burst in flight owns a slot
  // of 16 beats, so the buffer always has room for an R beat.
  // -----------------------------------------------------------------------------------------------
  logic                 rready_q;
  logic                 r_valid_s1;
  logic [ AXI_ID_W-1:0] r_id_s1;
  logic [DataWidth-1:0] r_data_s1;
  logic [    RespW-1:0] r_resp_s1;
  logic                 r_last_s1;
  logic                 r_accept;

  assign r_accept = m_axi_rvalid_i && rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : r_ctrl_reg
    if (!rst_ni) begin
      rready_q   <= 1'b0;
      r_valid_s1 <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      r_valid_s1 <= r_accept;
    end
  end

  always_ff @(posedge clk_i) begin : r_data_reg
    if (r_accept) begin
      r_id_s1   <= m_axi_rid_i;
      r_data_s1 <= m_axi_rdata_i;
      r_resp_s1 <= m_axi_rresp_i;
      r_last_s1 <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  // -----------------------------------------------------------------------------------------------
  // AXI outstanding credits: one per AR issued, returned with the burst's RLAST
  // -----------------------------------------------------------------------------------------------
  logic                                axi_rlast_give;
  logic [$clog2(NumOutstanding+1)-1:0] axi_credit_count;

  assign axi_rlast_give = r_valid_s1 && r_last_s1;

  hce_credit_cnt #(
      .MaxCredits(NumOutstanding)
  ) u_axi_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (iss_ar_valid),
      .give_i (axi_rlast_give),
      .avail_o(axi_iss_avail),
      .count_o(axi_credit_count)
  );

  // -----------------------------------------------------------------------------------------------
  // Slot table
  // -----------------------------------------------------------------------------------------------
  logic slots_wr_en;
  logic [RamAddrW-1:0] slots_wr_addr;
  logic [NumSlots-1:0] slot_item_avail;
  logic [NumSlots-1:0] slot_item_last;
  logic [NumSlots-1:0] slot_item_data;
  logic [NumSlots-1:0][LenW-1:0] slot_item_beat;
  logic [NumSlots-1:0][BeatIdxW-1:0] slot_item_lo;
  logic [NumSlots-1:0][KeepW-1:0] slot_item_bytes;
  logic [NumSlots-1:0] slot_item_cmd_end;
  logic [NumSlots-1:0] slot_item_fin;
  logic drain_slots_adv;
  logic [SlotW-1:0] drain_slots_adv_slot;
  logic drain_slots_adv_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSlots-1:0] slot_busy;  // checked against the credits (bound checker)
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(NumSlots+1)-1:0] slot_credit_count;
  logic [NumSlots-1:0] to_slot_tout;  // pulse: the slot's burst timed out
  logic [NumSlots-1:0] to_slot_quar;  // the slot is quarantined
  logic [NumSlots-1:0] slot_item_fill;
  logic [NumSlots-1:0][$clog2(BurstBeats+1)-1:0] slot_rcv;  // beats received per slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSlots-1:0] slot_quar_wait;  // drained, out of the pool until its late RLAST (checker)
  /* verilator lint_on UNUSEDSIGNAL */

  hce_rdma_slots #(
      .DataWidth(DataWidth),
      .NumSlots (NumSlots)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .credit_avail_o (slots_iss_avail),
      .credit_count_o (slot_credit_count),
      .alloc_slot_o   (slots_iss_slot),
      .alloc_i        (iss_gnt_valid),
      .alloc_len_i    (iss_len),
      .alloc_first_i  (iss_first),
      .alloc_end_i    (iss_end),
      .alloc_data_i   (iss_data),
      .alloc_cmd_end_i(iss_cmd_end),
      .alloc_close_i  (iss_close),
      .rbeat_i        (r_valid_s1),
      .rbeat_id_i     (r_id_s1),
      .rbuf_wr_en_o   (slots_wr_en),
      .rbuf_wr_addr_o (slots_wr_addr),
      .item_avail_o   (slot_item_avail),
      .item_last_o    (slot_item_last),
      .item_data_o    (slot_item_data),
      .item_beat_o    (slot_item_beat),
      .item_lo_o      (slot_item_lo),
      .item_bytes_o   (slot_item_bytes),
      .item_cmd_end_o (slot_item_cmd_end),
      .item_fin_o     (slot_item_fin),
      .adv_i          (drain_slots_adv),
      .adv_slot_i     (drain_slots_adv_slot),
      .adv_last_i     (drain_slots_adv_last),
      .tout_i         (to_slot_tout),
      .quar_i         (to_slot_quar),
      .item_fill_o    (slot_item_fill),
      .free_o         (slots_free),
      .slot_busy_o    (slot_busy),
      .quar_wait_o    (slot_quar_wait),
      .rcv_o          (slot_rcv)
  );

  // -----------------------------------------------------------------------------------------------
  // Read buffer: NumSlots x 16 beats of {RRESP, data}, SECDED, read latency 2
  // -----------------------------------------------------------------------------------------------
  logic                drain_rbuf_rd_en;
  logic [RamAddrW-1:0] drain_rbuf_rd_addr;
  logic                rbuf_rd_valid;
  logic [   WordW-1:0] rbuf_rd_data;
  logic                rbuf_rd_corr;
  logic                rbuf_rd_uncorr;
  logic [RamAddrW-1:0] rbuf_err_addr;  // {slot, beat} of the beat read
  logic                rbuf_inj_wr_done;
  logic                rbuf_inj_rd_done;

  hce_secded_ram #(
      .Depth    (RamDepth),
      .DataWidth(WordW),
      .TwoPort  (1)
  ) u_rbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (slots_wr_en),
      .wr_addr_i  (slots_wr_addr),
      .wr_data_i  ({r_resp_s1, r_data_s1}),
      .rd_en_i    (drain_rbuf_rd_en),
      .rd_addr_i  (drain_rbuf_rd_addr),
      .rd_valid_o (rbuf_rd_valid),
      .rd_data_o  (rbuf_rd_data),
      .rd_corr_o  (rbuf_rd_corr),
      .rd_uncorr_o(rbuf_rd_uncorr),
      .err_addr_o (rbuf_err_addr),
      .inj_wr_i   (ras_inj_wr_i),
      .inj_wmask_i(ras_inj_wmask_i),
      .inj_rd_i   (ras_inj_rd_i),
      .inj_rmask_i(ras_inj_rmask_i),
      .inj_wdone_o(rbuf_inj_wr_done),
      .inj_rdone_o(rbuf_inj_rd_done)
  );

  assign ras_inj_done_o = rbuf_inj_wr_done || rbuf_inj_rd_done;

  // -----------------------------------------------------------------------------------------------
  // Drain and packers
  // -----------------------------------------------------------------------------------------------
  logic    [   NumClients-1:0][   LevelW-1:0] pack_drain_level;
  logic    [   NumClients-1:0]                drain_pack_item;
  logic                                       drain_pack_data;
  logic    [        KeepW-1:0]                drain_pack_bytes;
  logic                                       drain_pack_cmd_end;
  logic                                       drain_pack_fin;
  logic    [    DataWidth-1:0]                drain_pack_rot;
  logic                                       drain_pack_poison;
  status_e                                    drain_pack_status;
  logic    [RD_ERR_ADDR_W-1:0]                drain_pack_err_addr;
  logic                                       drain_busy;
  logic    [   NumClients-1:0]                pack_busy;
  // Status for the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [   NumClients-1:0]                drain_gnt;  // drain grant, one-hot or zero
  logic    [   NumClients-1:0][InflightW-1:0] drain_inflight;  // items granted, not at the packer
  logic                                       drain_order_overflow;
  logic    [   NumClients-1:0]                pack_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  hce_rdma_drain #(
      .DataWidth (DataWidth),
      .NumSlots  (NumSlots),
      .NumClients(NumClients),
      .OutDepth  (OutDepth)
  ) u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (iss_gnt_valid),
      .push_client_i   (iss_gnt_idx),
      .push_slot_i     (slots_iss_slot),
      .item_avail_i    (slot_item_avail),
      .item_last_i     (slot_item_last),
      .item_data_i     (slot_item_data),
      .item_beat_i     (slot_item_beat),
      .item_lo_i       (slot_item_lo),
      .item_bytes_i    (slot_item_bytes),
      .item_cmd_end_i  (slot_item_cmd_end),
      .item_fin_i      (slot_item_fin),
      .item_fill_i     (slot_item_fill),
      .adv_o           (drain_slots_adv),
      .adv_slot_o      (drain_slots_adv_slot),
      .adv_last_o      (drain_slots_adv_last),
      .free_client_o   (drain_free_client),
      .rbuf_rd_en_o    (drain_rbuf_rd_en),
      .rbuf_rd_addr_o  (drain_rbuf_rd_addr),
      .rbuf_rd_valid_i (rbuf_rd_valid),
      .rbuf_rd_data_i  (rbuf_rd_data),
      .rbuf_rd_uncorr_i(rbuf_rd_uncorr),
      .pack_level_i    (pack_drain_level),
      .pack_item_o     (drain_pack_item),
      .pack_data_o     (drain_pack_data),
      .pack_bytes_o    (drain_pack_bytes),
      .pack_cmd_end_o  (drain_pack_cmd_end),
      .pack_fin_o      (drain_pack_fin),
      .pack_rot_o      (drain_pack_rot),
      .pack_poison_o   (drain_pack_poison),
      .pack_status_o   (drain_pack_status),
      .pack_err_addr_o (drain_pack_err_addr),
      .drain_gnt_o     (drain_gnt),
      .inflight_o      (drain_inflight),
      .order_overflow_o(drain_order_overflow),
      .busy_o          (drain_busy)
  );

  for (genvar c = 0; c < NumClients; c++) begin : gen_pack
    hce_rdma_pack #(
        .DataWidth(DataWidth),
        .OutDepth (OutDepth)
    ) u_pack (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .item_i        (drain_pack_item[c]),
        .data_i        (drain_pack_data),
        .bytes_i       (drain_pack_bytes),
        .cmd_end_i     (drain_pack_cmd_end),
        .fin_i         (drain_pack_fin),
        .rot_i         (drain_pack_rot),
        .poison_i      (drain_pack_poison),
        .status_i      (drain_pack_status),
        .err_addr_i    (drain_pack_err_addr),
        .level_o       (pack_drain_level[c]),
        .out_valid_o   (out_valid_o[c]),
        .out_ready_i   (out_ready_i[c]),
        .out_data_o    (out_data_o[c]),
        .out_keep_o    (out_keep_o[c]),
        .out_last_o    (out_last_o[c]),
        .out_poison_o  (out_poison_o[c]),
        .out_status_o  (out_status_o[c]),
        .out_err_addr_o(out_err_addr_o[c]),
        .overflow_o    (pack_overflow[c]),
        .busy_o        (pack_busy[c])
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Slot jobs and RAS events (hce_rdma_jobs, registered): read buffer corrected or uncorrectable
  // words, bursts that ended with an error response, and the job of a time-out event. Each names
  // the job of the slot's burst, kept per slot from the issue.
  // -----------------------------------------------------------------------------------------------
  logic       [NumSlots-1:0] jobs_to_desc;  // the slot's burst is a descriptor fetch
  ras_event_t                to_ev;  // the time-out's event, without its job

  hce_rdma_jobs #(
      .DataWidth (DataWidth),
      .NumSlots  (NumSlots),
      .NumClients(NumClients)
  ) u_jobs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .iss_valid_i    (iss_gnt_valid),
      .iss_slot_i     (slots_iss_slot),
      .iss_client_i   (iss_gnt_idx),
      .iss_job_valid_i(iss_job_valid),
      .iss_job_i      (iss_job),
      .r_valid_i      (r_valid_s1),
      .r_id_i         (r_id_s1),
      .r_resp_i       (r_resp_s1),
      .r_last_i       (r_last_s1),
      .rcv_i          (slot_rcv),
      .tout_i         (to_slot_tout),
      .quar_i         (to_slot_quar),
      .desc_o         (jobs_to_desc),
      .rd_en_i        (drain_rbuf_rd_en),
      .rd_addr_i      (drain_rbuf_rd_addr),
      .rbuf_valid_i   (rbuf_rd_valid),
      .rbuf_corr_i    (rbuf_rd_corr),
      .rbuf_uncorr_i  (rbuf_rd_uncorr),
      .rbuf_err_addr_i(rbuf_err_addr),
      .buf_valid_o    (ras_buf_valid_o),
      .buf_ev_o       (ras_buf_ev_o),
      .axi_valid_o    (ras_axi_valid_o),
      .axi_ev_o       (ras_axi_ev_o),
      .to_ev_i        (to_ev),
      .to_ev_o        (ras_to_ev_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Response time-outs. A slot's counter runs from its AR handshake and restarts at each of its R
  // beats (registered R stage); the slot's client names the event's source.
  // -----------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] to_ar;
  logic [NumSlots-1:0] to_rbeat;
  logic [NumSlots-1:0] to_rlast;

  always_comb begin : to_slot_events
    for (int unsigned k = 0; k < NumSlots; k++) begin
      to_ar[k]    = m_axi_arvalid_o && m_axi_arready_i && (ar_q.id == AXI_ID_W'(k));
      to_rbeat[k] = r_valid_s1 && (r_id_s1 == AXI_ID_W'(k));
      to_rlast[k] = to_rbeat[k] && r_last_s1;
    end
  end

  hce_rdma_timeout #(
      .NumSlots      (NumSlots),
      .NumClients    (NumClients),
      .NumOutstanding(NumOutstanding)
  ) u_timeout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_i      (ras_to_tick_i),
      .limit_i     (ras_rd_limit_i),
      .ar_i        (to_ar),
      .desc_i      (jobs_to_desc),
      .rbeat_i     (to_rbeat),
      .rlast_i     (to_rlast),
      .tout_o      (to_slot_tout),
      .quar_o      (to_slot_quar),
      .quar_count_o(ras_rd_quar_o),
      .stuck_o     (ras_stuck_o),
      .ev_valid_o  (ras_to_valid_o),
      .ev_o        (to_ev)
  );

  // Idle: no command held, every slot and AXI credit returned, nothing in the read pipeline,
  // no byte held or queued in a packer.
  assign idle_o = !(|split_busy) && (slot_credit_count == ($clog2(
      NumSlots + 1
  ))'(NumSlots)) && (axi_credit_count == ($clog2(
      NumOutstanding + 1
  ))'(NumOutstanding)) && !drain_busy && !(|pack_busy) && !r_valid_s1;

endmodule

`default_nettype wire
