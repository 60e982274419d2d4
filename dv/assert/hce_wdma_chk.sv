// Protocol checker of the hce_wdma ports, bound to every instance of hce_wdma.
//
// Function: valid/ready handshake checks (hce_hs_chk) on every command, source, done and AXI4
// write channel; source beats packed (keep 8 but on a last beat, 1 to 8 there); AW bursts INCR,
// full width, beat-aligned, at most 16 beats, inside one 4 KiB page, with an ID 0x20 + slot
// that is not in flight; at most NumOutstanding bursts in flight; B only for an ID in flight;
// W bursts in AW order (AWLEN + 1 beats each, WLAST on the last only), each begun at most two
// bursts ahead of its AW handshake; done only for an accepted command, and only once the
// command's last burst has been granted and every burst of it has its B response (the
// property the completion record's ordering rests on: the record is written only after the
// done of its job's data); a response time-out of a burst only once its AW and WLAST
// handshakes have both happened, with WR_LIMIT + 1 time-out ticks after the later of the two
// and no B, and no later than the cycle after the pick could take it; idle_o only with nothing
// in flight. No property is checked at time 0, where a clock edge may meet the random initial
// values before the reset. The grant ports are the write DMA's internal grant strobes,
// connected by the bind file. Input-only. Latency and handshakes: none.

`default_nettype none

module hce_wdma_chk #(
    parameter int unsigned DataWidth      = 128,  // AXI data bits
    parameter int unsigned NumOutstanding = 8,    // bursts in flight, at most
    parameter int unsigned NumSources     = 5     // write sources
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // active low
    // Commands
    input wire logic [NumSources-1:0] cmd_valid_i,  // command valid
    input wire logic [NumSources-1:0] cmd_ready_o,  // command ready
    input wire hce_pkg::wr_cmd_t [NumSources-1:0] cmd_i,  // command
    // Source data
    input wire logic [NumSources-1:0] src_valid_i,  // beat valid
    input wire logic [NumSources-1:0] src_ready_o,  // beat ready
    input wire logic [NumSources-1:0][hce_pkg::EBEAT_W-1:0] src_data_i,  // beat data
    input wire logic [NumSources-1:0][hce_pkg::EKEEP_CNT_W-1:0] src_keep_i,  // byte count
    input wire logic [NumSources-1:0] src_last_i,  // last beat
    // Done
    input wire logic [NumSources-1:0] done_valid_o,  // done valid
    input wire logic [NumSources-1:0] done_ready_i,  // done ready
    input wire hce_pkg::wr_done_t [NumSources-1:0] done_o,  // done record
    // AXI4 write address channel
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_awid_o,  // AWID
    input wire logic [hce_pkg::ADDR_W-1:0] m_axi_awaddr_o,  // AWADDR
    input wire logic [7:0] m_axi_awlen_o,  // AWLEN
    input wire logic [2:0] m_axi_awsize_o,  // AWSIZE
    input wire logic [1:0] m_axi_awburst_o,  // AWBURST
    input wire logic m_axi_awlock_o,  // AWLOCK
    input wire logic [3:0] m_axi_awcache_o,  // AWCACHE
    input wire logic [2:0] m_axi_awprot_o,  // AWPROT
    input wire logic [3:0] m_axi_awqos_o,  // AWQOS
    input wire logic [3:0] m_axi_awregion_o,  // AWREGION
    input wire logic m_axi_awvalid_o,  // AWVALID
    input wire logic m_axi_awready_i,  // AWREADY
    // AXI4 write data channel
    input wire logic [DataWidth-1:0] m_axi_wdata_o,  // WDATA
    input wire logic [DataWidth/8-1:0] m_axi_wstrb_o,  // WSTRB
    input wire logic m_axi_wlast_o,  // WLAST
    input wire logic m_axi_wvalid_o,  // WVALID
    input wire logic m_axi_wready_i,  // WREADY
    // AXI4 write response channel
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_bid_i,  // BID
    input wire logic [1:0] m_axi_bresp_i,  // BRESP
    input wire logic m_axi_bvalid_i,  // BVALID
    input wire logic m_axi_bready_o,  // BREADY
    // RAS time-out tick and WR_LIMIT
    input wire logic ras_to_tick_i,  // time-out tick
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_wr_limit_i,  // WR_LIMIT (0: off)
    // Status
    input wire logic idle_o,  // idle
    // Internal: slots whose B timed out (their done does not wait for the B)
    input wire logic [NumOutstanding-1:0] slot_tout_i,
    // Internal grant strobes of the write DMA
    input wire logic [NumSources-1:0] gnt_src_i,  // burst granted
    input wire logic gnt_last_i,  // command's last
    input wire logic [NumSources-1:0] zero_retire_i  // zero-byte end
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  import hce_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned LaneW = $clog2(BeatBytes);
  localparam int unsigned CplOffW = $clog2(CPL_BYTES);  // byte offset bits in a record slot
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned PageBytes = 4096;
  localparam logic [AXI_ID_W-1:0] IdBase = 6'h20;
  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned QDepth = 16;  // AW handshakes ahead of their W bursts
  localparam int unsigned QW = $clog2(QDepth);
  localparam int unsigned CntW = 16;
  localparam int unsigned GntDepth = 8;  // grants ahead of their AW handshakes
  localparam int unsigned GntW = $clog2(GntDepth);
  localparam int unsigned SrcW = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam logic [EKEEP_CNT_W-1:0] KeepFull = EKEEP_CNT_W'(EBEAT_BYTES);

  // -------------------------------------------------------------------------------------------
  // Handshakes
  // -------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NumSources; s++) begin : gen_src_hs
    hce_hs_chk #(
        .Width($bits(wr_cmd_t))
    ) u_cmd_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cmd_valid_i[s]),
        .ready_i(cmd_ready_o[s]),
        .data_i (cmd_i[s])
    );

    hce_hs_chk #(
        .Width(EBEAT_W + EKEEP_CNT_W + 1)
    ) u_src_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(src_valid_i[s]),
        .ready_i(src_ready_o[s]),
        .data_i ({src_data_i[s], src_keep_i[s], src_last_i[s]})
    );

    hce_hs_chk #(
        .Width($bits(wr_done_t))
    ) u_done_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(done_valid_o[s]),
        .ready_i(done_ready_i[s]),
        .data_i (done_o[s])
    );

    // Packed stream: full beats but the last, which holds 1 to 8 bytes.
    a_src_keep_range :
    assert property (@(posedge clk_i) disable iff (chk_off)
        src_valid_i[s] |-> (src_keep_i[s] != '0) && (src_keep_i[s] <= KeepFull))
    else $error("source %0d: keep out of 1..8", s);
    a_src_packed :
    assert property (@(posedge clk_i) disable iff (chk_off)
        src_valid_i[s] && !src_last_i[s] |-> (src_keep_i[s] == KeepFull))
    else $error("source %0d: short beat before the last", s);

    // Source 0 is sized for completion records only: one record, or the part of one that a
    // phase-last record write issues, inside one record-aligned slot.
    if (s == 0) begin : gen_cpl_cmd
      a_cpl_cmd_shape :
      assert property (@(posedge clk_i) disable iff (chk_off)
          cmd_valid_i[s] |-> (cmd_i[s].len <= LEN_W'(CPL_BYTES)) &&
                             ((32'(cmd_i[s].addr[CplOffW-1:0]) + 32'(cmd_i[s].len)) <= CPL_BYTES)
                             && (cmd_i[s].addr[LaneW-1:0] == '0))
      else $error("source 0: command is not one aligned completion record or part of one");
    end

    a_done_source :
    assert property (@(posedge clk_i) disable iff (chk_off)
        done_valid_o[s] |-> (done_o[s].source == 3'(unsigned'(s))))
    else $error("done on port %0d names another source", s);
    a_done_status :
    assert property (@(posedge clk_i) disable iff (chk_off)
        done_valid_o[s] |-> done_o[s].status inside {ST_OK, ST_WR_SLVERR, ST_WR_DECERR,
                                                     ST_WR_TIMEOUT, ST_ECC_WRBUF})
    else $error("source %0d: done status not a write status", s);

    // Done only for a command taken and not done yet.
    logic [CntW-1:0] open_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= '0;
      end else begin
        open_q <= open_q + CntW'(cmd_valid_i[s] && cmd_ready_o[s]) -
                  CntW'(done_valid_o[s] && done_ready_i[s]);
      end
    end
    a_done_for_cmd :
    assert property (@(posedge clk_i) disable iff (chk_off) done_valid_o[s] |-> (open_q != '0))
    else $error("source %0d: done without an open command", s);
  end

  hce_hs_chk #(
      .Width(AXI_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4)
  ) u_aw_hs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(m_axi_awvalid_o),
      .ready_i(m_axi_awready_i),
      .data_i({
        m_axi_awid_o,
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awlock_o,
        m_axi_awcache_o,
        m_axi_awprot_o,
        m_axi_awqos_o,
        m_axi_awregion_o
      })
  );

  hce_hs_chk #(
      .Width(DataWidth + BeatBytes + 1)
  ) u_w_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_wvalid_o),
      .ready_i(m_axi_wready_i),
      .data_i ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  );

  hce_hs_chk #(
      .Width(AXI_ID_W + 2)
  ) u_b_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_bvalid_i),
      .ready_i(m_axi_bready_o),
      .data_i ({m_axi_bid_i, m_axi_bresp_i})
  );

  // -------------------------------------------------------------------------------------------
  // AW burst shape
  // -------------------------------------------------------------------------------------------
  logic [12:0] aw_page_end;  // page offset one past the burst's last byte

  assign aw_page_end = {1'b0, m_axi_awaddr_o[11:0]} + 13'((32'(m_axi_awlen_o) + 32'd1) * BeatBytes);

  a_aw_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> (m_axi_awlen_o < 8'(MaxBeats)))
  else $error("AW burst longer than 16 beats");
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> (aw_page_end <= 13'(PageBytes)))
  else $error("AW burst crosses a 4 KiB boundary");
  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> (m_axi_awburst_o == 2'b01) && (m_axi_awsize_o == 3'(LaneW)) &&
                          (m_axi_awaddr_o[LaneW-1:0] == '0) && !m_axi_awlock_o)
  else $error("AW burst not INCR, full width and beat-aligned");
  a_aw_id_range :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> (m_axi_awid_o >= IdBase) &&
                          (m_axi_awid_o < IdBase + AXI_ID_W'(NumOutstanding)))
  else $error("AWID outside 0x20 + slot");

  // -------------------------------------------------------------------------------------------
  // IDs in flight and the outstanding limit
  // -------------------------------------------------------------------------------------------
  logic [NumIds-1:0] id_busy_q;
  logic [  CntW-1:0] inflight_q;
  logic              aw_hs;
  logic              b_hs;

  assign aw_hs = m_axi_awvalid_o && m_axi_awready_i;
  assign b_hs  = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q  <= '0;
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CntW'(aw_hs) - CntW'(b_hs);
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (aw_hs && (m_axi_awid_o == AXI_ID_W'(i))) begin
          id_busy_q[i] <= 1'b1;
        end else if (b_hs && (m_axi_bid_i == AXI_ID_W'(i))) begin
          id_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  a_aw_id_free :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> !id_busy_q[m_axi_awid_o])
  else $error("AWID %0h reused while in flight", m_axi_awid_o);
  a_b_id_busy :
  assert property (@(posedge clk_i) disable iff (chk_off) m_axi_bvalid_i |-> id_busy_q[m_axi_bid_i])
  else $error("B for ID %0h, which is not in flight", m_axi_bid_i);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (chk_off) inflight_q <= CntW'(NumOutstanding))
  else $error("more than %0d write bursts in flight", NumOutstanding);
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (chk_off)
      idle_o |-> (inflight_q == '0) && !m_axi_awvalid_o && !m_axi_wvalid_o)
  else $error("idle_o with a write burst in flight");

  // -------------------------------------------------------------------------------------------
  // W bursts in AW order, WLAST on each burst's beat AWLEN only, W ahead of AW within bounds
  // -------------------------------------------------------------------------------------------
  // AXI4 lets W run ahead of its AW (AMBA AXI and ACE Protocol Specification, section A3.3.1),
  // and the write DMA sends a granted burst's W without waiting for the AW handshake. W burst
  // n belongs to AW n. Entry n of len_q holds AWLEN of burst n while its AW leads its W, or the
  // beats - 1 that its W sent while its W leads its AW; whichever side comes second compares.
  // The write DMA grants a burst only with room in its two-entry AW register slice, so at most
  // WLeadMax W bursts begin before their AW handshake.
  localparam int unsigned WLeadMax = 2;
  logic [7:0] len_q[QDepth];
  logic [CntW-1:0] aw_n_q;  // AW handshakes
  logic [CntW-1:0] wl_n_q;  // W bursts ended (WLAST handshakes)
  logic [7:0] w_beat_q;  // beats of the current W burst before this one
  logic signed [CntW-1:0] aw_ahead;  // AW handshakes minus W bursts ended
  logic signed [CntW-1:0] w_ahead;  // W bursts begun, the offered one included, minus AWs
  logic w_hs;
  logic w_wlast;  // WLAST handshake
  logic aw_known;  // the current W burst's AW was accepted before this cycle
  logic aw_same;  // the current W burst's AW is accepted in this cycle
  logic aw_late;  // this cycle's AW finds its W burst ended
  logic [7:0] w_aw_len;  // AWLEN of the current W burst, when known
  logic w_len_bad;  // WLAST not on beat AWLEN, or a W burst past 16 beats
  logic aw_len_bad;  // AW whose W burst ended earlier with another length
  logic w_lead_bad;  // a W burst begun too far ahead of its AW

  assign w_hs = m_axi_wvalid_o && m_axi_wready_i;
  assign w_wlast = w_hs && m_axi_wlast_o;
  assign aw_ahead = signed'(aw_n_q - wl_n_q);
  assign w_ahead = signed'(wl_n_q + CntW'(1) - aw_n_q);
  assign aw_known = (aw_ahead > 0);
  assign aw_same = aw_hs && (aw_ahead == 0);
  assign aw_late = aw_hs && (aw_ahead < 0);
  assign w_aw_len = aw_known ? len_q[wl_n_q[QW-1:0]] : m_axi_awlen_o;

  always_comb begin : w_order_flags
    if (aw_known || aw_same) begin
      w_len_bad = m_axi_wvalid_o && (m_axi_wlast_o != (w_beat_q == w_aw_len));
    end else begin
      w_len_bad = m_axi_wvalid_o && (w_beat_q >= 8'(MaxBeats - 1)) &&
                  ((w_beat_q >= 8'(MaxBeats)) || !m_axi_wlast_o);
    end
    aw_len_bad = aw_late && (m_axi_awlen_o != len_q[aw_n_q[QW-1:0]]);
    w_lead_bad = m_axi_wvalid_o && (w_beat_q == '0) && !aw_same &&
                 (w_ahead > signed'(CntW'(WLeadMax)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : w_order_regs
    if (!rst_ni) begin
      aw_n_q   <= '0;
      wl_n_q   <= '0;
      w_beat_q <= '0;
    end else begin
      aw_n_q <= aw_n_q + CntW'(aw_hs);
      wl_n_q <= wl_n_q + CntW'(w_wlast);
      if (w_hs) begin
        w_beat_q <= m_axi_wlast_o ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  // An AW ahead of its W stores AWLEN (unless its burst ends in the same cycle); a W burst
  // that ends ahead of its AW stores its length.
  always_ff @(posedge clk_i) begin : w_order_len
    if (aw_hs && (aw_known || (aw_same && !w_wlast))) begin
      len_q[aw_n_q[QW-1:0]] <= m_axi_awlen_o;
    end
    if (w_wlast && !aw_known && !aw_same) begin
      len_q[wl_n_q[QW-1:0]] <= w_beat_q;
    end
  end

  a_wlast_beat :
  assert property (@(posedge clk_i) disable iff (chk_off) !w_len_bad)
  else $error("WLAST %0d on beat %0d of a burst with AWLEN %0d", m_axi_wlast_o, w_beat_q, w_aw_len);
  a_w_aw_order :
  assert property (@(posedge clk_i) disable iff (chk_off) !aw_len_bad)
  else
    $error("AWLEN %0d does not match the beats of its W burst, which ended earlier", m_axi_awlen_o);
  a_w_lead :
  assert property (@(posedge clk_i) disable iff (chk_off) !w_lead_bad)
  else $error("W burst begun more than %0d bursts ahead of its AW", WLeadMax);
  a_aw_q_room :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (aw_ahead < signed'(CntW'(QDepth))) && (aw_ahead > -signed'(CntW'(QDepth))))
  else $error("checker queue overflow: AW and W more than %0d bursts apart", QDepth);

  // -------------------------------------------------------------------------------------------
  // Response time-out start: the later of the AW and the WLAST handshake
  // -------------------------------------------------------------------------------------------
  // A subordinate may wait for both the AW and the last W handshake before BVALID (AMBA AXI
  // and ACE Protocol Specification, section A3.3.1), so a burst's time-out counts from the
  // later of the two (write DMA document, "hce_wdma_timeout"). The burst whose later handshake
  // happens now: an AW whose W burst ended earlier or ends now takes its own ID; a WLAST whose
  // AW came earlier takes the ID that AW stored. The first tick after the start only arms the
  // count, so a time-out needs WR_LIMIT + 1 ticks in the cycles after the start. A slot whose
  // count is complete, with no B, is due in the write DMA, and the pick takes one due slot per
  // cycle: so some slot times out in the next cycle.
  localparam int unsigned TickCntW = hce_pkg::RAS_TO_LIMIT_W + 1;  // counts to WR_LIMIT + 1
  localparam logic [TickCntW-1:0] TickCntMax = '1;
  logic [AXI_ID_W-1:0] aw_id_q[QDepth];  // AWID of each AW handshake, in AW order
  logic to_start;  // a burst's later handshake now
  logic [AXI_ID_W-1:0] to_start_id;
  logic [TickCntW-1:0] to_need;  // ticks a time-out needs after the start
  logic [NumOutstanding-1:0] to_rise;  // a slot times out now

  always_comb begin : to_start_pick
    to_start = 1'b0;
    to_start_id = m_axi_awid_o;
    if (aw_late || (aw_same && w_wlast)) begin
      to_start = 1'b1;
    end else if (w_wlast && aw_known) begin
      to_start = 1'b1;
      to_start_id = aw_id_q[wl_n_q[QW-1:0]];
    end
  end

  assign to_need = TickCntW'(ras_wr_limit_i) + TickCntW'(1);

  // WR_LIMIT of the previous cycle: a change while a burst counts leaves its due check off.
  logic [hce_pkg::RAS_TO_LIMIT_W-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : to_limit_reg
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= ras_wr_limit_i;
    end
  end

  always_ff @(posedge clk_i) begin : to_aw_ids
    if (aw_hs) begin
      aw_id_q[aw_n_q[QW-1:0]] <= m_axi_awid_o;
    end
  end

  for (genvar k = 0; k < NumOutstanding; k++) begin : gen_to_start
    localparam logic [AXI_ID_W-1:0] SlotId = IdBase + AXI_ID_W'(k);
    logic                started_q;  // both handshakes of the slot's burst happened
    logic                b_seen_q;  // its B came
    logic                limit_moved_q;  // WR_LIMIT changed since the start
    logic [TickCntW-1:0] ticks_q;  // ticks after the start, saturating
    logic                tout_prev_q;
    logic                count_done;  // WR_LIMIT + 1 ticks after the start
    logic                may_tout_q;  // the count was done in the previous cycle
    logic                must_tout_q;  // ... with no B, no time-out and WR_LIMIT steady
    logic                new_burst;  // the slot's next burst: its AW handshake
    logic                start;
    logic                b_now;

    assign new_burst = aw_hs && (m_axi_awid_o == SlotId);
    assign start = to_start && (to_start_id == SlotId);
    assign b_now = b_hs && (m_axi_bid_i == SlotId);
    assign count_done = started_q && (ras_wr_limit_i != '0) && (ticks_q >= to_need);
    assign to_rise[k] = slot_tout_i[k] && !tout_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : to_slot_regs
      if (!rst_ni) begin
        started_q     <= 1'b0;
        b_seen_q      <= 1'b0;
        limit_moved_q <= 1'b0;
        ticks_q       <= '0;
        tout_prev_q   <= 1'b0;
        may_tout_q    <= 1'b0;
        must_tout_q   <= 1'b0;
      end else begin
        tout_prev_q <= slot_tout_i[k];
        may_tout_q  <= count_done;
        must_tout_q <= count_done && !b_seen_q && !b_now && !slot_tout_i[k] && !limit_moved_q;
        if (start || new_burst) begin
          started_q     <= start;
          b_seen_q      <= 1'b0;
          limit_moved_q <= 1'b0;
          ticks_q       <= '0;
        end else begin
          if (b_now) begin
            b_seen_q <= 1'b1;
          end
          if (started_q && (ras_wr_limit_i != limit_q)) begin
            limit_moved_q <= 1'b1;
          end
          if (started_q && ras_to_tick_i && (ticks_q != TickCntMax)) begin
            ticks_q <= ticks_q + TickCntW'(1);
          end
        end
      end
    end

    a_wr_to_start :
    assert property (@(posedge clk_i) disable iff (chk_off) to_rise[k] |-> may_tout_q && !b_seen_q)
    else $error("write slot %0d timed out before WR_LIMIT + 1 ticks after AW and WLAST", k);
    a_wr_to_due :
    assert property (@(posedge clk_i) disable iff (chk_off) must_tout_q |-> (to_rise != '0))
    else $error("write slot %0d due (WR_LIMIT + 1 ticks, no B) and no slot timed out", k);
  end

  c_wr_to_aw_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) to_start && aw_late);
  c_wr_to_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) to_rise != '0);

  // -------------------------------------------------------------------------------------------
  // Done after every B response of the command
  // -------------------------------------------------------------------------------------------
  // Each granted burst carries its source and command number (commands ended before it) from
  // the grant, through the AW register, to its ID; the B handshake clears the ID.
  logic [SrcW-1:0] gnt_src_idx;
  logic gnt_valid;
  logic [CntW-1:0] gnt_cmd;
  logic [NumSources-1:0][CntW-1:0] ended_q;  // commands whose last burst is granted, per source
  logic [NumSources-1:0][CntW-1:0] done_q;  // done handshakes, per source
  logic gq_valid_q[GntDepth];  // granted bursts before their AW handshake
  logic [SrcW-1:0] gq_src_q[GntDepth];
  logic [CntW-1:0] gq_cmd_q[GntDepth];
  logic [GntW:0] gq_wr_q;
  logic [GntW:0] gq_rd_q;
  logic id_valid_q[NumIds];  // ID in flight, with its source and command
  logic [SrcW-1:0] id_src_q[NumIds];
  logic [CntW-1:0] id_cmd_q[NumIds];

  assign gnt_valid = (gnt_src_i != '0);

  always_comb begin
    gnt_src_idx = '0;
    gnt_cmd = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (gnt_src_i[s]) begin
        gnt_src_idx = SrcW'(s);
        gnt_cmd = ended_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
      done_q  <= '0;
      gq_wr_q <= '0;
      gq_rd_q <= '0;
      for (int unsigned g = 0; g < GntDepth; g++) begin
        gq_valid_q[g] <= 1'b0;
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        id_valid_q[i] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        if ((gnt_src_i[s] && gnt_last_i) || zero_retire_i[s]) begin
          ended_q[s] <= ended_q[s] + 1'b1;
        end
        if (done_valid_o[s] && done_ready_i[s]) begin
          done_q[s] <= done_q[s] + 1'b1;
        end
      end
      if (gnt_valid) begin
        gq_valid_q[gq_wr_q[GntW-1:0]] <= 1'b1;
        gq_src_q[gq_wr_q[GntW-1:0]] <= gnt_src_idx;
        gq_cmd_q[gq_wr_q[GntW-1:0]] <= gnt_cmd;
        gq_wr_q <= gq_wr_q + 1'b1;
      end
      if (aw_hs) begin
        gq_valid_q[gq_rd_q[GntW-1:0]] <= 1'b0;
        gq_rd_q <= gq_rd_q + 1'b1;
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (aw_hs && (m_axi_awid_o == AXI_ID_W'(i))) begin
          id_valid_q[i] <= 1'b1;
          id_src_q[i]   <= gq_src_q[gq_rd_q[GntW-1:0]];
          id_cmd_q[i]   <= gq_cmd_q[gq_rd_q[GntW-1:0]];
        end else if (b_hs && (m_axi_bid_i == AXI_ID_W'(i))) begin
          id_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      gnt_src_i
  ) && ((gnt_src_i & zero_retire_i) == '0))
  else $error("grant strobes not one-hot or a grant and a zero retire on one source");
  a_gq_room :
  assert property (@(posedge clk_i) disable iff (chk_off)
      ((gq_wr_q - gq_rd_q) < (GntW + 1)'(GntDepth)) && (!aw_hs || (gq_wr_q != gq_rd_q)))
  else $error("AW handshake without a grant, or grants too far ahead of AW");

  // The write ID of a slot whose B timed out.
  function automatic logic id_tout(int unsigned id);
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      if (id == 32'(hce_wdma_pkg::WR_ID_BASE) + k) begin
        return slot_tout_i[k];
      end
    end
    return 1'b0;
  endfunction

  for (genvar s = 0; s < NumSources; s++) begin : gen_done_order
    logic older_open;  // a burst of this or an earlier command of the source lacks its B

    always_comb begin
      older_open = 1'b0;
      // A burst whose B timed out counts as answered: its command's done carries
      // ST_WR_TIMEOUT and its ID stays in flight, quarantined, until the late B.
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (id_valid_q[i] && (id_src_q[i] == SrcW'(unsigned'(s))) && !id_tout(
                i
            ) && !(signed'(id_cmd_q[i] - done_q[s]) > 0)) begin
          older_open = 1'b1;
        end
      end
      for (int unsigned g = 0; g < GntDepth; g++) begin
        if (gq_valid_q[g] && (gq_src_q[g] == SrcW'(unsigned'(s))) &&
            !(signed'(gq_cmd_q[g] - done_q[s]) > 0)) begin
          older_open = 1'b1;
        end
      end
    end

    a_done_after_b :
    assert property (@(posedge clk_i) disable iff (chk_off)
        done_valid_o[s] |-> !older_open && (ended_q[s] != done_q[s]))
    else $error("source %0d: done %0d before its command ended or before all its B", s, done_q[s]);
  end



  // Cover points (collected with --coverage-user): the outstanding limit reached, an AW held
  // at the limit, and error responses.
  c_outstanding_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inflight_q == CntW'(NumOutstanding));
  c_aw_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (inflight_q == CntW'(NumOutstanding)) && (gnt_src_i == '0) && (cmd_valid_i != '0));
  c_b_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_hs && (m_axi_bresp_i == 2'b10));
  c_b_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_hs && (m_axi_bresp_i == 2'b11));

endmodule

`default_nettype wire
