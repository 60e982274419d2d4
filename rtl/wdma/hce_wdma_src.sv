// Write DMA source port: command split, data realignment and the burst data buffer.
//
// Function: takes one source's commands and packed byte stream, cuts each command into bursts
// (hce_wdma_split), realigns the bytes onto the bus (hce_wdma_align) and writes the beats with
// their strobes into a SECDED buffer of BufBeats beats (hce_secded_ram). A burst is offered to
// the arbiter (rdy_*) only once all of its beats are in the buffer, so that its W beats can
// follow its AW without a gap. Beats are read back in write order, ahead of the grant, into a
// small prefetch FIFO that covers the buffer's read latency (out_*): the W channel takes a
// source's bursts in that source's order, so the head of the FIFO is always the next beat the
// W channel wants from this source. Buffer space is counted in beats by a credit counter: a
// credit is taken per beat written and returned per beat read.
// Latency: a beat is in the buffer 3 cycles after its last source byte (2 with FullBeats) and
// at out_valid_o 2 cycles after that (RAM read, then decode register; the prefetch FIFO
// passes a decoded beat through while empty). Throughput: one bus beat per cycle out; one
// source beat per cycle in.
// Handshakes: cmd, src, rdy and out are valid/ready; rdy_pop_i takes the offered burst.

`default_nettype none

module hce_wdma_src #(
    parameter int unsigned DataWidth = 128,  // AXI data bits, 64 or 128
    parameter int unsigned BufBeats = 32,  // burst data buffer beats, a power of two
    parameter int unsigned MaxBurstBeats = 16,  // longest burst of this source's commands
    // 1: every command starts on a bus beat boundary, so its beats are packed (hce_wdma_pack)
    // rather than realigned (hce_wdma_align), one cycle sooner
    parameter bit FullBeats = 1'b0,
    // Derived: buffer codeword bits (data and strobes, then the check bits)
    localparam int unsigned CodeW = DataWidth + DataWidth / 8 + hce_pkg::secded_check_bits(
        DataWidth + DataWidth / 8
    )
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Write commands
    input wire logic cmd_valid_i,  // command present
    output logic cmd_ready_o,  // command taken
    input wire logic [hce_pkg::ADDR_W-1:0] cmd_addr_i,  // first destination byte
    input wire logic [hce_pkg::LEN_W-1:0] cmd_len_i,  // bytes
    input wire hce_pkg::job_id_t cmd_job_i,  // its job, carried to each burst
    // Source byte stream
    input wire logic src_valid_i,  // source beat present
    output logic src_ready_o,  // source beat taken
    input wire logic [hce_pkg::EBEAT_W-1:0] src_data_i,  // byte 0 in bits [7:0]
    input wire logic [hce_pkg::EKEEP_CNT_W-1:0] src_keep_i,  // valid bytes
    input wire logic src_last_i,  // final beat of a command
    // Buffered bursts offered to the arbiter, in command order
    output logic rdy_valid_o,  // burst buffered
    output hce_wdma_pkg::burst_t rdy_o,  // the burst
    input wire logic rdy_pop_i,  // burst granted or retired
    // Granted bursts to read back
    // Beats to the W channel
    output logic out_valid_o,  // beat present
    input wire logic out_ready_i,  // beat taken
    output logic [DataWidth-1:0] out_data_o,  // beat data
    output logic [DataWidth/8-1:0] out_strb_o,  // byte lanes
    output logic out_uncorr_o,  // uncorrectable ECC
    // RAS: buffer SECDED
    input wire logic ras_inj_wr_i,  // mask the next buffer write
    input wire logic [CodeW-1:0] ras_inj_wmask_i,
    input wire logic ras_inj_rd_i,  // mask the next buffer read
    input wire logic [CodeW-1:0] ras_inj_rmask_i,
    output logic ras_inj_done_o,  // pulse: the injection was applied
    output logic ras_corr_o,  // pulse: corrected read
    output logic ras_uncorr_o,  // pulse: uncorrectable
    output logic [hce_pkg::RAS_ADDR_W-1:0] ras_addr_o,  // with either: the buffer beat
    // Status
    output logic idle_o  // nothing buffered
);

  import hce_pkg::ADDR_W;
  import hce_pkg::LEN_W;
  import hce_wdma_pkg::*;

  localparam int unsigned BeatBytes = DataWidth / 8;  // bytes per AXI beat
  localparam int unsigned LaneW = $clog2(BeatBytes);  // byte lane index bits
  localparam int unsigned BufAddrW = $clog2(BufBeats);  // buffer address bits
  localparam int unsigned BufCntW = $clog2(BufBeats + 1);  // buffer beat count bits
  localparam int unsigned WordW = DataWidth + BeatBytes;  // buffer word: strobes and data
  // Prefetch FIFO: a beat is counted from its read until it leaves, the RAM's two cycles of read
  // latency and the cycle it is taken, so three entries keep one beat per cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutW = WordW + 1;  // prefetch word: uncorr, word
  localparam int unsigned OccW = $clog2(OutDepth + 1);
  localparam int unsigned JobW = $bits(hce_pkg::job_id_t);
  localparam int unsigned CmdW = ADDR_W + LEN_W + JobW;  // {addr, len, job}
  localparam int unsigned PlanDepth = 2;
  localparam int unsigned RdyDepth = 4;
  // A buffer of 32 beats or more fills the words of an ASAP7 fakeregfile tile, which is then
  // several times smaller than the same bits in flops (write DMA document, "Sizing"): it goes
  // to the macros even under the flow's 4,096-bit limit (a core's buffer in Secure-boot).
  localparam int unsigned MacroMinBeats = 32;
  localparam bit BufMacro = (BufBeats >= MacroMinBeats);

  // A burst is offered only once all of its beats are in the buffer: the longest burst must fit.
  if (MaxBurstBeats < 1 || MaxBurstBeats > BURST_BEATS) begin : gen_bad_max_burst
    $error("hce_wdma_src: MaxBurstBeats must be 1 to 16");
  end
  if (BufBeats < 2 || BufBeats < MaxBurstBeats || (BufBeats & (BufBeats - 1)) != 0)
  begin : gen_bad_buf
    $error("hce_wdma_src: BufBeats must be a power of two, at least 2 and MaxBurstBeats");
  end

  // ---------------------------------------------------------------------------------------------
  // Command copies: one for the splitter, one for the realigner. Both FIFOs pass a command
  // through while empty, so an idle splitter and realigner start on it in the cycle it is taken.
  // ---------------------------------------------------------------------------------------------
  logic            spl_cmd_wr_ready;
  logic            spl_cmd_valid;
  logic            spl_cmd_ready;
  logic [CmdW-1:0] spl_cmd_data;
  logic            aln_cmd_wr_ready;
  logic            aln_cmd_valid;
  logic            aln_cmd_ready;
  logic [ LaneW:0] aln_cmd_data;  // {zero, lane}
  logic            cmd_push;

  assign cmd_ready_o = spl_cmd_wr_ready && aln_cmd_wr_ready;
  assign cmd_push = cmd_valid_i && cmd_ready_o;

  hce_fifo_sync #(
      .Width      (CmdW),
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_spl_cmd_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(1'b0),
      .wr_valid_i(cmd_push),
      .wr_ready_o(spl_cmd_wr_ready),
      .wr_data_i({cmd_addr_i, cmd_len_i, cmd_job_i}),
      .rd_valid_o(spl_cmd_valid),
      .rd_ready_i(spl_cmd_ready),
      .rd_data_o(spl_cmd_data),
      // verilator lint_off PINCONNECTEMPTY
      .level_o()  // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  hce_fifo_sync #(
      .Width      (LaneW + 1),
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_aln_cmd_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(1'b0),
      .wr_valid_i(cmd_push),
      .wr_ready_o(aln_cmd_wr_ready),
      .wr_data_i({(cmd_len_i == '0), cmd_addr_i[LaneW-1:0]}),
      .rd_valid_o(aln_cmd_valid),
      .rd_ready_i(aln_cmd_ready),
      .rd_data_o(aln_cmd_data),
      // verilator lint_off PINCONNECTEMPTY
      .level_o()  // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------------------------
  // Burst plan and realigned beats
  // ---------------------------------------------------------------------------------------------
  logic split_plan_valid;
  logic split_plan_ready;
  burst_t split_plan;
  logic split_idle;
  logic plan_valid;
  logic plan_ready;
  burst_t plan;
  logic beat_valid;
  logic beat_ready;
  logic [DataWidth-1:0] beat_data;
  logic [BeatBytes-1:0] beat_strb;
  logic align_idle;

  hce_wdma_split #(
      .DataWidth(DataWidth)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (spl_cmd_valid),
      .cmd_ready_o (spl_cmd_ready),
      .cmd_addr_i  (spl_cmd_data[CmdW-1:LEN_W+JobW]),
      .cmd_len_i   (spl_cmd_data[LEN_W+JobW-1:JobW]),
      .cmd_job_i   (spl_cmd_data[JobW-1:0]),
      .plan_valid_o(split_plan_valid),
      .plan_ready_i(split_plan_ready),
      .plan_o      (split_plan),
      .idle_o      (split_idle)
  );

  hce_fifo_sync #(
      .Width($bits(burst_t)),
      .Depth(PlanDepth)
  ) u_plan_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(split_plan_valid),
      .wr_ready_o(split_plan_ready),
      .wr_data_i (split_plan),
      .rd_valid_o(plan_valid),
      .rd_ready_i(plan_ready),
      .rd_data_o (plan),
      // verilator lint_off PINCONNECTEMPTY
      .level_o   ()                   // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  if (FullBeats) begin : gen_pack
    hce_wdma_pack #(
        .DataWidth(DataWidth)
    ) u_pack (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cmd_valid_i(aln_cmd_valid),
        .cmd_ready_o(aln_cmd_ready),
        .cmd_lane_i (aln_cmd_data[LaneW-1:0]),
        .cmd_zero_i (aln_cmd_data[LaneW]),
        .src_valid_i(src_valid_i),
        .src_ready_o(src_ready_o),
        .src_data_i (src_data_i),
        .src_keep_i (src_keep_i),
        .src_last_i (src_last_i),
        .out_valid_o(beat_valid),
        .out_ready_i(beat_ready),
        .out_data_o (beat_data),
        .out_strb_o (beat_strb),
        .idle_o     (align_idle)
    );
  end else begin : gen_align
    hce_wdma_align #(
        .DataWidth(DataWidth)
    ) u_align (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cmd_valid_i(aln_cmd_valid),
        .cmd_ready_o(aln_cmd_ready),
        .cmd_lane_i (aln_cmd_data[LaneW-1:0]),
        .cmd_zero_i (aln_cmd_data[LaneW]),
        .src_valid_i(src_valid_i),
        .src_ready_o(src_ready_o),
        .src_data_i (src_data_i),
        .src_keep_i (src_keep_i),
        .src_last_i (src_last_i),
        .out_valid_o(beat_valid),
        .out_ready_i(beat_ready),
        .out_data_o (beat_data),
        .out_strb_o (beat_strb),
        .idle_o     (align_idle)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Buffer write: one beat per cycle against buffer credits; a burst is ready after its last
  // beat is written (the write lands at the end of this cycle, the read can follow next cycle).
  // ---------------------------------------------------------------------------------------------
  logic                   credit_avail;
  logic                   credit_give;
  logic [    BufCntW-1:0] credit_count;
  logic                   rdy_wr_ready;
  logic                   rdy_push;
  logic                   buf_wr;
  logic                   burst_end;
  logic [BURST_LEN_W-1:0] wr_beat_q;  // beats of the plan's head burst already written
  logic [   BufAddrW-1:0] wr_ptr_q;  // next buffer word to write

  assign burst_end = (wr_beat_q == plan.len_m1);
  assign buf_wr = plan_valid && !plan.zero && beat_valid && credit_avail &&
                  (!burst_end || rdy_wr_ready);
  assign beat_ready = buf_wr;
  assign rdy_push = plan_valid && rdy_wr_ready && (plan.zero || (buf_wr && burst_end));
  assign plan_ready = rdy_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_beat_q <= '0;
      wr_ptr_q  <= '0;
    end else if (buf_wr) begin
      wr_beat_q <= burst_end ? '0 : wr_beat_q + 1'b1;
      wr_ptr_q  <= wr_ptr_q + 1'b1;
    end
  end

  hce_credit_cnt #(
      .MaxCredits(BufBeats)
  ) u_buf_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (buf_wr),
      .give_i (credit_give),
      .avail_o(credit_avail),
      .count_o(credit_count)
  );

  hce_fifo_sync #(
      .Width($bits(burst_t)),
      .Depth(RdyDepth)
  ) u_rdy_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(rdy_push),
      .wr_ready_o(rdy_wr_ready),
      .wr_data_i (plan),
      .rd_valid_o(rdy_valid_o),
      .rd_ready_i(rdy_pop_i),
      .rd_data_o (rdy_o),
      // verilator lint_off PINCONNECTEMPTY
      .level_o   ()               // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------------------------
  // Buffer read: written beats read in order while the prefetch FIFO has room for them.
  // ---------------------------------------------------------------------------------------------
  logic [ BufCntW-1:0] stored_q;  // beats written and not yet read
  logic [ BufCntW-1:0] stored_d;
  logic [    OccW-1:0] occ_q;  // prefetch FIFO words plus reads in flight
  logic [    OccW-1:0] occ_d;
  logic [BufAddrW-1:0] rd_ptr_q;  // next buffer word to read
  logic                buf_rd;
  logic                ram_rd_valid;
  logic [   WordW-1:0] ram_rd_data;
  logic                ram_rd_uncorr;
  logic                out_pop;
  logic [    OutW-1:0] out_word;

  assign buf_rd = (stored_q != '0) && (occ_q < OccW'(OutDepth));
  assign out_pop = out_valid_o && out_ready_i;
  assign credit_give = ram_rd_valid;

  // A beat written on one edge can be read from the next cycle on (two-port RAM).
  always_comb begin : stored_next
    stored_d = stored_q;
    if (buf_wr && !buf_rd) begin
      stored_d = stored_q + 1'b1;
    end else if (!buf_wr && buf_rd) begin
      stored_d = stored_q - 1'b1;
    end
  end

  always_comb begin : occ_next
    occ_d = occ_q;
    if (buf_rd && !out_pop) begin
      occ_d = occ_q + 1'b1;
    end else if (!buf_rd && out_pop) begin
      occ_d = occ_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      occ_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      stored_q <= stored_d;
      occ_q <= occ_d;
      if (buf_rd) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  logic [$clog2(BufBeats)-1:0] ram_err_addr;  // buffer beat of the read
  logic                        ram_inj_wr_done;
  logic                        ram_inj_rd_done;

  hce_secded_ram #(
      .Depth     (BufBeats),
      .DataWidth (WordW),
      .TwoPort   (1),
      .ForceMacro(BufMacro)
  ) u_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_en_i(buf_wr),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i({beat_strb, beat_data}),
      .rd_en_i(buf_rd),
      .rd_addr_i(rd_ptr_q),
      .rd_valid_o(ram_rd_valid),
      .rd_data_o(ram_rd_data),
      .rd_corr_o(ras_corr_o),
      .rd_uncorr_o(ram_rd_uncorr),
      .err_addr_o(ram_err_addr),
      .inj_wr_i(ras_inj_wr_i),
      .inj_wmask_i(ras_inj_wmask_i),
      .inj_rd_i(ras_inj_rd_i),
      .inj_rmask_i(ras_inj_rmask_i),
      .inj_wdone_o(ram_inj_wr_done),
      .inj_rdone_o(ram_inj_rd_done)
  );

  assign ras_uncorr_o   = ram_rd_uncorr;
  assign ras_addr_o     = hce_pkg::RAS_ADDR_W'(ram_err_addr);
  assign ras_inj_done_o = ram_inj_wr_done || ram_inj_rd_done;

  // The prefetch FIFO never refuses a word: occ_q counts its free entries ahead of the reads.
  // While empty it passes the decoded word through (from the RAM's decode register), so the
  // first beat of a burst written just before its grant is at the W channel in the cycle it
  // is decoded.
  hce_fifo_sync #(
      .Width      (OutW),
      .Depth      (OutDepth),
      .FallThrough(1'b1)
  ) u_out_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clr_i(1'b0),
      .wr_valid_i(ram_rd_valid),
      // verilator lint_off PINCONNECTEMPTY
      .wr_ready_o(),  // never low when written: occ_q reserves the entry before the read
      // verilator lint_on PINCONNECTEMPTY
      .wr_data_i({ram_rd_uncorr, ram_rd_data}),
      .rd_valid_o(out_valid_o),
      .rd_ready_i(out_ready_i),
      .rd_data_o(out_word),
      // verilator lint_off PINCONNECTEMPTY
      .level_o()  // fill level not needed: the ready and valid flags suffice
      // verilator lint_on PINCONNECTEMPTY
  );

  assign out_uncorr_o = out_word[OutW-1];
  assign out_strb_o = out_word[WordW-1:DataWidth];
  assign out_data_o = out_word[DataWidth-1:0];

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  assign idle_o = !spl_cmd_valid && !aln_cmd_valid && split_idle && !plan_valid && align_idle &&
                  !rdy_valid_o && (credit_count == BufCntW'(BufBeats)) && (stored_q == '0) &&
                  (occ_q == '0);

endmodule

`default_nettype wire
