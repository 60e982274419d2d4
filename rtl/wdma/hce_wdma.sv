// Write DMA: AXI4 write manager for the completion writer and the cores' output streams.
//
// Function: each source (hce_wdma_src) cuts its commands into bursts of at most 16 beats on
// 16-beat address boundaries (so none crosses 4 KiB), realigns its packed 64-bit byte stream
// onto the DataWidth bus with WSTRB, and buffers each burst's beats in SECDED RAM. A buffered
// burst competes for the bus in round-robin order (hce_arb_rr, one grant per burst); the grant
// takes a free slot (write ID 0x20 + slot, at most NumOutstanding in flight), issues AW, and
// queues the burst for the W channel, which sends whole bursts in AW order without waiting for
// their AW handshake (W leads AW by at most two bursts). hce_wdma_resp retires bursts per
// source in command order after their B response and reports one done per command with its
// first error (ST_WR_SLVERR, ST_WR_DECERR, ST_ECC_WRBUF). A beat with an uncorrectable buffer
// error is sent with WSTRB = 0. Zero-byte commands finish in order with no AXI traffic.
// Latency: AWVALID 4 cycles after the handshake of the source beat that completes a burst (3
// for source 0, whose beats are packed, not realigned) and 1 after the grant; the first WVALID
// 2 after the grant whatever AWREADY does (W queue, W register), 3 when the burst's last beat
// was written just before the grant (the source prefetches its beats ahead of the grant);
// done 1 cycle after the B handshake of the command's last burst. Throughput: one W beat per
// cycle.
// Handshakes: cmd, src, done and all AXI channels are valid/ready; AW and W come from
// registers (hce_reg_slice); B is always taken.

`default_nettype none

module hce_wdma #(
    parameter int unsigned DataWidth = 128,  // AXI data bits, 64 or 128
    parameter int unsigned NumOutstanding = 8,  // bursts in flight, 1..8
    parameter int unsigned NumSources = 5,  // 1 + cores
    parameter logic [2:0] AxProt = 3'b010,  // AWPROT: non-secure data access
    // Derived: burst buffer codeword bits (data and strobes, then the check bits)
    localparam int unsigned BufCodeW = DataWidth + DataWidth / 8 + hce_pkg::secded_check_bits(
        DataWidth + DataWidth / 8
    )
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // active low
    // Write commands, one port per source (cmd_i.source is ignored: the port decides)
    input wire logic [NumSources-1:0] cmd_valid_i,  // command present
    output logic [NumSources-1:0] cmd_ready_o,  // command taken
    input hce_pkg::wr_cmd_t [NumSources-1:0] cmd_i,  // addr, len
    // Source data: packed byte stream, exactly cmd.len bytes per command
    input wire logic [NumSources-1:0] src_valid_i,  // beat present
    output logic [NumSources-1:0] src_ready_o,  // beat taken
    input wire logic [NumSources-1:0][hce_pkg::EBEAT_W-1:0] src_data_i,  // byte 0 low
    input wire logic [NumSources-1:0][hce_pkg::EKEEP_CNT_W-1:0] src_keep_i,  // byte count
    input wire logic [NumSources-1:0] src_last_i,  // command's end
    // Done, one per command, in command order per source, after every BRESP of the command
    output logic [NumSources-1:0] done_valid_o,  // done present
    input wire logic [NumSources-1:0] done_ready_i,  // done taken
    output hce_pkg::wr_done_t [NumSources-1:0] done_o,  // source, status
    // AXI4 write address channel
    output logic [hce_pkg::AXI_ID_W-1:0] m_axi_awid_o,  // 0x20 + slot
    output logic [hce_pkg::ADDR_W-1:0] m_axi_awaddr_o,  // beat aligned
    output logic [7:0] m_axi_awlen_o,  // beats - 1
    output logic [2:0] m_axi_awsize_o,  // full width
    output logic [1:0] m_axi_awburst_o,  // INCR
    output logic m_axi_awlock_o,  // normal
    output logic [3:0] m_axi_awcache_o,  // modifiable
    output logic [2:0] m_axi_awprot_o,  // AxProt
    output logic [3:0] m_axi_awqos_o,  // 0
    output logic [3:0] m_axi_awregion_o,  // 0
    output logic m_axi_awvalid_o,  // AW present
    input wire logic m_axi_awready_i,  // AW taken
    // AXI4 write data channel
    output logic [DataWidth-1:0] m_axi_wdata_o,  // beat data
    output logic [DataWidth/8-1:0] m_axi_wstrb_o,  // byte lanes
    output logic m_axi_wlast_o,  // burst's end
    output logic m_axi_wvalid_o,  // W present
    input wire logic m_axi_wready_i,  // W taken
    // AXI4 write response channel
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_bid_i,  // slot's ID
    input wire logic [1:0] m_axi_bresp_i,  // response
    input wire logic m_axi_bvalid_i,  // B present
    output logic m_axi_bready_o,  // always 1
    // RAS: write data buffer SECDED injection (the next access of any source's buffer),
    // buffer error events per source, and B error events
    input wire logic ras_inj_wr_i,
    input wire logic [BufCodeW-1:0] ras_inj_wmask_i,
    input wire logic ras_inj_rd_i,
    input wire logic [BufCodeW-1:0] ras_inj_rmask_i,
    output logic ras_inj_done_o,  // pulse: the injection was applied
    output logic [NumSources-1:0] ras_buf_valid_o,  // pulse per source buffer
    output hce_pkg::ras_event_t [NumSources-1:0] ras_buf_ev_o,
    output logic ras_b_valid_o,  // pulse: a B response with SLVERR or DECERR
    output hce_pkg::ras_event_t ras_b_ev_o,
    // RAS: response time-outs (tick and WR_LIMIT in; quarantine, no-room and time-out events
    // out)
    input wire logic ras_to_tick_i,
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_wr_limit_i,
    output logic [$clog2(NumOutstanding+1)-1:0] ras_wr_quar_o,
    output logic ras_stuck_o,
    output logic ras_to_valid_o,
    output hce_pkg::ras_event_t ras_to_ev_o,
    // Status
    output logic idle_o  // no work
);

  import hce_pkg::*;
  import hce_wdma_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned LaneW = $clog2(BeatBytes);  // byte lane index bits
  localparam int unsigned SlotW = $clog2(NumOutstanding + 1);  // slot index bits
  localparam int unsigned SrcW = clog2_min1(NumSources);  // source index bits
  // Burst buffer per source. A core's output may be long (XOF): two full bursts, one filling
  // while the other is sent. Source 0 carries only completion records, each in the write DMA as
  // one one-beat burst at a time: the whole record on the 128-bit bus; on the 64-bit bus one
  // 8-byte half, the second written only after the first's response, when the first's beat
  // has left the buffer. Four beats hold four records' bursts, which keeps records back to back
  // while earlier ones wait for their AW and W (write DMA document, "Sizing").
  localparam int unsigned CoreBufBeats = 2 * BURST_BEATS;
  localparam int unsigned CplBeats = CPL_BYTES / BeatBytes;  // 1 (128-bit bus) or 2 (64-bit)
  localparam int unsigned CplBufBeats = 4;
  localparam int unsigned AwW = AXI_ID_W + ADDR_W + BURST_LEN_W;
  localparam int unsigned WqW = SrcW + SlotW + BURST_LEN_W;  // {source, slot, len_m1}
  localparam int unsigned WW = SlotW + DataWidth + BeatBytes + 1;  // {slot, last, strb, data}

  if (DataWidth != 64 && DataWidth != 128) begin : gen_bad_width
    $error("hce_wdma: DataWidth must be 64 or 128");
  end
  if (NumOutstanding < 1 || NumOutstanding > MAX_OUTSTANDING) begin : gen_bad_outstanding
    $error("hce_wdma: NumOutstanding must be 1 to 8");
  end
  if (NumSources < 2 || NumSources > 1 + MAX_CORES) begin : gen_bad_sources
    $error("hce_wdma: NumSources must be 2 to 5 (the completion writer and 1 to 4 cores)");
  end
  if (WR_ID_BASE[SlotW-1:0] != '0) begin : gen_bad_id_base
    $error("hce_wdma: WR_ID_BASE must have its slot bits zero (AWID = base + slot)");
  end
  if (unsigned'($bits(done_o[0].source)) != SRC_ID_W) begin : gen_bad_source_field
    $error("hce_wdma: the source field of wr_done_t must be SRC_ID_W bits");
  end

  // ---------------------------------------------------------------------------------------------
  // Source ports
  // ---------------------------------------------------------------------------------------------
  logic   [NumSources-1:0]                 rdy_valid;
  burst_t [NumSources-1:0]                 rdy;
  logic   [NumSources-1:0]                 rdy_pop;
  logic   [NumSources-1:0]                 gnt_src;  // one-hot: burst granted to source
  logic   [NumSources-1:0]                 out_valid;
  logic   [NumSources-1:0]                 out_ready;
  logic   [NumSources-1:0][ DataWidth-1:0] out_data;
  logic   [NumSources-1:0][ BeatBytes-1:0] out_strb;
  logic   [NumSources-1:0]                 out_uncorr;
  logic   [NumSources-1:0]                 src_corr;
  logic   [NumSources-1:0]                 src_uncorr;
  logic   [NumSources-1:0][RAS_ADDR_W-1:0] src_err_addr;
  logic   [NumSources-1:0]                 src_inj_done;
  logic   [NumSources-1:0]                 src_idle;
  logic   [NumSources-1:0]                 zero_retire;
  logic   [NumSources-1:0]                 arb_req;
  logic   [NumSources-1:0]                 ord_ready;
  logic   [NumSources-1:0]                 done_room;
  // verilator lint_off UNUSEDSIGNAL
  burst_t                                  gnt_burst;  // zero is never set on a granted burst
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < NumSources; s++) begin : gen_src
    hce_wdma_src #(
        .DataWidth    (DataWidth),
        .BufBeats     ((s == 0) ? CplBufBeats : CoreBufBeats),
        .MaxBurstBeats((s == 0) ? CplBeats : BURST_BEATS),
        .FullBeats    (s == 0)
    ) u_src (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cmd_valid_i    (cmd_valid_i[s]),
        .cmd_ready_o    (cmd_ready_o[s]),
        .cmd_addr_i     (cmd_i[s].addr),
        .cmd_len_i      (cmd_i[s].len),
        .cmd_job_i      (cmd_i[s].job),
        .src_valid_i    (src_valid_i[s]),
        .src_ready_o    (src_ready_o[s]),
        .src_data_i     (src_data_i[s]),
        .src_keep_i     (src_keep_i[s]),
        .src_last_i     (src_last_i[s]),
        .rdy_valid_o    (rdy_valid[s]),
        .rdy_o          (rdy[s]),
        .rdy_pop_i      (rdy_pop[s]),
        .out_valid_o    (out_valid[s]),
        .out_ready_i    (out_ready[s]),
        .out_data_o     (out_data[s]),
        .out_strb_o     (out_strb[s]),
        .out_uncorr_o   (out_uncorr[s]),
        .ras_inj_wr_i   (ras_inj_wr_i),
        .ras_inj_wmask_i(ras_inj_wmask_i),
        .ras_inj_rd_i   (ras_inj_rd_i),
        .ras_inj_rmask_i(ras_inj_rmask_i),
        .ras_inj_done_o (src_inj_done[s]),
        .ras_corr_o     (src_corr[s]),
        .ras_uncorr_o   (src_uncorr[s]),
        .ras_addr_o     (src_err_addr[s]),
        .idle_o         (src_idle[s])
    );

    // A zero-byte command at the head retires in order without a grant. A command's last
    // burst, or a zero-byte command, needs a done credit so that its done never waits.
    assign zero_retire[s] = rdy_valid[s] && rdy[s].zero && ord_ready[s] && done_room[s];
    assign arb_req[s] = rdy_valid[s] && !rdy[s].zero && ord_ready[s] &&
                        (!rdy[s].last || done_room[s]);
  end

  // Buffer error events: the beat in bits 4:0 and the source in bits 10:8. An injection armed
  // for "any source's buffer" is applied to every source that accesses its buffer in the
  // first cycle after arming; sources rarely do so in one cycle.
  localparam int unsigned BufBeatW = 5;
  localparam int unsigned BufSrcLsb = 8;

  for (genvar s = 0; s < NumSources; s++) begin : gen_buf_ev
    always_ff @(posedge clk_i or negedge rst_ni) begin : buf_ev_regs
      if (!rst_ni) begin
        ras_buf_valid_o[s] <= 1'b0;
        ras_buf_ev_o[s]    <= '0;
      end else begin
        ras_buf_valid_o[s] <= src_corr[s] || src_uncorr[s];
        if (src_corr[s] || src_uncorr[s]) begin
          ras_buf_ev_o[s] <= '0;
          ras_buf_ev_o[s].err.src <= RAS_SRC_WRBUF;
          ras_buf_ev_o[s].err.cls <= src_uncorr[s] ? RAS_CLASS_UNCORR : RAS_CLASS_CORR;
          ras_buf_ev_o[s].err.addr <= RAS_ADDR_W'(src_err_addr[s][BufBeatW-1:0]) |
                                      RAS_ADDR_W'(unsigned'(s) << BufSrcLsb);
        end
      end
    end
  end

  assign ras_inj_done_o = |src_inj_done;

  // ---------------------------------------------------------------------------------------------
  // Burst arbitration and AW
  // ---------------------------------------------------------------------------------------------
  logic [ NumSources-1:0] arb_gnt;
  logic [       SrcW-1:0] arb_gnt_idx;
  logic                   arb_gnt_valid;
  logic                   grant;
  logic                   slot_avail;
  logic [      SlotW-1:0] slot_idx;
  logic                   aw_in_ready;
  logic                   wq_wr_ready;
  logic [        AwW-1:0] aw_word;
  logic [   AXI_ID_W-1:0] aw_id;
  logic [     ADDR_W-1:0] aw_addr;
  logic [BURST_LEN_W-1:0] aw_len_m1;

  hce_arb_rr #(
      .N(NumSources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .ack_i      (grant),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign grant   = arb_gnt_valid && slot_avail && aw_in_ready && wq_wr_ready;
  assign gnt_src = grant ? arb_gnt : '0;
  assign rdy_pop = gnt_src | zero_retire;

  // Granted burst: an AND-OR multiplexer on the one-hot grant.
  always_comb begin : gnt_mux
    gnt_burst = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (arb_gnt[s]) begin
        gnt_burst = gnt_burst | rdy[s];
      end
    end
  end

  hce_reg_slice #(
      .Width(AwW)
  ) u_aw_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(grant),
      .in_ready_o(aw_in_ready),
      .in_data_i({
        WR_ID_BASE + AXI_ID_W'(slot_idx),
        gnt_burst.addr[ADDR_W-1:LaneW],
        {LaneW{1'b0}},
        gnt_burst.len_m1
      }),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o(aw_word)
  );

  assign {aw_id, aw_addr, aw_len_m1} = aw_word;
  assign m_axi_awid_o = aw_id;
  assign m_axi_awaddr_o = aw_addr;
  assign m_axi_awlen_o = AXI_LEN_W'(aw_len_m1);
  assign m_axi_awsize_o = 3'(LaneW);
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = CACHE_MODIFIABLE;
  assign m_axi_awprot_o = AxProt;
  assign m_axi_awqos_o = 4'h0;
  assign m_axi_awregion_o = 4'h0;

  // ---------------------------------------------------------------------------------------------
  // W channel: granted bursts in AW order, beats from the burst's source
  // ---------------------------------------------------------------------------------------------
  logic                   wq_valid;
  logic                   wq_pop;
  logic [        WqW-1:0] wq_word;
  logic [       SrcW-1:0] wq_src;
  logic [      SlotW-1:0] wq_slot;
  logic [BURST_LEN_W-1:0] wq_len_m1;
  logic [BURST_LEN_W-1:0] w_beat_q;  // beats of the head burst already sent
  logic                   w_in_valid;
  logic                   w_in_ready;
  logic                   w_take;
  logic                   w_last;
  logic [  DataWidth-1:0] w_data;
  logic [  BeatBytes-1:0] w_strb;
  logic                   w_uncorr;
  logic [         WW-1:0] w_word;
  logic [      SlotW-1:0] w_bus_slot;  // slot of the beat on the bus

  hce_fifo_sync #(
      .Width(WqW),
      .Depth(NumOutstanding)
  ) u_wq_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(1'b0),
      .wr_valid_i(grant),
      .wr_ready_o(wq_wr_ready),
      .wr_data_i({arb_gnt_idx, slot_idx, gnt_burst.len_m1}),
      .rd_valid_o(wq_valid),
      .rd_ready_i(wq_pop),
      .rd_data_o(wq_word),
      // verilator lint_off PINCONNECTEMPTY
      .level_o()  // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {wq_src, wq_slot, wq_len_m1} = wq_word;

  // W bursts go in grant order, which is AW order (the AW register slice is first in, first
  // out), without waiting for their AW handshake: AXI4 forbids a manager to wait for AWREADY
  // before WVALID, and a subordinate may hold AWREADY until it sees WVALID (AMBA AXI and ACE
  // Protocol Specification, section A3.3.1). A burst is granted only with room in the AW
  // slice, so W leads AW by at most the slice's two bursts.
  // Beat of the head burst's source.
  always_comb begin : w_src_mux
    w_in_valid = 1'b0;
    w_data = '0;
    w_strb = '0;
    w_uncorr = 1'b0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (wq_src == SrcW'(s)) begin
        w_in_valid = wq_valid && out_valid[s];
        w_data = out_data[s];
        w_strb = out_strb[s];
        w_uncorr = out_uncorr[s];
      end
    end
  end

  // The beat is taken from the head burst's source only.
  always_comb begin : w_src_ready
    for (int unsigned s = 0; s < NumSources; s++) begin
      out_ready[s] = w_take && (wq_src == SrcW'(s));
    end
  end

  assign w_take = w_in_valid && w_in_ready;
  assign w_last = (w_beat_q == wq_len_m1);
  assign wq_pop = w_take && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin : w_beat_reg
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  // An uncorrectable beat is written with no byte lane enabled, so memory keeps its old data.
  // The burst's slot rides with each beat, for the time-out's WLAST handshake.
  hce_reg_slice #(
      .Width(WW)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  ({wq_slot, w_last, (w_uncorr ? {BeatBytes{1'b0}} : w_strb), w_data}),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_word)
  );

  assign {w_bus_slot, m_axi_wlast_o, m_axi_wstrb_o, m_axi_wdata_o} = w_word;

  // ---------------------------------------------------------------------------------------------
  // Responses and done
  // ---------------------------------------------------------------------------------------------
  logic resp_idle;
  logic bus_aw;  // AW handshake
  logic [SlotW-1:0] bus_aw_slot;
  logic bus_wlast;  // WLAST handshake
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumOutstanding-1:0] resp_slot_tout;  // slots whose B timed out (bound checker only)
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_axi_bready_o = 1'b1;

  // The time-out of a burst starts from the bus handshakes, not from the W slice's input: the
  // subordinate may hold AWREADY low after taking the W data (see "W channel" above), and its B
  // waits for both handshakes. AWID = WR_ID_BASE + slot with the slot bits of the base zero.
  assign bus_aw = m_axi_awvalid_o && m_axi_awready_i;
  assign bus_aw_slot = aw_id[SlotW-1:0];
  assign bus_wlast = m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o;

  hce_wdma_resp #(
      .NumOutstanding(NumOutstanding),
      .NumSources    (NumSources)
  ) u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_avail_o (slot_avail),
      .slot_idx_o   (slot_idx),
      .alloc_i      (gnt_src),
      .alloc_last_i (gnt_burst.last),
      .alloc_job_i  (gnt_burst.job),
      .ord_ready_o  (ord_ready),
      .done_room_o  (done_room),
      .zero_i       (zero_retire),
      .ecc_i        (w_take && w_uncorr),
      .ecc_slot_i   (wq_slot),
      .b_valid_i    (m_axi_bvalid_i),
      .b_id_i       (m_axi_bid_i),
      .b_resp_i     (m_axi_bresp_i),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .done_o       (done_o),
      .b_ev_valid_o (ras_b_valid_o),
      .b_ev_o       (ras_b_ev_o),
      .to_tick_i    (ras_to_tick_i),
      .to_limit_i   (ras_wr_limit_i),
      .aw_i         (bus_aw),
      .aw_slot_i    (bus_aw_slot),
      .wlast_i      (bus_wlast),
      .wlast_slot_i (w_bus_slot),
      .to_quar_o    (ras_wr_quar_o),
      .to_stuck_o   (ras_stuck_o),
      .to_ev_valid_o(ras_to_valid_o),
      .to_ev_o      (ras_to_ev_o),
      .slot_tout_o  (resp_slot_tout),
      .idle_o       (resp_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Status: registered, one cycle behind the state it summarises.
  // ---------------------------------------------------------------------------------------------
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : idle_reg
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (&src_idle) && resp_idle && !wq_valid && !m_axi_awvalid_o && !m_axi_wvalid_o &&
                (cmd_valid_i == '0) && (done_valid_o == '0);
    end
  end

  assign idle_o = idle_q;

endmodule

`default_nettype wire
