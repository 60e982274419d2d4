// Protocol checker of the hce_top ports, bound to hce_top.
//
// Function: AXI4 manager: valid/ready handshakes on all five channels (valid held until ready,
// payload stable and known), INCR bursts of full-width beats and at most 16 beats that never
// cross 4 KiB, AxCACHE 4'b0010, AxPROT 3'b010, AxLOCK, AxQOS and AxREGION 0, read IDs 0 to
// 15 and write IDs 0x20 + slot, one burst per ID in flight, no more bursts in flight than the
// configuration allows, W bursts in AW order with WLAST on the last beat, each begun at most
// two bursts ahead of its AW, and responses only for bursts in flight. AXI4-Lite subordinate:
// handshakes, B only for an accepted address and data, R only for an accepted address, OKAY
// read responses and OKAY or SLVERR (a refused ring configuration write) write responses. Key
// port handshake. Interrupts and every ready output known out of reset. Input-only.
// Latency and handshakes: none.

`default_nettype none

module hce_top_port_chk #(
    parameter hce_pkg::config_e Config = hce_pkg::CONFIG_DATACENTER_ROT  // hce_top's Config
) (
    input wire logic aclk_i,  // bus clock
    // The checker-only arming flag samples arst_ni synchronously; its flops reset on it.
    /* verilator lint_off SYNCASYNCNET */
    input wire logic arst_ni,  // bus reset, active low
    /* verilator lint_on SYNCASYNCNET */
    // AXI4 manager: write address
    input wire logic [5:0] m_axi_awid_o,  // write ID
    input wire logic [63:0] m_axi_awaddr_o,  // write address
    input wire logic [7:0] m_axi_awlen_o,  // beats - 1
    input wire logic [2:0] m_axi_awsize_o,  // bytes per beat, log2
    input wire logic [1:0] m_axi_awburst_o,  // burst type
    input wire logic m_axi_awlock_o,  // exclusive access
    input wire logic [3:0] m_axi_awcache_o,  // memory attributes
    input wire logic [2:0] m_axi_awprot_o,  // protection
    input wire logic [3:0] m_axi_awqos_o,  // quality of service
    input wire logic [3:0] m_axi_awregion_o,  // region
    input wire logic m_axi_awvalid_o,  // write address valid
    input wire logic m_axi_awready_i,  // write address ready
    // AXI4 manager: write data
    input wire logic [hce_pkg::cfg_of(Config).axi_data_w-1:0] m_axi_wdata_o,  // write data
    input wire logic [hce_pkg::cfg_of(Config).axi_data_w/8-1:0] m_axi_wstrb_o,  // strobes
    input wire logic m_axi_wlast_o,  // last beat
    input wire logic m_axi_wvalid_o,  // write data valid
    input wire logic m_axi_wready_i,  // write data ready
    // AXI4 manager: write response
    input wire logic [5:0] m_axi_bid_i,  // response ID
    input wire logic [1:0] m_axi_bresp_i,  // response
    input wire logic m_axi_bvalid_i,  // response valid
    input wire logic m_axi_bready_o,  // response ready
    // AXI4 manager: read address
    input wire logic [5:0] m_axi_arid_o,  // read ID
    input wire logic [63:0] m_axi_araddr_o,  // read address
    input wire logic [7:0] m_axi_arlen_o,  // beats - 1
    input wire logic [2:0] m_axi_arsize_o,  // bytes per beat, log2
    input wire logic [1:0] m_axi_arburst_o,  // burst type
    input wire logic m_axi_arlock_o,  // exclusive access
    input wire logic [3:0] m_axi_arcache_o,  // memory attributes
    input wire logic [2:0] m_axi_arprot_o,  // protection
    input wire logic [3:0] m_axi_arqos_o,  // quality of service
    input wire logic [3:0] m_axi_arregion_o,  // region
    input wire logic m_axi_arvalid_o,  // read address valid
    input wire logic m_axi_arready_i,  // read address ready
    // AXI4 manager: read data
    input wire logic [5:0] m_axi_rid_i,  // read data ID
    input wire logic [hce_pkg::cfg_of(Config).axi_data_w-1:0] m_axi_rdata_i,  // read data
    input wire logic [1:0] m_axi_rresp_i,  // read response
    input wire logic m_axi_rlast_i,  // last beat
    input wire logic m_axi_rvalid_i,  // read data valid
    input wire logic m_axi_rready_o,  // read data ready
    // AXI4-Lite subordinate
    input wire logic [11:0] s_axil_awaddr_i,  // write address
    input wire logic [2:0] s_axil_awprot_i,  // write protection
    input wire logic s_axil_awvalid_i,  // write address valid
    input wire logic s_axil_awready_o,  // write address ready
    input wire logic [31:0] s_axil_wdata_i,  // write data
    input wire logic [3:0] s_axil_wstrb_i,  // write strobes
    input wire logic s_axil_wvalid_i,  // write data valid
    input wire logic s_axil_wready_o,  // write data ready
    input wire logic [1:0] s_axil_bresp_o,  // write response
    input wire logic s_axil_bvalid_o,  // write response valid
    input wire logic s_axil_bready_i,  // write response ready
    input wire logic [11:0] s_axil_araddr_i,  // read address
    input wire logic [2:0] s_axil_arprot_i,  // read protection
    input wire logic s_axil_arvalid_i,  // read address valid
    input wire logic s_axil_arready_o,  // read address ready
    input wire logic [31:0] s_axil_rdata_o,  // read data
    input wire logic [1:0] s_axil_rresp_o,  // read response
    input wire logic s_axil_rvalid_o,  // read data valid
    input wire logic s_axil_rready_i,  // read data ready
    // Key port
    input wire logic key_valid_i,  // key valid
    input wire logic key_ready_o,  // key ready
    input wire logic [3:0] key_slot_i,  // key slot
    input wire logic [511:0] key_data_i,  // key bytes
    input wire logic [6:0] key_len_i,  // key length in bytes
    input wire logic [31:0] key_policy_i,  // slot policy
    // Interrupts
    input wire logic [hce_pkg::cfg_of(Config).num_queues-1:0] irq_cq_o,  // per queue
    input wire logic irq_err_o  // error interrupt
);

  import hce_pkg::*;

  localparam cfg_t Cfg = cfg_of(Config);
  localparam int unsigned DataWidth = Cfg.axi_data_w;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam logic [2:0] FullSize = 3'($clog2(BeatBytes));
  localparam int unsigned RdOutstanding = Cfg.rd_outstanding;
  localparam int unsigned WrOutstanding = Cfg.wr_outstanding;
  localparam logic [5:0] WrIdBase = 6'h20;  // write IDs are 0x20 + slot
  localparam logic [5:0] MaxRdId = 6'd15;  // read IDs are 0 to 15
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0010;
  localparam logic [2:0] ProtData = 3'b010;  // unprivileged, non-secure, data
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [7:0] MaxLen = 8'd15;  // 16 beats
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned CntW = 8;  // in-flight counters
  localparam int unsigned NumIds = 64;
  localparam int unsigned AwFifoDepth = 16;  // AW lengths awaiting their W beats
  localparam int unsigned AwPtrW = $clog2(AwFifoDepth);

  // -----------------------------------------------------------------------------------------
  // Handshakes: valid held until ready, payload stable and known while valid
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width(6 + 64 + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4)
  ) u_aw_hs_chk (
      .clk_i(aclk_i),
      .rst_ni(arst_ni),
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
  ) u_w_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(m_axi_wvalid_o),
      .ready_i(m_axi_wready_i),
      .data_i ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  );

  hce_hs_chk #(
      .Width(6 + 2)
  ) u_b_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(m_axi_bvalid_i),
      .ready_i(m_axi_bready_o),
      .data_i ({m_axi_bid_i, m_axi_bresp_i})
  );

  hce_hs_chk #(
      .Width(6 + 64 + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4)
  ) u_ar_hs_chk (
      .clk_i(aclk_i),
      .rst_ni(arst_ni),
      .valid_i(m_axi_arvalid_o),
      .ready_i(m_axi_arready_i),
      .data_i({
        m_axi_arid_o,
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arlock_o,
        m_axi_arcache_o,
        m_axi_arprot_o,
        m_axi_arqos_o,
        m_axi_arregion_o
      })
  );

  hce_hs_chk #(
      .Width(6 + DataWidth + 2 + 1)
  ) u_r_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(m_axi_rvalid_i),
      .ready_i(m_axi_rready_o),
      .data_i ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  );

  hce_hs_chk #(
      .Width(12 + 3)
  ) u_lite_aw_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(s_axil_awvalid_i),
      .ready_i(s_axil_awready_o),
      .data_i ({s_axil_awaddr_i, s_axil_awprot_i})
  );

  hce_hs_chk #(
      .Width(32 + 4)
  ) u_lite_w_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(s_axil_wvalid_i),
      .ready_i(s_axil_wready_o),
      .data_i ({s_axil_wdata_i, s_axil_wstrb_i})
  );

  hce_hs_chk #(
      .Width(2)
  ) u_lite_b_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(s_axil_bvalid_o),
      .ready_i(s_axil_bready_i),
      .data_i (s_axil_bresp_o)
  );

  hce_hs_chk #(
      .Width(12 + 3)
  ) u_lite_ar_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(s_axil_arvalid_i),
      .ready_i(s_axil_arready_o),
      .data_i ({s_axil_araddr_i, s_axil_arprot_i})
  );

  hce_hs_chk #(
      .Width(32 + 2)
  ) u_lite_r_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(s_axil_rvalid_o),
      .ready_i(s_axil_rready_i),
      .data_i ({s_axil_rdata_o, s_axil_rresp_o})
  );

  hce_hs_chk #(
      .Width(4 + 512 + 7 + 32)
  ) u_key_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(key_valid_i),
      .ready_i(key_ready_o),
      .data_i ({key_slot_i, key_data_i, key_len_i, key_policy_i})
  );

  // -----------------------------------------------------------------------------------------
  // Armed after the first reset: the simulator's random initial values can make a clock edge
  // at time 0 with arst_ni high and every counter below at a random value.
  // -----------------------------------------------------------------------------------------
  // The initial value is the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  // Set at a clock edge inside the first reset (aclk runs while arst_ni is low).
  always @(posedge aclk_i) begin
    if (!arst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !arst_ni || !chk_armed;

  // -----------------------------------------------------------------------------------------
  // Handshake events
  // -----------------------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic r_last_fire;
  logic lite_aw_fire;
  logic lite_w_fire;
  logic lite_b_fire;
  logic lite_ar_fire;
  logic lite_r_fire;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign r_last_fire = r_fire && m_axi_rlast_i;
  assign lite_aw_fire = s_axil_awvalid_i && s_axil_awready_o;
  assign lite_w_fire = s_axil_wvalid_i && s_axil_wready_o;
  assign lite_b_fire = s_axil_bvalid_o && s_axil_bready_i;
  assign lite_ar_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign lite_r_fire = s_axil_rvalid_o && s_axil_rready_i;

  // -----------------------------------------------------------------------------------------
  // Burst attributes: page end of a burst (start aligned down to the beat, plus its bytes)
  // -----------------------------------------------------------------------------------------
  logic [12:0] aw_burst_end;
  logic [12:0] ar_burst_end;

  assign aw_burst_end = (13'(m_axi_awaddr_o[11:0]) & ~13'(BeatBytes - 1)) +
                        13'((32'(m_axi_awlen_o) + 32'd1) * BeatBytes);
  assign ar_burst_end = (13'(m_axi_araddr_o[11:0]) & ~13'(BeatBytes - 1)) +
                        13'((32'(m_axi_arlen_o) + 32'd1) * BeatBytes);

  a_aw_incr :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> m_axi_awburst_o == BurstIncr)
  else $error("AW burst type is not INCR");
  a_aw_len :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> m_axi_awlen_o <= MaxLen)
  else $error("AW burst longer than 16 beats");
  a_aw_size :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> m_axi_awsize_o == FullSize)
  else $error("AWSIZE is not the full data width");
  a_aw_4k :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> aw_burst_end <= 13'(PageBytes))
  else $error("AW burst crosses a 4 KiB boundary");
  a_aw_attr :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> m_axi_awcache_o == CacheModifiable && !m_axi_awlock_o &&
                          m_axi_awqos_o == '0 && m_axi_awprot_o == ProtData &&
                          m_axi_awregion_o == '0)
  else $error("AWCACHE, AWLOCK, AWQOS, AWPROT or AWREGION not as specified");
  a_aw_id :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_awvalid_o |-> m_axi_awid_o >= WrIdBase &&
                          m_axi_awid_o < WrIdBase + 6'(WrOutstanding))
  else $error("AWID is not 0x20 + a write slot");

  a_ar_incr :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arburst_o == BurstIncr)
  else $error("AR burst type is not INCR");
  a_ar_len :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arlen_o <= MaxLen)
  else $error("AR burst longer than 16 beats");
  a_ar_size :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arsize_o == FullSize)
  else $error("ARSIZE is not the full data width");
  a_ar_4k :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> ar_burst_end <= 13'(PageBytes))
  else $error("AR burst crosses a 4 KiB boundary");
  a_ar_attr :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arcache_o == CacheModifiable && !m_axi_arlock_o &&
                          m_axi_arqos_o == '0 && m_axi_arprot_o == ProtData &&
                          m_axi_arregion_o == '0)
  else $error("ARCACHE, ARLOCK, ARQOS, ARPROT or ARREGION not as specified");
  // Read IDs are 0 to 15 (integration guide): one per read-buffer slot, which may be more IDs
  // than bursts in flight (the in-flight count is checked below).
  a_ar_id :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arid_o <= MaxRdId)
  else $error("ARID above 15");

  // -----------------------------------------------------------------------------------------
  // IDs in flight: set at the address handshake, cleared at the last response
  // -----------------------------------------------------------------------------------------
  logic [NumIds-1:0] rd_id_busy_q;
  logic [NumIds-1:0] rd_id_busy_d;
  logic [NumIds-1:0] wr_id_busy_q;
  logic [NumIds-1:0] wr_id_busy_d;
  logic [  CntW-1:0] rd_inflight_q;
  logic [  CntW-1:0] rd_inflight_d;
  logic [  CntW-1:0] wr_inflight_q;
  logic [  CntW-1:0] wr_inflight_d;

  always_comb begin
    rd_id_busy_d = rd_id_busy_q;
    if (r_last_fire) rd_id_busy_d[m_axi_rid_i] = 1'b0;
    if (ar_fire) rd_id_busy_d[m_axi_arid_o] = 1'b1;
  end

  always_comb begin
    wr_id_busy_d = wr_id_busy_q;
    if (b_fire) wr_id_busy_d[m_axi_bid_i] = 1'b0;
    if (aw_fire) wr_id_busy_d[m_axi_awid_o] = 1'b1;
  end

  always_comb begin
    rd_inflight_d = rd_inflight_q + CntW'(ar_fire) - CntW'(r_last_fire);
    wr_inflight_d = wr_inflight_q + CntW'(aw_fire) - CntW'(b_fire);
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      rd_id_busy_q  <= '0;
      wr_id_busy_q  <= '0;
      rd_inflight_q <= '0;
      wr_inflight_q <= '0;
    end else begin
      rd_id_busy_q  <= rd_id_busy_d;
      wr_id_busy_q  <= wr_id_busy_d;
      rd_inflight_q <= rd_inflight_d;
      wr_inflight_q <= wr_inflight_d;
    end
  end

  a_ar_id_unique :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      ar_fire |-> !rd_id_busy_q[m_axi_arid_o] || (r_last_fire && m_axi_rid_i == m_axi_arid_o))
  else $error("ARID reused while a burst of that ID is in flight");
  a_aw_id_unique :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      aw_fire |-> !wr_id_busy_q[m_axi_awid_o] || (b_fire && m_axi_bid_i == m_axi_awid_o))
  else $error("AWID reused while a burst of that ID is in flight");
  a_r_for_inflight :
  assert property (@(posedge aclk_i) disable iff (chk_off) r_fire |-> rd_id_busy_q[m_axi_rid_i])
  else $error("read data for an ID with no burst in flight");
  a_b_for_inflight :
  assert property (@(posedge aclk_i) disable iff (chk_off) b_fire |-> wr_id_busy_q[m_axi_bid_i])
  else $error("write response for an ID with no burst in flight");
  a_rd_outstanding :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      ar_fire |-> 32'(rd_inflight_q) < RdOutstanding || r_last_fire)
  else $error("more read bursts in flight than the configuration allows");
  a_wr_outstanding :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      aw_fire |-> 32'(wr_inflight_q) < WrOutstanding || b_fire)
  else $error("more write bursts in flight than the configuration allows");

  // -----------------------------------------------------------------------------------------
  // W bursts in AW order, WLAST on each burst's last beat only, W ahead of AW within bounds
  // -----------------------------------------------------------------------------------------
  // AXI4 lets W run ahead of its AW (AMBA AXI and ACE Protocol Specification, section A3.3.1);
  // the block sends a burst's W without waiting for AWREADY (integration guide). W burst n
  // belongs to AW n. Entry n of aw_len_q holds AWLEN of burst n while its AW leads, or the beats
  // - 1 its W sent while its W leads; whichever side comes second compares. The write DMA
  // grants a burst only with room in its two-entry AW register slice: at most WLeadMax W bursts
  // begin before their AW handshake.
  localparam int unsigned WLeadMax = 2;
  logic [7:0] aw_len_q[AwFifoDepth];
  logic [CntW-1:0] aw_n_q;  // AW handshakes
  logic [CntW-1:0] wl_n_q;  // W bursts ended
  logic [7:0] w_beat_q;  // beats of the current W burst before this one
  logic signed [CntW-1:0] aw_ahead;  // AW handshakes minus W bursts ended
  logic signed [CntW-1:0] w_ahead;  // W bursts begun, the offered one included, minus AWs
  logic w_wlast;
  logic aw_known;  // the current W burst's AW was accepted before this cycle
  logic aw_same;  // the current W burst's AW is accepted in this cycle
  logic aw_late;  // this cycle's AW finds its W burst ended
  logic [7:0] w_len;  // AWLEN of the current W burst, when known
  logic w_len_bad;
  logic aw_len_bad;
  logic w_lead_bad;

  assign w_wlast = w_fire && m_axi_wlast_o;
  assign aw_ahead = signed'(aw_n_q - wl_n_q);
  assign w_ahead = signed'(wl_n_q + CntW'(1) - aw_n_q);
  assign aw_known = (aw_ahead > 0);
  assign aw_same = aw_fire && (aw_ahead == 0);
  assign aw_late = aw_fire && (aw_ahead < 0);
  assign w_len = aw_known ? aw_len_q[wl_n_q[AwPtrW-1:0]] : m_axi_awlen_o;

  always_comb begin : w_order_flags
    if (aw_known || aw_same) begin
      w_len_bad = w_fire && (m_axi_wlast_o != (w_beat_q == w_len));
    end else begin
      w_len_bad = w_fire && (w_beat_q >= 8'(MaxLen)) && ((w_beat_q > 8'(MaxLen)) || !m_axi_wlast_o);
    end
    aw_len_bad = aw_late && (m_axi_awlen_o != aw_len_q[aw_n_q[AwPtrW-1:0]]);
    w_lead_bad = m_axi_wvalid_o && (w_beat_q == '0) && !aw_same &&
                 (w_ahead > signed'(CntW'(WLeadMax)));
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      aw_n_q   <= '0;
      wl_n_q   <= '0;
      w_beat_q <= '0;
    end else begin
      aw_n_q <= aw_n_q + CntW'(aw_fire);
      wl_n_q <= wl_n_q + CntW'(w_wlast);
      if (w_fire) w_beat_q <= m_axi_wlast_o ? 8'd0 : w_beat_q + 8'd1;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (aw_fire && (aw_known || (aw_same && !w_wlast))) begin
      aw_len_q[aw_n_q[AwPtrW-1:0]] <= m_axi_awlen_o;
    end
    if (w_wlast && !aw_known && !aw_same) begin
      aw_len_q[wl_n_q[AwPtrW-1:0]] <= w_beat_q;
    end
  end

  a_wlast :
  assert property (@(posedge aclk_i) disable iff (chk_off) !w_len_bad)
  else $error("WLAST not on the last beat of the burst");
  a_w_aw_order :
  assert property (@(posedge aclk_i) disable iff (chk_off) !aw_len_bad)
  else $error("AWLEN does not match the beats of its W burst, which ended earlier");
  a_w_lead :
  assert property (@(posedge aclk_i) disable iff (chk_off) !w_lead_bad)
  else $error("W burst begun more than %0d bursts ahead of its AW", WLeadMax);
  a_aw_fifo :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      (aw_ahead < signed'(CntW'(AwFifoDepth))) && (aw_ahead > -signed'(CntW'(AwFifoDepth))))
  else $error("checker: AW and W more bursts apart than it tracks");

  // -----------------------------------------------------------------------------------------
  // AXI4-Lite: responses only for accepted requests; OKAY, or SLVERR for a write
  // -----------------------------------------------------------------------------------------
  logic [CntW-1:0] lite_aw_cnt_q;
  logic [CntW-1:0] lite_w_cnt_q;
  logic [CntW-1:0] lite_b_cnt_q;
  logic [CntW-1:0] lite_ar_cnt_q;
  logic [CntW-1:0] lite_r_cnt_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      lite_aw_cnt_q <= '0;
      lite_w_cnt_q  <= '0;
      lite_b_cnt_q  <= '0;
      lite_ar_cnt_q <= '0;
      lite_r_cnt_q  <= '0;
    end else begin
      lite_aw_cnt_q <= lite_aw_cnt_q + CntW'(lite_aw_fire);
      lite_w_cnt_q  <= lite_w_cnt_q + CntW'(lite_w_fire);
      lite_b_cnt_q  <= lite_b_cnt_q + CntW'(lite_b_fire);
      lite_ar_cnt_q <= lite_ar_cnt_q + CntW'(lite_ar_fire);
      lite_r_cnt_q  <= lite_r_cnt_q + CntW'(lite_r_fire);
    end
  end

  a_lite_b_after_aw_w :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      s_axil_bvalid_o |-> lite_aw_cnt_q != lite_b_cnt_q && lite_w_cnt_q != lite_b_cnt_q)
  else $error("AXI4-Lite B before its write address and data were accepted");
  a_lite_r_after_ar :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      s_axil_rvalid_o |-> lite_ar_cnt_q != lite_r_cnt_q)
  else $error("AXI4-Lite R before its read address was accepted");
  // A refused access answers SLVERR (CSR periphery specification, "Responses"); DECERR and
  // EXOKAY are never returned.
  a_lite_bresp :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      s_axil_bvalid_o |-> s_axil_bresp_o inside {RespOkay, RespSlvErr})
  else $error("AXI4-Lite write response is neither OKAY nor SLVERR");
  a_lite_rresp :
  assert property (@(posedge aclk_i) disable iff (chk_off)
      s_axil_rvalid_o |-> s_axil_rresp_o inside {RespOkay, RespSlvErr})
  else $error("AXI4-Lite read response is neither OKAY nor SLVERR");


endmodule

`default_nettype wire
