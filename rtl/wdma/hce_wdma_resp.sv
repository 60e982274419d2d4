// Write DMA response tracking: burst slots, write responses and per-source done.
//
// Function: each burst in flight holds one of NumOutstanding slots (AXI write ID = 0x20 + slot). A
// slot records its B response, any uncorrectable buffer error seen on its W beats, and its
// command's job, which its error events name. Each source keeps its granted bursts, and its
// commands of zero bytes, in an order FIFO; the head retires as soon as its B response is in
// (zero-byte commands at once), which frees its slot and folds its outcome into the command's first
// error. The command's last burst pushes one done record. Done therefore follows every B response
// of the command and keeps command order per source even when responses of different IDs return out
// of order.
// Slots never wait for a done consumer: a source may start the last burst of a command (or
// retire a zero-byte command) only while it holds a done credit (done_room_o), so its done
// FIFO always has room when a command ends.
// Latency: done_valid_o 1 cycle after the B handshake of the command's last outstanding burst:
// the B is matched to its slot and to each order FIFO head in its handshake cycle, and the
// done FIFO is written at that edge. A burst whose B does not come within the time-out
// (hce_wdma_timeout) retires with ST_WR_TIMEOUT and keeps its slot until the late B.
// Handshakes: done is valid/ready; B is always taken; alloc, zero and ecc are strobes.

`default_nettype none

module hce_wdma_resp #(
    parameter int unsigned NumOutstanding = 8,  // burst slots, 1..8
    parameter int unsigned NumSources     = 5   // write sources
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Slot allocation for a granted burst
    output logic slot_avail_o,  // a slot is free
    output logic [$clog2(NumOutstanding+1)-1:0] slot_idx_o,  // the free slot granted
    input wire logic [NumSources-1:0] alloc_i,  // burst granted, one-hot
    input wire logic alloc_last_i,  // its command's last burst
    input wire hce_pkg::job_id_t alloc_job_i,  // its command's job, kept for its error events
    // Order FIFO space, done credits and zero-byte commands
    output logic [NumSources-1:0] ord_ready_o,  // an entry can be pushed
    output logic [NumSources-1:0] done_room_o,  // a command may end
    input wire logic [NumSources-1:0] zero_i,  // zero-byte command retired
    // Uncorrectable buffer error on a W beat
    input wire logic ecc_i,  // strobe
    input wire logic [$clog2(NumOutstanding+1)-1:0] ecc_slot_i,  // slot of the W burst
    // AXI4 write response
    input wire logic b_valid_i,  // B handshake
    input wire logic [hce_pkg::AXI_ID_W-1:0] b_id_i,  // BID
    input wire logic [1:0] b_resp_i,  // BRESP
    // Done per source, in command order
    output logic [NumSources-1:0] done_valid_o,  // command complete
    input wire logic [NumSources-1:0] done_ready_i,  // done taken
    output hce_pkg::wr_done_t [NumSources-1:0] done_o,  // source, status, error address
    output logic b_ev_valid_o,  // pulse: a B response with SLVERR or DECERR (RAS event)
    output hce_pkg::ras_event_t b_ev_o,  // AXI_CPL for the completion writer, else AXI_WR
    // Response time-outs (hce_wdma_timeout): tick and limit, the bus's AW and WLAST
    // handshakes of a slot, quarantine
    input wire logic to_tick_i,  // RAS unit time-out tick
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] to_limit_i,  // WR_LIMIT (0: off)
    input wire logic aw_i,  // AW handshake
    input wire logic [$clog2(NumOutstanding+1)-1:0] aw_slot_i,  // its slot
    input wire logic wlast_i,  // WLAST handshake
    input wire logic [$clog2(NumOutstanding+1)-1:0] wlast_slot_i,  // its slot
    output logic [$clog2(NumOutstanding+1)-1:0] to_quar_o,  // slots quarantined
    output logic to_stuck_o,  // pulse: a time-out found no quarantine room
    output logic to_ev_valid_o,  // pulse: a time-out (RAS event)
    output hce_pkg::ras_event_t to_ev_o,
    output logic [NumOutstanding-1:0] slot_tout_o,  // slots whose B timed out
    // Status
    output logic idle_o  // no slot busy
);

  import hce_pkg::*;
  import hce_wdma_pkg::*;

  localparam int unsigned SlotW = $clog2(NumOutstanding + 1);  // slot index bits
  localparam int unsigned OrdDepth = NumOutstanding + 2;  // bursts in flight and zeros
  localparam int unsigned OrdW = SlotW + 2;  // {zero, last, slot}
  localparam int unsigned DoneDepth = 4;  // commands ended, done not taken
  localparam int unsigned DoneCntW = $clog2(DoneDepth + 1);
  localparam int unsigned WrbufSrcLsb = 8;  // source field of a WRBUF error address

  if (NumOutstanding < 1 || NumOutstanding > MAX_OUTSTANDING) begin : gen_bad_outstanding
    $error("hce_wdma_resp: NumOutstanding must be 1 to 8");
  end
  if (NumSources < 2 || NumSources > 8) begin : gen_bad_sources
    $error("hce_wdma_resp: NumSources must be 2 to 8");
  end

  // ---------------------------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------------------------
  logic [NumOutstanding-1:0] slot_busy_q;  // burst in flight
  logic [NumOutstanding-1:0] slot_bdone_q;  // its B response is in
  logic [NumOutstanding-1:0] slot_ecc_q;  // a W beat had an uncorrectable buffer error
  logic [1:0] slot_resp_q[NumOutstanding];
  logic [NumOutstanding-1:0] slot_cpl_q;  // the burst is the completion writer's (source 0)
  job_id_t [NumOutstanding-1:0] slot_job_q;  // the burst's job (a core's output burst)
  logic [NumOutstanding-1:0] slot_free;  // retired this cycle (from the retire logic)
  logic [NumOutstanding-1:0] slot_alloc;
  logic [NumOutstanding-1:0] slot_b;
  logic [NumOutstanding-1:0] slot_ecc;
  logic alloc_any;

  assign alloc_any = (alloc_i != '0);

  // Lowest free slot (an 8-input priority encoder).
  always_comb begin : slot_pick
    slot_avail_o = 1'b0;
    slot_idx_o   = '0;
    for (int unsigned k = NumOutstanding; k > 0; k--) begin
      if (!slot_busy_q[k-1]) begin
        slot_avail_o = 1'b1;
        slot_idx_o   = SlotW'(k - 1);
      end
    end
  end

  // Slot events. The B response is taken at the port (BREADY is always high) and recorded at
  // the edge of its handshake; its slot and the order FIFO heads that wait for it see it in the
  // handshake cycle, so a head retires at that edge and its done is valid the cycle after. From
  // the port: the 6-bit BID compare per slot, each head's slot select, the pop, and the
  // registers they enable (slot table, order FIFO pointers, done FIFO, first-error registers).
  // A B response for a slot that is not in flight (one left over from before a reset) is
  // ignored; the bound checker flags it.
  always_comb begin : slot_events
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      slot_alloc[k] = alloc_any && (slot_idx_o == SlotW'(k));
      slot_b[k] = b_valid_i && slot_busy_q[k] && (b_id_i == (WR_ID_BASE + AXI_ID_W'(k)));
      slot_ecc[k] = ecc_i && (ecc_slot_i == SlotW'(k));
    end
  end

  // Response time-outs. A timed-out slot retires as if its B had come (ST_WR_TIMEOUT) but stays
  // busy, quarantined, until its late B arrives: its AXI ID is not reused before that.
  logic [NumOutstanding-1:0] slot_tout;
  logic [NumOutstanding-1:0] slot_quar;
  logic [NumOutstanding-1:0] slot_aw;
  logic [NumOutstanding-1:0] slot_wlast;
  logic [NumOutstanding-1:0] slot_release;  // busy ends: retired, or a quarantine's late B

  always_comb begin : slot_time_events
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      slot_aw[k] = aw_i && (aw_slot_i == SlotW'(k));
      slot_wlast[k] = wlast_i && (wlast_slot_i == SlotW'(k));
      slot_release[k] = (slot_free[k] && (!slot_tout[k] || slot_bdone_q[k] || slot_b[k])) ||
                        (slot_quar[k] && slot_b[k]);
    end
  end

  assign slot_tout_o = slot_tout;

  hce_wdma_timeout #(
      .NumOutstanding(NumOutstanding)
  ) u_timeout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_i      (to_tick_i),
      .limit_i     (to_limit_i),
      .alloc_i     (slot_alloc),
      .cpl_i       (slot_cpl_q),
      .job_i       (slot_job_q),
      .aw_i        (slot_aw),
      .wlast_i     (slot_wlast),
      .b_i         (slot_b),
      .bdone_i     (slot_bdone_q),
      .free_i      (slot_free),
      .tout_o      (slot_tout),
      .quar_o      (slot_quar),
      .quar_count_o(to_quar_o),
      .stuck_o     (to_stuck_o),
      .ev_valid_o  (to_ev_valid_o),
      .ev_o        (to_ev_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_reg
    if (!rst_ni) begin
      slot_busy_q  <= '0;
      slot_bdone_q <= '0;
      slot_ecc_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < NumOutstanding; k++) begin
        if (slot_alloc[k]) begin
          slot_busy_q[k]  <= 1'b1;
          slot_bdone_q[k] <= 1'b0;
          slot_ecc_q[k]   <= 1'b0;
        end else begin
          if (slot_release[k]) begin
            slot_busy_q[k] <= 1'b0;
          end
          if (slot_b[k]) begin
            slot_bdone_q[k] <= 1'b1;
          end
          if (slot_ecc[k]) begin
            slot_ecc_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // Response code: datapath, written with the B response.
  always_ff @(posedge clk_i) begin : slot_resp_reg
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      if (slot_b[k]) begin
        slot_resp_q[k] <= b_resp_i;
      end
      if (slot_alloc[k]) begin
        slot_cpl_q[k] <= alloc_i[0];
        slot_job_q[k] <= alloc_job_i;
      end
    end
  end

  // RAS event of an error response, one per B (registered). A core's burst names its job
  // (job_valid, queue and sq_index), as that job's completion detail does; a record write's
  // names none (the queue manager reports the failed record with its job).
  logic    b_err;
  logic    b_cpl;
  job_id_t b_job;

  always_comb begin : b_err_decode
    b_err = 1'b0;
    b_cpl = 1'b0;
    b_job = '0;
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      if (slot_b[k]) begin
        b_err = b_resp_i[1];
        b_cpl = slot_cpl_q[k];
        b_job = slot_job_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : b_ev_regs
    if (!rst_ni) begin
      b_ev_valid_o <= 1'b0;
      b_ev_o       <= '0;
    end else begin
      b_ev_valid_o <= b_err;
      if (b_err) begin
        b_ev_o               <= '0;
        b_ev_o.err.src       <= b_cpl ? RAS_SRC_AXI_CPL : RAS_SRC_AXI_WR;
        b_ev_o.err.cls       <= (b_resp_i == RESP_DECERR) ? RAS_CLASS_DECERR : RAS_CLASS_SLVERR;
        b_ev_o.err.addr      <= RAS_ADDR_W'(b_id_i);
        b_ev_o.err.job_valid <= !b_cpl;
        b_ev_o.err.queue     <= b_cpl ? '0 : b_job.queue;
        b_ev_o.sq_index      <= b_cpl ? '0 : b_job.sq_index;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-source order FIFO, retire and done
  // ---------------------------------------------------------------------------------------------
  logic [NumOutstanding-1:0] src_free[NumSources];

  for (genvar s = 0; s < NumSources; s++) begin : gen_src
    logic                         ord_push;
    logic     [         OrdW-1:0] ord_wdata;
    logic                         ord_valid;
    logic                         ord_pop;
    logic     [         OrdW-1:0] ord_rdata;
    logic                         hd_zero;
    logic                         hd_last;
    logic     [        SlotW-1:0] hd_slot;
    logic                         hd_bdone;
    logic                         hd_tout;
    logic                         hd_ecc;
    logic     [              1:0] hd_resp;
    status_e                      hd_status;
    status_e                      cmd_status_q;  // first error of the command so far
    status_e                      cmd_status_d;
    logic     [WR_ERR_ADDR_W-1:0] cmd_addr_q;  // its error address
    logic     [WR_ERR_ADDR_W-1:0] cmd_addr_d;
    logic     [WR_ERR_ADDR_W-1:0] hd_addr;  // head burst's: AXI ID, or {source, beat 0}
    logic                         cmd_end;  // a command's last burst or a zero-byte command starts
    logic                         done_push;
    logic                         done_pop;
    wr_done_t                     done_wdata;
    // The count is not needed: avail_o is the only limit.
    // verilator lint_off UNUSEDSIGNAL
    logic     [     DoneCntW-1:0] done_credit_count;
    // verilator lint_on UNUSEDSIGNAL

    assign ord_push  = zero_i[s] || alloc_i[s];
    assign ord_wdata = zero_i[s] ? {1'b1, 1'b1, {SlotW{1'b0}}} : {1'b0, alloc_last_i, slot_idx_o};

    hce_fifo_sync #(
        .Width(OrdW),
        .Depth(OrdDepth)
    ) u_ord_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(ord_push),
        .wr_ready_o(ord_ready_o[s]),
        .wr_data_i (ord_wdata),
        .rd_valid_o(ord_valid),
        .rd_ready_i(ord_pop),
        .rd_data_o (ord_rdata),
        // verilator lint_off PINCONNECTEMPTY
        .level_o   ()                 // fill level not needed: the ready and valid flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );

    assign hd_zero = ord_rdata[OrdW-1];
    assign hd_last = ord_rdata[OrdW-2];
    assign hd_slot = ord_rdata[SlotW-1:0];

    // Head burst's slot: B received (before, or in this cycle from the port), buffer error,
    // response code.
    always_comb begin : head_lookup
      hd_bdone = 1'b0;
      hd_tout  = 1'b0;
      hd_ecc   = 1'b0;
      hd_resp  = RESP_OKAY;
      for (int unsigned k = 0; k < NumOutstanding; k++) begin
        if (hd_slot == SlotW'(k)) begin
          hd_bdone = slot_bdone_q[k] || slot_b[k] || slot_tout[k];
          hd_tout  = slot_tout[k];
          hd_ecc   = slot_ecc_q[k];
          hd_resp  = slot_b[k] ? b_resp_i : slot_resp_q[k];
        end
      end
    end

    // Head burst's outcome: a buffer error first, then the B response.
    always_comb begin : head_status
      hd_status = ST_OK;
      if (hd_zero) begin
        hd_status = ST_OK;
      end else if (hd_ecc) begin
        hd_status = ST_ECC_WRBUF;
      end else if (hd_tout) begin
        hd_status = ST_WR_TIMEOUT;
      end else if (hd_resp == RESP_SLVERR) begin
        hd_status = ST_WR_SLVERR;
      end else if (hd_resp == RESP_DECERR) begin
        hd_status = ST_WR_DECERR;
      end
    end

    assign ord_pop   = ord_valid && (hd_zero || hd_bdone);
    assign done_push = ord_pop && hd_last;
    assign done_pop  = done_valid_o[s] && done_ready_i[s];

    always_comb begin : head_free
      for (int unsigned k = 0; k < NumOutstanding; k++) begin
        src_free[s][k] = ord_pop && !hd_zero && (hd_slot == SlotW'(k));
      end
    end

    // Error address of the head burst: a buffer error names the source (bits 10:8; the beat
    // is in the log record), a response error the burst's AXI ID.
    assign hd_addr = hd_ecc ? WR_ERR_ADDR_W'(unsigned'(s) << WrbufSrcLsb) :
                              WR_ERR_ADDR_W'(WR_ID_BASE + AXI_ID_W'(hd_slot));

    // First error of the command: kept until the command's last burst retires.
    always_comb begin : cmd_status_next
      cmd_status_d = cmd_status_q;
      cmd_addr_d   = cmd_addr_q;
      if (cmd_status_q == ST_OK) begin
        cmd_status_d = hd_status;
        cmd_addr_d   = hd_addr;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : cmd_addr_reg
      if (!rst_ni) begin
        cmd_addr_q <= '0;
      end else if (ord_pop) begin
        cmd_addr_q <= hd_last ? '0 : cmd_addr_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : cmd_status_reg
      if (!rst_ni) begin
        cmd_status_q <= ST_OK;
      end else if (ord_pop) begin
        cmd_status_q <= hd_last ? ST_OK : cmd_status_d;
      end
    end

    // Done credits: one per command that has ended (or may end) and whose done is not taken.
    assign cmd_end = (alloc_i[s] && alloc_last_i) || zero_i[s];

    hce_credit_cnt #(
        .MaxCredits(DoneDepth)
    ) u_done_credit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .take_i (cmd_end),
        .give_i (done_pop),
        .avail_o(done_room_o[s]),
        .count_o(done_credit_count)
    );

    assign done_wdata.source   = SRC_ID_W'(s);
    assign done_wdata.status   = cmd_status_d;
    assign done_wdata.err_addr = (cmd_status_d == ST_OK) ? '0 : cmd_addr_d;

    // Never full on a push: the done credits bound its entries.
    hce_fifo_sync #(
        .Width($bits(wr_done_t)),
        .Depth(DoneDepth)
    ) u_done_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(done_push),
        // verilator lint_off PINCONNECTEMPTY
        .wr_ready_o(),                 // always high on a push: the done credits reserve the entry
        // verilator lint_on PINCONNECTEMPTY
        .wr_data_i (done_wdata),
        .rd_valid_o(done_valid_o[s]),
        .rd_ready_i(done_ready_i[s]),
        .rd_data_o (done_o[s]),
        // verilator lint_off PINCONNECTEMPTY
        .level_o   ()                  // fill level not needed: the ready and valid flags suffice
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // A slot is freed by the one source whose order FIFO head holds it.
  always_comb begin : slot_free_merge
    slot_free = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      slot_free = slot_free | src_free[s];
    end
  end

  // A quarantined slot still has a burst on the bus: the unit is not idle until its late B.
  assign idle_o = (slot_busy_q == '0);

endmodule

`default_nettype wire
