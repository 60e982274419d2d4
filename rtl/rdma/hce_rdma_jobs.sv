// Read DMA slot jobs and RAS events: per-slot job identity and error response bookkeeping.
//
// Function: each slot keeps its burst's client and job, written at issue. The RAS events name
// that job: the read buffer event (each drained word that corrected or could not correct, at
// its {slot, beat}), the AXI event (one per burst whose beats had an error response, at its
// RLAST, with the class and beat of the first error beat; AXI_DESC for the descriptor fetch,
// client 0, else AXI_RD; the address is the AXI ID) and the time-out event's job (the event
// itself comes from hce_rdma_timeout). For the descriptor fetch an event names the descriptor
// that holds the beat: the burst's first descriptor plus the beat's descriptors into the burst
// (the first error beat's for an AXI error, the first missing beat's for a time-out). The late
// RLAST of a timed-out burst reports nothing.
// Latency: buf_valid_o one cycle after the decoded word (rbuf_valid_i); axi_valid_o one cycle
// after the registered RLAST (r_valid_i); to_ev_o's job is registered at the time-out, in the
// edge that registers the time-out event.
// Handshakes: none; every input is a single-cycle strobe or a level.

`default_nettype none

module hce_rdma_jobs #(
    parameter int unsigned DataWidth = 128,  // AXI data bits, 64 or 128
    parameter int unsigned NumSlots = 16,  // read-buffer slots, 1..16
    parameter int unsigned NumClients = 9,  // clients, 1..9
    // Derived widths, not to be overridden
    localparam int unsigned SlotW = hce_pkg::clog2_min1(NumSlots),
    localparam int unsigned ClientW = hce_pkg::clog2_min1(NumClients),
    localparam int unsigned BurstBeats = 16,
    localparam int unsigned RcvW = $clog2(BurstBeats + 1),
    localparam int unsigned RamAddrW = $clog2(NumSlots * BurstBeats)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Issue: the granted burst takes iss_slot_i
    input wire logic iss_valid_i,  // a burst is issued now
    input wire logic [SlotW-1:0] iss_slot_i,  // its slot
    input wire logic [ClientW-1:0] iss_client_i,  // its client
    input wire logic iss_job_valid_i,  // its command names a job
    input wire hce_pkg::job_id_t iss_job_i,  // that job
    // R beats (registered AXI R channel)
    input wire logic r_valid_i,  // an R beat
    input wire logic [hce_pkg::AXI_ID_W-1:0] r_id_i,  // its RID
    input wire logic [1:0] r_resp_i,  // its RRESP
    input wire logic r_last_i,  // its RLAST
    // Slot table and time-outs
    input wire logic [NumSlots-1:0][RcvW-1:0] rcv_i,  // beats received per slot
    input wire logic [NumSlots-1:0] tout_i,  // pulse: the slot's burst timed out
    input wire logic [NumSlots-1:0] quar_i,  // the slot is quarantined
    output logic [NumSlots-1:0] desc_o,  // the slot's burst is a descriptor fetch
    // Read buffer read (address at stage 0, word at stage 2)
    input wire logic rd_en_i,  // a buffer read is issued
    input wire logic [RamAddrW-1:0] rd_addr_i,  // its {slot, beat}
    input wire logic rbuf_valid_i,  // decoded word
    input wire logic rbuf_corr_i,  // it was corrected
    input wire logic rbuf_uncorr_i,  // it is uncorrectable
    input wire logic [RamAddrW-1:0] rbuf_err_addr_i,  // its {slot, beat}
    // RAS events
    output logic buf_valid_o,  // pulse: read buffer corrected or uncorrectable
    output hce_pkg::ras_event_t buf_ev_o,
    output logic axi_valid_o,  // pulse: a burst ended with SLVERR or DECERR
    output hce_pkg::ras_event_t axi_ev_o,
    input wire hce_pkg::ras_event_t to_ev_i,  // time-out event, without its job
    output hce_pkg::ras_event_t to_ev_o  // time-out event with its job
);

  import hce_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned LenW = $clog2(BurstBeats);
  localparam int unsigned RespW = 2;
  localparam int unsigned DescBeatShift = $clog2(DESC_BYTES / BeatBytes);  // beats per descriptor
  localparam logic [1:0] RESP_DECERR = 2'b11;  // RRESP (AXI, section A3.4.4)

  if (DataWidth != 64 && DataWidth != 128) begin : gen_chk_data_width
    $error("hce_rdma_jobs: DataWidth must be 64 or 128, got %0d", DataWidth);
  end
  if (NumSlots < 1 || NumSlots > 16 || NumClients < 1 || NumClients > 9) begin : gen_chk_sizes
    $error(
        "hce_rdma_jobs: need 1..16 slots and 1..9 clients, got %0d and %0d", NumSlots, NumClients
    );
  end

  // The job of a slot's burst, from its command.
  typedef struct packed {
    logic    valid;
    job_id_t job;
  } slot_job_t;

  // The job that beat `beat` of a burst serves: a descriptor fetch's burst reads consecutive
  // descriptors from the one its job names.
  function automatic slot_job_t beat_job(slot_job_t tag, logic desc, logic [LenW-1:0] beat);
    slot_job_t j;
    j = tag;
    if (desc) begin
      j.job.sq_index = tag.job.sq_index + RING_IDX_W'(beat >> DescBeatShift);
    end
    return j;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Per-slot job and first error beat
  // -----------------------------------------------------------------------------------------------
  logic      [NumSlots-1:0][ClientW-1:0] slot_client_q;  // client of each slot's burst
  slot_job_t [NumSlots-1:0]              slot_job_q;  // job of each slot's burst
  logic      [NumSlots-1:0]              slot_rerr_q;  // an error beat of the burst was received
  logic      [NumSlots-1:0][  RespW-1:0] slot_rresp_q;  // its response
  logic      [NumSlots-1:0][   LenW-1:0] slot_rbeat_q;  // its beat
  logic                                  r_err_s1;
  logic      [   SlotW-1:0]              r_slot_s1;
  logic      [    LenW-1:0]              r_beat_s1;  // beat of the R beat in its burst
  logic                                  r_burst_err;  // this RLAST ends a burst with an error
  logic      [   RespW-1:0]              r_burst_resp;
  logic      [ ClientW-1:0]              r_burst_client;
  slot_job_t                             r_burst_job;

  assign r_err_s1  = r_valid_i && r_resp_i[1];
  assign r_slot_s1 = SlotW'(r_id_i);
  assign r_beat_s1 = rcv_i[r_slot_s1][LenW-1:0];

  always_comb begin : slot_desc
    for (int unsigned k = 0; k < NumSlots; k++) begin
      desc_o[k] = (slot_client_q[k] == ClientW'(RD_CLIENT_DESC));
    end
  end

  for (genvar k = 0; k < NumSlots; k++) begin : gen_slot_err
    always_ff @(posedge clk_i) begin : slot_client_reg
      if (iss_valid_i && iss_slot_i == SlotW'(unsigned'(k))) begin
        slot_client_q[k]    <= iss_client_i;
        slot_job_q[k].valid <= iss_job_valid_i;
        slot_job_q[k].job   <= iss_job_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : slot_err_regs
      if (!rst_ni) begin
        slot_rerr_q[k]  <= 1'b0;
        slot_rresp_q[k] <= '0;
        slot_rbeat_q[k] <= '0;
      end else if (r_valid_i && r_slot_s1 == SlotW'(unsigned'(k))) begin
        if (r_last_i) begin
          slot_rerr_q[k] <= 1'b0;
        end else if (r_err_s1 && !slot_rerr_q[k]) begin
          slot_rerr_q[k]  <= 1'b1;
          slot_rresp_q[k] <= r_resp_i;
          slot_rbeat_q[k] <= r_beat_s1;
        end
      end
    end
  end

  // The late RLAST of a timed-out burst reports nothing: its time-out was the event.
  always_comb begin : r_burst_end
    r_burst_resp = slot_rresp_q[r_slot_s1];
    r_burst_client = slot_client_q[r_slot_s1];
    r_burst_err    = r_valid_i && r_last_i && (slot_rerr_q[r_slot_s1] || r_err_s1) &&
                     !quar_i[r_slot_s1];
    r_burst_job = beat_job(
      slot_job_q[r_slot_s1],
      desc_o[r_slot_s1],
      slot_rerr_q[r_slot_s1] ? slot_rbeat_q[r_slot_s1] : r_beat_s1
    );
    if (!slot_rerr_q[r_slot_s1]) begin
      r_burst_resp = r_resp_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read buffer events: the job of the slot read, taken with the read (stage 0) and carried to
  // the decoded word (RAM read latency 2), since the slot may be freed at that read and taken
  // by a new burst before the word is decoded.
  // -----------------------------------------------------------------------------------------------
  logic      [SlotW-1:0] rd_slot_s0;
  slot_job_t             rd_job_s1;
  slot_job_t             rd_job_s2;
  logic                  rd_desc_s1;
  logic                  rd_desc_s2;
  logic                  rd_en_s1;  // a buffer read was issued in the cycle before
  slot_job_t             rbuf_ev_job;

  assign rd_slot_s0 = SlotW'(rd_addr_i >> LenW);

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_en_reg
    if (!rst_ni) begin
      rd_en_s1 <= 1'b0;
    end else begin
      rd_en_s1 <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin : rd_job_regs
    if (rd_en_i) begin
      rd_job_s1  <= slot_job_q[rd_slot_s0];
      rd_desc_s1 <= desc_o[rd_slot_s0];
    end
    if (rd_en_s1) begin
      rd_job_s2  <= rd_job_s1;
      rd_desc_s2 <= rd_desc_s1;
    end
  end

  assign rbuf_ev_job = beat_job(rd_job_s2, rd_desc_s2, rbuf_err_addr_i[LenW-1:0]);

  // -----------------------------------------------------------------------------------------------
  // Event registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ras_valid_regs
    if (!rst_ni) begin
      buf_valid_o <= 1'b0;
      axi_valid_o <= 1'b0;
    end else begin
      buf_valid_o <= rbuf_valid_i && (rbuf_corr_i || rbuf_uncorr_i);
      axi_valid_o <= r_burst_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ras_event_regs
    if (!rst_ni) begin
      buf_ev_o <= '0;
      axi_ev_o <= '0;
    end else begin
      if (rbuf_valid_i) begin
        buf_ev_o               <= '0;
        buf_ev_o.err.src       <= RAS_SRC_RDBUF;
        buf_ev_o.err.cls       <= rbuf_uncorr_i ? RAS_CLASS_UNCORR : RAS_CLASS_CORR;
        buf_ev_o.err.addr      <= RAS_ADDR_W'(rbuf_err_addr_i);
        buf_ev_o.err.job_valid <= rbuf_ev_job.valid;
        buf_ev_o.err.queue     <= rbuf_ev_job.job.queue;
        buf_ev_o.sq_index      <= rbuf_ev_job.job.sq_index;
      end
      if (r_burst_err) begin
        axi_ev_o <= '0;
        axi_ev_o.err.src       <= (r_burst_client == ClientW'(RD_CLIENT_DESC)) ?
                                  RAS_SRC_AXI_DESC : RAS_SRC_AXI_RD;
        axi_ev_o.err.cls <= (r_burst_resp == RESP_DECERR) ? RAS_CLASS_DECERR : RAS_CLASS_SLVERR;
        axi_ev_o.err.addr <= RAS_ADDR_W'(r_id_i);
        axi_ev_o.err.job_valid <= r_burst_job.valid;
        axi_ev_o.err.queue <= r_burst_job.job.queue;
        axi_ev_o.sq_index <= r_burst_job.job.sq_index;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Time-out event job, taken at the time-out (the event is registered in that same edge): for
  // the descriptor fetch, the descriptor of the first beat not received. A timed-out slot
  // writes no more beats, so its count stays put.
  // -----------------------------------------------------------------------------------------------
  slot_job_t            to_job_s0;
  slot_job_t            to_job_q;
  logic      [LenW-1:0] to_beat_s0;
  logic                 to_desc_s0;

  always_comb begin : to_job_sel
    to_job_s0  = '0;
    to_beat_s0 = '0;
    to_desc_s0 = 1'b0;
    for (int unsigned k = 0; k < NumSlots; k++) begin
      to_job_s0 = slot_job_t'(to_job_s0 | (tout_i[k] ? slot_job_q[k] : slot_job_t'('0)));
      to_beat_s0 |= tout_i[k] ? rcv_i[k][LenW-1:0] : '0;
      to_desc_s0 |= tout_i[k] && desc_o[k];
    end
  end

  always_ff @(posedge clk_i) begin : to_job_reg
    if (tout_i != '0) begin
      to_job_q <= beat_job(to_job_s0, to_desc_s0, to_beat_s0);
    end
  end

  always_comb begin : to_event
    to_ev_o               = to_ev_i;
    to_ev_o.err.job_valid = to_job_q.valid;
    to_ev_o.err.queue     = to_job_q.job.queue;
    to_ev_o.sq_index      = to_job_q.job.sq_index;
  end

endmodule

`default_nettype wire
