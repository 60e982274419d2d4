// Read DMA protocol checker, bound to every hce_rdma instance by hce_rdma_bind.sv.
//
// Function: checks the AXI4 read address and read data channels (AR valid held and payload
// stable, INCR bursts of full width and at most 16 beats, beat-aligned, never across a 4 KiB
// boundary; at most NumOutstanding bursts in flight; no ID reused while in flight; every R beat
// of an ID in flight, RLAST on the burst's last beat only; RREADY high out of reset), every
// client's command and output handshake (hce_hs_chk), the output packing (full beats but the
// last, keep 0 only on a last beat, a last beat only for a job whose last command was taken)
// and the poison status; inside: one-hot issue, drain and free selects, slot and AXI credits
// within range and against the slot table, a slot taken only when free and freed only when
// busy, the slot reservation counts (live slots per client, spare), a client holding no live
// slot free to take one, the drain's room count and no FIFO overflow, and idle.
// The outstanding-burst and ID model is kept here from the ports alone.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_rdma_chk #(
    parameter int unsigned DataWidth = 128,  // AXI data bits
    parameter int unsigned NumOutstanding = 16,  // bursts in flight
    parameter int unsigned NumSlots = 16,  // read-buffer slots
    parameter int unsigned NumClients = 9,  // clients
    parameter int unsigned OutDepth = 5,  // output FIFO entries per client
    parameter int unsigned InflightW = 2,  // drain in-flight count width
    // Derived widths, not to be overridden
    localparam int unsigned KeepW = $clog2(DataWidth / 8 + 1),
    localparam int unsigned SlotCntW = $clog2(NumSlots + 1),
    localparam int unsigned SlotW = hce_pkg::clog2_min1(NumSlots),
    localparam int unsigned AxiCntW = $clog2(NumOutstanding + 1),
    localparam int unsigned LevelW = $clog2(OutDepth + 1)
) (
    input wire logic clk_i,
    input wire logic rst_ni,
    // Commands
    input wire logic [NumClients-1:0] cmd_valid_i,
    input wire logic [NumClients-1:0] cmd_ready_o,
    input wire hce_pkg::rd_cmd_t [NumClients-1:0] cmd_i,
    // Output streams
    input wire logic [NumClients-1:0] out_valid_o,
    input wire logic [NumClients-1:0] out_ready_i,
    input wire logic [NumClients-1:0][DataWidth-1:0] out_data_o,
    input wire logic [NumClients-1:0][KeepW-1:0] out_keep_o,
    input wire logic [NumClients-1:0] out_last_o,
    input wire logic [NumClients-1:0] out_poison_o,
    input wire hce_pkg::status_e [NumClients-1:0] out_status_o,
    input wire logic [NumClients-1:0][hce_pkg::RD_ERR_ADDR_W-1:0] out_err_addr_o,
    // AXI4 AR and R
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_arid_o,
    input wire logic [hce_pkg::ADDR_W-1:0] m_axi_araddr_o,
    input wire logic [7:0] m_axi_arlen_o,
    input wire logic [2:0] m_axi_arsize_o,
    input wire logic [1:0] m_axi_arburst_o,
    input wire logic m_axi_arlock_o,
    input wire logic [3:0] m_axi_arcache_o,
    input wire logic [2:0] m_axi_arprot_o,
    input wire logic [3:0] m_axi_arqos_o,
    input wire logic [3:0] m_axi_arregion_o,
    input wire logic m_axi_arvalid_o,
    input wire logic m_axi_arready_i,
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_rid_i,
    input wire logic [DataWidth-1:0] m_axi_rdata_i,
    input wire logic [1:0] m_axi_rresp_i,
    input wire logic m_axi_rlast_i,
    input wire logic m_axi_rvalid_i,
    input wire logic m_axi_rready_o,
    input wire logic rbuf_rd_corr,
    input wire logic rbuf_rd_uncorr,
    input wire logic idle_o,
    // Internal: issue, slot table and credits
    input wire logic [NumClients-1:0] iss_gnt,
    input wire logic iss_gnt_valid,
    input wire logic iss_ar_valid,
    input wire logic [SlotW-1:0] slots_iss_slot,
    input wire logic [NumSlots-1:0] slot_busy,
    input wire logic [SlotCntW-1:0] slot_credit_count,
    input wire logic [AxiCntW-1:0] axi_credit_count,
    input wire logic [NumSlots-1:0] slot_quar_wait,
    input wire logic [NumClients-1:0][SlotCntW-1:0] resv_held_q,
    input wire logic signed [SlotCntW:0] resv_spare_q,
    input wire logic [NumClients-1:0] resv_iss_ok,
    input wire logic slots_free,
    input wire logic [NumClients-1:0] resv_end_client_q,
    // Internal: drain and packers
    input wire logic [NumClients-1:0] drain_gnt,
    input wire logic drain_slots_adv,
    input wire logic [SlotW-1:0] drain_slots_adv_slot,
    input wire logic drain_slots_adv_last,
    input wire logic [NumClients-1:0] drain_free_client,
    input wire logic [NumClients-1:0][InflightW-1:0] drain_inflight,
    input wire logic [NumClients-1:0][LevelW-1:0] pack_drain_level,
    input wire logic drain_order_overflow,
    input wire logic [NumClients-1:0] pack_overflow
);

  import hce_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned IdCount = 1 << AXI_ID_W;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BeatIdxW = $clog2(BeatBytes);
  localparam logic [2:0] SizeFull = 3'(BeatIdxW);  // ARSIZE of a full-width beat
  localparam logic [1:0] BurstIncr = 2'b01;  // ARBURST INCR
  localparam int unsigned ArW = AXI_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 4;
  localparam int unsigned RW = AXI_ID_W + DataWidth + 2 + 1;
  localparam int unsigned OutW = DataWidth + KeepW + 1 + 1 + $bits(status_e) + RD_ERR_ADDR_W;

  // The checks start at the first reset, armed at its falling edge or at a clock edge while it
  // is low: a reset low from time 0 (a synchronized reset whose flop starts at 0) has no falling
  // edge, and before the first reset the model state below is not defined. The initial value is the
  // point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  // High from the first edge after reset.
  logic rst_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rst_past_reg
    if (!rst_ni) begin
      rst_past_q <= 1'b0;
    end else begin
      rst_past_q <= 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width(ArW)
  ) u_ar_hs_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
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
      .Width(RW)
  ) u_r_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_rvalid_i),
      .ready_i(m_axi_rready_o),
      .data_i ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  );

  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    hce_hs_chk #(
        .Width($bits(rd_cmd_t))
    ) u_cmd_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cmd_valid_i[c]),
        .ready_i(cmd_ready_o[c]),
        .data_i (cmd_i[c])
    );

    hce_hs_chk #(
        .Width(OutW)
    ) u_out_hs_chk (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(out_valid_o[c]),
        .ready_i(out_ready_i[c]),
        .data_i({
          out_data_o[c],
          out_keep_o[c],
          out_last_o[c],
          out_poison_o[c],
          out_status_o[c],
          out_err_addr_o[c]
        })
    );

    // Packed stream: every beat but a job's last is full; keep 0 only on a last beat.
    a_out_full :
    assert property (@(posedge clk_i) disable iff (chk_off)
        out_valid_o[c] && !out_last_o[c] |-> out_keep_o[c] == KeepW'(BeatBytes))
    else $error("client %0d: beat before the last is not full", c);
    a_out_keep_range :
    assert property (@(posedge clk_i) disable iff (chk_off)
        out_valid_o[c] |-> out_keep_o[c] <= KeepW'(BeatBytes))
    else $error("client %0d: keep above the beat size", c);
    a_out_poison_status :
    assert property (@(posedge clk_i) disable iff (chk_off)
        out_valid_o[c] |-> (out_poison_o[c] ? (out_status_o[c] inside {ST_RD_SLVERR,
                                                 ST_RD_DECERR, ST_ECC_RDBUF, ST_RD_TIMEOUT})
                                             : (out_status_o[c] == ST_OK)))
    else $error("client %0d: poison and status disagree", c);
  end

  // -----------------------------------------------------------------------------------------------
  // AR burst form
  // -----------------------------------------------------------------------------------------------
  logic [12:0] ar_page_end;  // offset in the 4 KiB page just past the burst's last byte

  assign ar_page_end = 13'(m_axi_araddr_o[11:0]) + 13'((32'(m_axi_arlen_o) + 32'd1) * BeatBytes);

  a_ar_len :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arlen_o < 8'(MaxBeats))
  else $error("ARLEN above 15");
  a_ar_4k :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> ar_page_end <= 13'(PageBytes))
  else $error("burst at %h, ARLEN %0d crosses a 4 KiB boundary", m_axi_araddr_o, m_axi_arlen_o);
  a_ar_form :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arburst_o == BurstIncr && m_axi_arsize_o == SizeFull &&
                          m_axi_araddr_o[BeatIdxW-1:0] == '0 && !m_axi_arlock_o)
  else $error("AR is not an aligned full-width INCR burst");
  a_ar_id_range :
  assert property (@(posedge clk_i) disable iff (chk_off)
      m_axi_arvalid_o |-> m_axi_arid_o < AXI_ID_W'(NumSlots))
  else $error("ARID %0d is not a slot", m_axi_arid_o);

  // -----------------------------------------------------------------------------------------------
  // Bursts in flight, from the ports: AR handshake to RLAST handshake
  // -----------------------------------------------------------------------------------------------
  logic                    ar_hs;
  logic                    r_hs;
  logic [IdCount-1:0]      id_busy_q;
  logic [IdCount-1:0][8:0] beats_left_q;
  logic [  AxiCntW:0]      inflight_q;

  assign ar_hs = m_axi_arvalid_o && m_axi_arready_i;
  assign r_hs  = m_axi_rvalid_i && m_axi_rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : inflight_model
    if (!rst_ni) begin
      id_busy_q    <= '0;
      beats_left_q <= '0;
      inflight_q   <= '0;
    end else begin
      if (r_hs) begin
        beats_left_q[m_axi_rid_i] <= beats_left_q[m_axi_rid_i] - 9'd1;
        if (m_axi_rlast_i) begin
          id_busy_q[m_axi_rid_i] <= 1'b0;
        end
      end
      if (ar_hs) begin
        id_busy_q[m_axi_arid_o]    <= 1'b1;
        beats_left_q[m_axi_arid_o] <= 9'(m_axi_arlen_o) + 9'd1;
      end
      inflight_q <= inflight_q + (AxiCntW + 1)'(ar_hs) - (AxiCntW + 1)'(r_hs && m_axi_rlast_i);
    end
  end

  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (chk_off) ar_hs |-> !id_busy_q[m_axi_arid_o])
  else $error("ARID %0d reused while its burst is in flight", m_axi_arid_o);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (chk_off)
      inflight_q <= (AxiCntW + 1)'(NumOutstanding))
  else $error("more than %0d bursts in flight", NumOutstanding);
  a_r_id :
  assert property (@(posedge clk_i) disable iff (chk_off) r_hs |-> id_busy_q[m_axi_rid_i])
  else $error("R beat of ID %0d, which has no burst in flight", m_axi_rid_i);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (chk_off)
      r_hs && id_busy_q[m_axi_rid_i] |-> m_axi_rlast_i == (beats_left_q[m_axi_rid_i] == 9'd1))
  else $error("RLAST of ID %0d not on the burst's last beat", m_axi_rid_i);
  a_rready :
  assert property (@(posedge clk_i) disable iff (chk_off) rst_past_q |-> m_axi_rready_o)
  else $error("RREADY low out of reset");

  // -----------------------------------------------------------------------------------------------
  // Credits
  // -----------------------------------------------------------------------------------------------
  int unsigned chk_busy_count;  // slots allocated

  always_comb begin : busy_count
    chk_busy_count = 0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      chk_busy_count += 32'(slot_busy[s]);
    end
  end

  // A freed slot is no longer busy in the cycle its credit returns (slots_free), so that cycle
  // counts it neither way.
  a_slot_credits :
  assert property (@(posedge clk_i) disable iff (chk_off)
      32'(slot_credit_count) + chk_busy_count + 32'(slots_free) == NumSlots)
  else
    $error(
        "slot credits %0d disagree with %0d busy slots (%0d returning)",
        slot_credit_count,
        chk_busy_count,
        slots_free
    );
  a_axi_credits :
  assert property (@(posedge clk_i) disable iff (chk_off)
      32'(inflight_q) + 32'(axi_credit_count) <= NumOutstanding)
  else $error("AXI credits %0d with %0d bursts in flight", axi_credit_count, inflight_q);

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (chk_off)
      slot_credit_count <= SlotCntW'(NumSlots) && axi_credit_count <= AxiCntW'(NumOutstanding))
  else $error("credit count above its maximum");
  a_issue_slot_credit :
  assert property (@(posedge clk_i) disable iff (chk_off)
      iss_gnt_valid |-> slot_credit_count != '0 && !slot_busy[slots_iss_slot])
  else $error("burst issued into slot %0d with no free slot credit", slots_iss_slot);
  a_issue_axi_credit :
  assert property (@(posedge clk_i) disable iff (chk_off) iss_ar_valid |-> axi_credit_count != '0)
  else $error("AR issued with no AXI credit free");
  a_free_busy :
  assert property (@(posedge clk_i) disable iff (chk_off)
      drain_slots_adv |-> slot_busy[drain_slots_adv_slot])
  else $error("drain of slot %0d, which is not allocated", drain_slots_adv_slot);
  a_free_client :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (drain_free_client != '0) == (drain_slots_adv && drain_slots_adv_last))
  else $error("slot freed without its client, or the other way round");

  // -----------------------------------------------------------------------------------------------
  // One-hot selects
  // -----------------------------------------------------------------------------------------------
  a_iss_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      iss_gnt
  ) && (iss_gnt_valid == (iss_gnt != '0)))
  else $error("issue grant %b not one-hot", iss_gnt);
  a_drain_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      drain_gnt
  ) && (drain_slots_adv == (drain_gnt != '0)))
  else $error("drain grant %b not one-hot", drain_gnt);
  a_free_onehot :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      drain_free_client
  ) && ((drain_free_client & ~drain_gnt) == '0))
  else $error("free strobe %b not one-hot or not the granted client", drain_free_client);

  // -----------------------------------------------------------------------------------------------
  // Slot reservation. A client holds a live slot from its issue until the drain ends the slot
  // (resv_end_client_q names that client one cycle later, when its count drops); a drained slot
  // that waits for its quarantine to end (slot_quar_wait) is nobody's. So the counts add up
  // with the slot table: live slots held are the busy slots not waiting, plus the ends not yet
  // counted. The spare count is the free slots minus the clients holding no live slot; it goes
  // below zero only by the slots taken out of the pool by quarantine (plus a credit returning
  // in this cycle, which it counts one cycle later); a client holding a live slot takes another
  // only from the spare; a client holding none may always take a free slot. An end is one-hot
  // and of a client that holds a live slot.
  // -----------------------------------------------------------------------------------------------
  int unsigned                  chk_held_sum;
  int                           chk_held_none;
  logic        [NumClients-1:0] chk_held_zero;  // client holds no live slot
  int unsigned                  chk_live_count;  // busy slots not waiting for a quarantine
  int                           chk_wait_count;  // drained slots waiting for a quarantine
  int                           chk_spare;

  always_comb begin : held_sum
    chk_held_sum  = 0;
    chk_held_none = 0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      chk_held_sum += 32'(resv_held_q[c]);
      chk_held_none += 32'(resv_held_q[c] == '0);
      chk_held_zero[c] = (resv_held_q[c] == '0);
    end
    chk_live_count = 32'($countones(resv_end_client_q));
    chk_wait_count = 0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      chk_live_count += 32'(slot_busy[s] && !slot_quar_wait[s]);
      chk_wait_count += 32'(slot_quar_wait[s]);
    end
    chk_spare = 32'(signed'(resv_spare_q));
  end

  a_resv_sum :
  assert property (@(posedge clk_i) disable iff (chk_off)
      chk_held_sum == chk_live_count && ((slot_quar_wait & ~slot_busy) == '0))
  else
    $error(
        "live slots held per client (%0d) disagree with the slot table (%0d)",
        chk_held_sum,
        chk_live_count
    );
  a_resv_spare :
  assert property (@(posedge clk_i) disable iff (chk_off)
      chk_spare == 32'(slot_credit_count) - chk_held_none)
  else
    $error(
        "spare slots %0d, free %0d, clients holding none %0d",
        chk_spare,
        slot_credit_count,
        chk_held_none
    );
  a_resv_deficit :
  assert property (@(posedge clk_i) disable iff (chk_off)
      chk_spare + chk_wait_count + 32'(slots_free) >= 0)
  else
    $error("spare slots %0d below minus the %0d slots out of the pool", chk_spare, chk_wait_count);
  a_resv_take :
  assert property (@(posedge clk_i) disable iff (chk_off)
      (iss_gnt & ~chk_held_zero) != '0 |-> chk_spare > 0)
  else $error("client %b holding a live slot took another with no spare slot", iss_gnt);
  a_resv_end_held :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      resv_end_client_q
  ) && ((resv_end_client_q & chk_held_zero) == '0))
  else $error("slot end of client %b, which holds no live slot", resv_end_client_q);
  for (genvar c = 0; c < NumClients; c++) begin : gen_resv
    a_resv_none_issue :
    assert property (@(posedge clk_i) disable iff (chk_off)
        chk_held_zero[c] && slot_credit_count != '0 |-> resv_iss_ok[c])
    else $error("client %0d holds no live slot, a slot is free, and it may not take it", c);
  end
  // Cover: a client holding no live slot takes one while a drained slot waits for its
  // quarantine.
  c_resv_quar_none :
  cover property (@(posedge clk_i) disable iff (chk_off)
      chk_wait_count != 0 && chk_held_none != 0 && iss_gnt_valid &&
      ((iss_gnt & chk_held_zero) != '0));

  // -----------------------------------------------------------------------------------------------
  // Drain room and overflow
  // -----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumClients; c++) begin : gen_room
    a_room :
    assert property (@(posedge clk_i) disable iff (chk_off)
        32'(drain_inflight[c]) + 32'(pack_drain_level[c]) <= OutDepth)
    else
      $error(
          "client %0d: %0d items in flight with %0d beats queued",
          c,
          drain_inflight[c],
          pack_drain_level[c]
      );
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (chk_off)
      !drain_order_overflow && (pack_overflow == '0))
  else $error("slot order FIFO or output FIFO written while full");

  // -----------------------------------------------------------------------------------------------
  // Jobs: a last output beat needs a last command taken and not yet answered.
  // -----------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumClients; c++) begin : gen_jobs
    logic [15:0] jobs_open_q;
    logic        job_in;
    logic        job_out;

    assign job_in  = cmd_valid_i[c] && cmd_ready_o[c] && cmd_i[c].last;
    assign job_out = out_valid_o[c] && out_ready_i[c] && out_last_o[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin : jobs_model
      if (!rst_ni) begin
        jobs_open_q <= '0;
      end else begin
        jobs_open_q <= jobs_open_q + 16'(job_in) - 16'(job_out);
      end
    end

    a_job_last :
    assert property (@(posedge clk_i) disable iff (chk_off) job_out |-> jobs_open_q != '0)
    else $error("client %0d: last beat without a job whose last command was taken", c);
  end

  // -----------------------------------------------------------------------------------------------
  // RAS and idle
  // -----------------------------------------------------------------------------------------------
  a_ras_exclusive :
  assert property (@(posedge clk_i) disable iff (chk_off) !(rbuf_rd_corr && rbuf_rd_uncorr))
  else $error("one read-buffer word both corrected and uncorrectable");
  a_idle :
  assert property (@(posedge clk_i) disable iff (chk_off)
      idle_o |-> inflight_q == '0 && out_valid_o == '0 && slot_busy == '0)
  else $error("idle with bursts in flight, slots busy or output beats pending");


  // Cover points (collected with --coverage-user): the outstanding limit reached, and error
  // responses.
  c_outstanding_limit :
  cover property (@(posedge clk_i) disable iff (chk_off)
      inflight_q == (AxiCntW + 1)'(NumOutstanding));
  c_r_slverr :
  cover property (@(posedge clk_i) disable iff (chk_off) r_hs && (m_axi_rresp_i == 2'b10));
  c_r_decerr :
  cover property (@(posedge clk_i) disable iff (chk_off) r_hs && (m_axi_rresp_i == 2'b11));

endmodule

`default_nettype wire
