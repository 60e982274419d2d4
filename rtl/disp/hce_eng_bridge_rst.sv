// Engine bridge: recovery from a reset of the engine side alone (aclk side of the bridge).
//
// Function: keeps, per lane, the jobs whose header or stream entered the engine crossing and
// whose status has not come back. A reset of the bridge's eclk side (erst_ni) sets a level
// that crosses to aclk through hce_sync_2ff and is acknowledged back (a four-phase request,
// so no reset is missed however short). At its rising edge in aclk every such job is taken as
// lost: the unit offers one ST_ABORTED status per lost job (with the job's identity, the core and
// err_src ERESET, which the detail word names) to the dispatcher, drops the rest of each lost job's
// lane stream up to its last beat, and swallows the header of a lost job whose stream had started
// before its header went in.
// While the level is high no header, beat or return crosses, so that the crossing FIFOs'
// own clear sequences (hce_fifo_async) and this accounting see the same boundary: the FIFOs
// see the reset through synchronizers from flops reset together with this level, at most one
// aclk cycle apart. Returns pass a register slice, so a return already offered to the
// dispatcher is never withdrawn when the FIFO is cleared.
// Latency: returns 1 aclk cycle (the slice); headers and beats none.
// Handshakes: valid/ready on every stream; the lost-job statuses are offered in the status
// stream, the lane whose output is open first, then lane 0, then lane 1.

`default_nettype none

module hce_eng_bridge_rst #(
    parameter int unsigned CoreIndex = 0,  // core of this bridge, for the statuses it makes
    parameter int unsigned IdDepth   = 4,  // job identities kept per lane (jobs outstanding)
    parameter int unsigned RetW      = 72  // bits of a return FIFO entry payload
) (
    input wire logic aclk_i,  // aclk
    input wire logic arst_ni,  // aclk reset
    input wire logic eclk_i,  // eclk
    input wire logic erst_ni,  // reset of the bridge's eclk side and the engine
    // Job headers: from the dispatcher, to the header FIFO
    input wire logic a_job_valid_i,
    output logic a_job_ready_o,
    input wire logic a_job_lane_i,  // lane of the offered header
    input wire hce_pkg::job_id_t a_job_id_i,  // its job identity
    output logic a_jfifo_valid_o,
    input wire logic a_jfifo_ready_i,
    // Lane streams: from the downsizers, to the lane FIFOs
    input wire logic [1:0] a_dsz_valid_i,
    output logic [1:0] a_dsz_ready_o,
    input wire logic [1:0] a_dsz_last_i,
    output logic [1:0] a_dfifo_valid_o,
    input wire logic [1:0] a_dfifo_ready_i,
    // Returns: from the return FIFO (is_sts and payload), to the dispatcher
    input wire logic a_rfifo_valid_i,
    output logic a_rfifo_ready_o,
    input wire logic a_rfifo_is_sts_i,
    input wire logic a_rfifo_lane_i,  // lane of the entry (status or beat)
    input wire logic [RetW-1:0] a_rfifo_payload_i,
    output logic a_out_valid_o,
    input wire logic a_out_ready_i,
    output hce_pkg::ebeat_t a_out_beat_o,
    output logic a_sts_valid_o,
    input wire logic a_sts_ready_i,
    output hce_pkg::eng_sts_t a_sts_o,
    // Status
    output logic a_busy_o  // recovery in progress
);

  import hce_pkg::*;

  localparam int unsigned BeatW = $bits(ebeat_t);
  localparam int unsigned StsW = $bits(eng_sts_t);
  localparam int unsigned CntW = 3;  // per-lane job counts: at most 2 x MaxJobs + 1 = 5

  if (RetW < BeatW || RetW < StsW) begin : gen_retw_check
    $error("hce_eng_bridge_rst: RetW must hold an engine beat and an engine status");
  end
  if (CoreIndex >= (1 << CORE_W)) begin : gen_core_check
    $error("hce_eng_bridge_rst: CoreIndex out of range");
  end

  // Return entry as it crosses, and as it leaves the slice.
  typedef struct packed {
    logic            is_sts;
    logic [RetW-1:0] payload;
  } ret_item_t;

  // ---------------------------------------------------------------------------------------------
  // Reset level of the eclk side, crossed to aclk and acknowledged
  // ---------------------------------------------------------------------------------------------
  logic a_hold;  // aclk: no header, beat or return crosses
  logic a_lost;  // aclk: rising edge of the level: take every job in flight as lost

  hce_rst_seen_cdc u_rst_seen (
      .aclk_i  (aclk_i),
      .arst_ni (arst_ni),
      .a_hold_o(a_hold),
      .a_lost_o(a_lost),
      .eclk_i  (eclk_i),
      .erst_ni (erst_ni)
  );

  // ---------------------------------------------------------------------------------------------
  // Per-lane accounting
  // ---------------------------------------------------------------------------------------------
  logic [1:0][CntW-1:0] nosts_q;  // headers in the crossing without a status back
  logic [1:0][CntW-1:0] hdr_nostrm_q;  // of those, headers whose stream has not started
  logic [1:0][CntW-1:0] strm_nohdr_q;  // streams started whose header is not in yet
  logic [1:0]           strm_open_q;  // a stream is part way into the crossing
  logic [1:0][CntW-1:0] fab_q;  // lost jobs whose status is still to be offered
  logic [1:0][CntW-1:0] swallow_q;  // headers of lost jobs still to be taken and dropped
  logic [1:0][CntW-1:0] drop_q;  // streams of lost jobs still to be dropped
  logic [1:0]           hdr_take;  // a header of the lane is accepted
  logic [1:0]           hdr_swallow;  // ... and dropped
  logic [1:0]           hdr_push;  // ... or written into the header FIFO
  logic [1:0]           beat_push;
  logic [1:0]           beat_drop;
  logic [1:0]           strm_start;
  logic [1:0]           strm_end;
  logic [1:0]           drop_end;
  logic [1:0]           real_sts;  // a status of the lane leaves the return FIFO
  logic [1:0]           fab_take;  // a made status of the lane enters the slice
  logic [1:0]           sts_out;  // a status of the lane reaches the dispatcher
  logic [1:0]           fab_pend;
  logic                 job_swallow;

  // Headers: a lost job's header is accepted and dropped; others wait while the level is high.
  // Towards the crossing FIFOs, valid is offered only with the FIFO's ready (which never
  // depends on valid): a word is never left offered and stalled when the level rises, so none
  // has to be withdrawn, and a word is written only in a cycle this unit counts it.
  assign job_swallow     = swallow_q[a_job_lane_i] != '0;
  assign a_job_ready_o   = job_swallow || (a_jfifo_ready_i && !a_hold);
  assign a_jfifo_valid_o = a_job_valid_i && !job_swallow && !a_hold && a_jfifo_ready_i;

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    logic dropping;

    assign hdr_take[l]        = a_job_valid_i && a_job_ready_o && (a_job_lane_i == l[0]);
    assign hdr_swallow[l]     = hdr_take[l] && job_swallow;
    assign hdr_push[l]        = hdr_take[l] && !job_swallow;

    // Beats of lost streams are taken and dropped; others wait while the level is high.
    assign dropping           = drop_q[l] != '0;
    assign a_dsz_ready_o[l]   = dropping || (a_dfifo_ready_i[l] && !a_hold);
    assign a_dfifo_valid_o[l] = a_dsz_valid_i[l] && !dropping && !a_hold && a_dfifo_ready_i[l];
    assign beat_push[l]       = a_dfifo_valid_o[l] && a_dfifo_ready_i[l];
    assign beat_drop[l]       = a_dsz_valid_i[l] && dropping;
    assign strm_start[l]      = beat_push[l] && !strm_open_q[l];
    assign strm_end[l]        = beat_push[l] && a_dsz_last_i[l];
    assign drop_end[l]        = beat_drop[l] && a_dsz_last_i[l];
    assign fab_pend[l]        = fab_q[l] != '0;

    // Headers and streams pair up in order per lane; the two counts say which is ahead.
    logic [CntW-1:0] hdr_nostrm_d;
    logic [CntW-1:0] strm_nohdr_d;

    always_comb begin : pair_next
      hdr_nostrm_d = hdr_nostrm_q[l];
      strm_nohdr_d = strm_nohdr_q[l];
      if (hdr_push[l] && !strm_start[l]) begin
        if (strm_nohdr_q[l] != '0) begin
          strm_nohdr_d = strm_nohdr_q[l] - CntW'(1);
        end else begin
          hdr_nostrm_d = hdr_nostrm_q[l] + CntW'(1);
        end
      end else if (strm_start[l] && !hdr_push[l]) begin
        if (hdr_nostrm_q[l] != '0) begin
          hdr_nostrm_d = hdr_nostrm_q[l] - CntW'(1);
        end else begin
          strm_nohdr_d = strm_nohdr_q[l] + CntW'(1);
        end
      end
    end

    // At the reset edge the level holds every crossing, so no push or real return coincides.
    always_ff @(posedge aclk_i or negedge arst_ni) begin : count_regs
      if (!arst_ni) begin
        nosts_q[l]      <= '0;
        hdr_nostrm_q[l] <= '0;
        strm_nohdr_q[l] <= '0;
        strm_open_q[l]  <= 1'b0;
        fab_q[l]        <= '0;
        swallow_q[l]    <= '0;
        drop_q[l]       <= '0;
      end else if (a_lost) begin
        nosts_q[l]      <= '0;
        hdr_nostrm_q[l] <= '0;
        strm_nohdr_q[l] <= '0;
        strm_open_q[l]  <= 1'b0;
        fab_q[l]        <= fab_q[l] + nosts_q[l] + CntW'(hdr_swallow[l]) - CntW'(fab_take[l]);
        swallow_q[l]    <= swallow_q[l] + strm_nohdr_q[l] - CntW'(hdr_swallow[l]);
        drop_q[l]       <= drop_q[l] + hdr_nostrm_q[l] + CntW'(strm_open_q[l]) - CntW'(drop_end[l]);
      end else begin
        nosts_q[l]      <= nosts_q[l] + CntW'(hdr_push[l]) - CntW'(real_sts[l]);
        hdr_nostrm_q[l] <= hdr_nostrm_d;
        strm_nohdr_q[l] <= strm_nohdr_d;
        if (strm_end[l]) begin
          strm_open_q[l] <= 1'b0;
        end else if (strm_start[l]) begin
          strm_open_q[l] <= 1'b1;
        end
        fab_q[l]     <= fab_q[l] + CntW'(hdr_swallow[l]) - CntW'(fab_take[l]);
        swallow_q[l] <= swallow_q[l] - CntW'(hdr_swallow[l]);
        drop_q[l]    <= drop_q[l] - CntW'(drop_end[l]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job identities per lane, in header order, for the statuses made here
  // ---------------------------------------------------------------------------------------------
  job_id_t [1:0] id_head;
  logic    [1:0] id_valid;

  for (genvar l = 0; l < 2; l++) begin : gen_id
    logic id_ready;

    hce_fifo_sync #(
        .Width($bits(job_id_t)),
        .Depth(IdDepth)
    ) u_id_fifo (
        .clk_i     (aclk_i),
        .rst_ni    (arst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(hdr_take[l]),
        .wr_ready_o(id_ready),
        .wr_data_i (a_job_id_i),
        .rd_valid_o(id_valid[l]),
        .rd_ready_i(sts_out[l]),
        .rd_data_o (id_head[l]),
        .level_o   ()
    );

    // The dispatcher holds at most IdDepth jobs per lane, so the FIFO has room for each header.
    logic unused_id;

    assign unused_id = id_ready ^ id_valid[l];
  end

  // ---------------------------------------------------------------------------------------------
  // Returns: made statuses first, then the return FIFO; both through the register slice
  // ---------------------------------------------------------------------------------------------
  logic      out_open_q;  // an output beat went out and its lane's status has not
  logic      out_lane_q;
  logic      fab_lane;
  logic      fab_any;
  logic      slice_in_valid;
  logic      slice_in_ready;
  ret_item_t slice_in;
  ret_item_t slice_out;
  logic      slice_out_valid;
  logic      slice_out_ready;
  eng_sts_t  fab_sts;
  logic      real_take;

  assign fab_any = fab_pend != 2'b00;

  // The retire path takes a status during an open output as that output's job: the lane whose
  // output is open goes first.
  always_comb begin : fab_pick
    if (out_open_q && fab_pend[out_lane_q]) begin
      fab_lane = out_lane_q;
    end else begin
      fab_lane = !fab_pend[0];
    end
  end

  always_comb begin : fab_build
    fab_sts           = '0;
    fab_sts.core      = CORE_W'(CoreIndex);
    fab_sts.id        = id_head[fab_lane];
    fab_sts.lane      = fab_lane;
    fab_sts.status    = ST_ABORTED;
    fab_sts.err_src   = RAS_SRC_ERESET;  // the detail word names the reset and the core
    fab_sts.out_bytes = '0;
  end

  always_comb begin : slice_input
    slice_in.is_sts  = fab_any || a_rfifo_is_sts_i;
    slice_in.payload = fab_any ? RetW'(fab_sts) : a_rfifo_payload_i;
  end

  assign slice_in_valid  = fab_any || (a_rfifo_valid_i && !a_hold);
  assign a_rfifo_ready_o = slice_in_ready && !fab_any && !a_hold;
  assign real_take       = a_rfifo_valid_i && a_rfifo_ready_o;

  for (genvar l = 0; l < 2; l++) begin : gen_ret_lane
    assign real_sts[l] = real_take && a_rfifo_is_sts_i && (a_rfifo_lane_i == l[0]);
    assign fab_take[l] = fab_any && slice_in_ready && (fab_lane == l[0]);
    assign sts_out[l]  = real_sts[l] || fab_take[l];
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin : out_open_reg
    if (!arst_ni) begin
      out_open_q <= 1'b0;
      out_lane_q <= 1'b0;
    end else if (real_take && !a_rfifo_is_sts_i) begin
      out_open_q <= 1'b1;
      out_lane_q <= a_rfifo_lane_i;
    end else if (sts_out[out_lane_q]) begin
      out_open_q <= 1'b0;
    end
  end

  hce_reg_slice #(
      .Width($bits(ret_item_t))
  ) u_ret_slice (
      .clk_i      (aclk_i),
      .rst_ni     (arst_ni),
      .in_valid_i (slice_in_valid),
      .in_ready_o (slice_in_ready),
      .in_data_i  (slice_in),
      .out_valid_o(slice_out_valid),
      .out_ready_i(slice_out_ready),
      .out_data_o (slice_out)
  );

  assign a_out_valid_o   = slice_out_valid && !slice_out.is_sts;
  assign a_sts_valid_o   = slice_out_valid && slice_out.is_sts;
  assign a_out_beat_o    = ebeat_t'(slice_out.payload[BeatW-1:0]);
  assign a_sts_o         = eng_sts_t'(slice_out.payload[StsW-1:0]);
  assign slice_out_ready = slice_out.is_sts ? a_sts_ready_i : a_out_ready_i;

  assign a_busy_o        = a_hold || fab_any || (swallow_q != '0) || (drop_q != '0);

endmodule

`default_nettype wire
