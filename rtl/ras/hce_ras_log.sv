// RAS unit: error log FIFO of RAS_LOG_DEPTH records in SECDED storage.
//
// Function: writes the arbiter's event with its sequence number and time stamp at the write
// pointer, or drops it when the log is full (OVERFLOW, OVF_COUNT); drops at the source FIFOs
// and in eclk add into OVF_COUNT too. While the log holds a record and the head register is
// empty, the record at the read pointer is read into the head register (ERRLOG_HEAD0..2,
// VALID); a pop empties the head register and advances the read pointer. The head record's
// own SECDED errors are reported once per load (head_corr_o, head_uncorr_o) and HEAD_UNCORR
// follows the head register. clear_i empties the log and the head register and clears
// OVERFLOW and OVF_COUNT (ovf_clr_i these two only); drops of the clear's cycle count after
// the clear; the sequence number runs on.
// Latency: a record written in cycle t can be in the head register at t + 3; after a pop the
// next record is in the head register three cycles later.
// Handshakes: none; ev_valid_i, pop_i, clear_i and ovf_clr_i are single-cycle strobes.

`default_nettype none

module hce_ras_log #(
    parameter int unsigned ExtDropW = 4,  // width of the source-FIFO drop count
    parameter int unsigned EngDropW = 8,  // width of the engine-side drop count
    parameter bit RamMacro = 1'b0,  // 1: the record RAM in macros (ForceMacro of the wrapper)
    // Derived: codeword width of one record
    localparam int unsigned CodeW = $bits(
        hce_pkg::ras_log_rec_t
    ) + hce_pkg::secded_check_bits(
        $bits(hce_pkg::ras_log_rec_t)
    )
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Event to log (from the source arbiter), time base
    input wire logic ev_valid_i,  // an event this cycle
    input wire hce_pkg::ras_event_t ev_i,  // the event
    input wire logic [hce_pkg::RAS_TS_W-1:0] time_i,  // RAS_TIME
    input wire logic [ExtDropW-1:0] ext_drops_i,  // source-FIFO drops
    input wire logic [EngDropW-1:0] eng_drops_i,  // engine-side drops
    // Register commands
    input wire logic pop_i,  // ERRLOG_POP
    input wire logic clear_i,  // RAS_CTRL.LOG_CLEAR
    input wire logic ovf_clr_i,  // OVERFLOW write 1
    // Register views
    output logic [$clog2(hce_pkg::RAS_LOG_DEPTH+1)-1:0] level_o,  // records, head included
    output logic valid_o,  // head register full
    output logic head_uncorr_o,  // head uncorrectable
    output logic overflow_o,  // OVERFLOW
    output logic [hce_pkg::RAS_CNT_W-1:0] ovf_count_o,  // OVF_COUNT
    output hce_pkg::ras_log_rec_t head_o,  // head record
    // Reports
    output logic drop_o,  // pulse: dropped, full
    output logic head_corr_o,  // pulse: head corrected
    output logic head_err_o,  // pulse: head uncorr.
    // Injection of the log RAM (INJ_ERRLOG)
    input wire logic inj_wr_i,
    input wire logic [CodeW-1:0] inj_wmask_i,
    input wire logic inj_rd_i,
    input wire logic [CodeW-1:0] inj_rmask_i,
    output logic inj_done_o  // pulse: injected
);

  import hce_pkg::*;

  localparam int unsigned Depth = RAS_LOG_DEPTH;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LvlW = $clog2(Depth + 1);
  localparam int unsigned RecW = $bits(ras_log_rec_t);
  localparam logic [LvlW-1:0] LVL_FULL = LvlW'(Depth);

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("hce_ras_log: RAS_LOG_DEPTH must be a power of two, at least 2");
  end
  if (ExtDropW < 1 || ExtDropW >= RAS_CNT_W || EngDropW < 1 || EngDropW >= RAS_CNT_W)
  begin : gen_drop_w_check
    $error(
        "hce_ras_log: ExtDropW and EngDropW must be 1 to %0d, got %0d and %0d",
        RAS_CNT_W - 1,
        ExtDropW,
        EngDropW
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Write side: sequence number, full check
  // ---------------------------------------------------------------------------------------------
  logic         [     PtrW-1:0] wr_ptr_q;
  logic         [     PtrW-1:0] rd_ptr_q;
  logic         [     LvlW-1:0] level_q;
  logic         [RAS_SEQ_W-1:0] seq_q;
  logic                         full;
  logic                         wr_take;  // the event is written
  logic                         drop_full;  // the event is dropped at the full log
  ras_log_rec_t                 wr_rec;

  assign full      = (level_q == LVL_FULL);
  assign wr_take   = ev_valid_i && !full;
  assign drop_full = ev_valid_i && full;

  always_comb begin : record_build
    wr_rec.err        = ev_i.err;
    wr_rec.sq_index   = ev_i.err.job_valid ? ev_i.sq_index : '0;
    wr_rec.seq        = seq_q;
    wr_rec.time_stamp = time_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Read side: head register loads
  // ---------------------------------------------------------------------------------------------
  logic                    head_valid_q;
  logic                    head_uncorr_q;
  ras_log_rec_t            head_q;
  logic                    rd_busy_q;  // a read of the head record is in flight
  logic                    rd_drop_q;  // the read in flight was cleared and is not loaded
  logic                    rd_issue;
  logic                    rd_valid;
  logic         [RecW-1:0] rd_data;
  logic                    rd_corr;
  logic                    rd_uncorr;
  logic                    pop_take;  // a pop with the head register full
  logic                    head_load;  // a read returns into the head register
  logic                    ram_wr_done;
  logic                    ram_rd_done;

  assign pop_take  = pop_i && head_valid_q && !clear_i;
  assign rd_issue  = !head_valid_q && !rd_busy_q && (level_q != '0) && !clear_i;
  assign head_load = rd_valid && !rd_drop_q && !clear_i;

  hce_secded_ram #(
      .Depth     (Depth),
      .DataWidth (RecW),
      .TwoPort   (1),
      .ForceMacro(RamMacro)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (wr_take),
      .wr_addr_i  (wr_ptr_q),
      .wr_data_i  (wr_rec),
      .rd_en_i    (rd_issue),
      .rd_addr_i  (rd_ptr_q),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .rd_corr_o  (rd_corr),
      .rd_uncorr_o(rd_uncorr),
      .err_addr_o (),
      .inj_wr_i   (inj_wr_i),
      .inj_wmask_i(inj_wmask_i),
      .inj_rd_i   (inj_rd_i),
      .inj_rmask_i(inj_rmask_i),
      .inj_wdone_o(ram_wr_done),
      .inj_rdone_o(ram_rd_done)
  );

  assign inj_done_o = ram_wr_done || ram_rd_done;

  // ---------------------------------------------------------------------------------------------
  // Pointers and level. A clear moves the read pointer to the write pointer; an event written
  // in the clear cycle becomes the only record.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ptr_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (wr_take) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
      if (clear_i) begin
        rd_ptr_q <= wr_ptr_q;
        level_q  <= LvlW'(wr_take);
      end else begin
        if (pop_take) begin
          rd_ptr_q <= rd_ptr_q + PtrW'(1);
        end
        if (wr_take && !pop_take) begin
          level_q <= level_q + LvlW'(1);
        end else if (!wr_take && pop_take) begin
          level_q <= level_q - LvlW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : seq_reg
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (ev_valid_i) begin
      seq_q <= seq_q + RAS_SEQ_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : head_ctrl_regs
    if (!rst_ni) begin
      rd_busy_q     <= 1'b0;
      rd_drop_q     <= 1'b0;
      head_valid_q  <= 1'b0;
      head_uncorr_q <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_busy_q <= 1'b1;
      end else if (rd_valid) begin
        rd_busy_q <= 1'b0;
      end
      if (clear_i) begin
        rd_drop_q <= rd_busy_q && !rd_valid;
      end else if (rd_valid) begin
        rd_drop_q <= 1'b0;
      end
      if (clear_i || pop_take) begin
        head_valid_q  <= 1'b0;
        head_uncorr_q <= 1'b0;
      end else if (head_load) begin
        head_valid_q  <= 1'b1;
        head_uncorr_q <= rd_uncorr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : head_data_reg
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_load) begin
      head_q <= ras_log_rec_t'(rd_data);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Overflow flag and count (saturating). A clear zeroes the count before this cycle's drops
  // are added, so that a stream of drops cannot hold a clear off.
  // ---------------------------------------------------------------------------------------------
  logic                 ovf_q;
  logic [RAS_CNT_W-1:0] ovf_cnt_q;
  logic [RAS_CNT_W-1:0] ovf_base;  // the count before this cycle's drops
  logic [  RAS_CNT_W:0] ovf_sum;
  logic                 ovf_any;
  logic                 ovf_clear;

  assign ovf_clear = clear_i || ovf_clr_i;
  assign ovf_base = ovf_clear ? '0 : ovf_cnt_q;
  assign ovf_sum   = (RAS_CNT_W + 1)'(ovf_base) + (RAS_CNT_W + 1)'(drop_full) +
                     (RAS_CNT_W + 1)'(ext_drops_i) + (RAS_CNT_W + 1)'(eng_drops_i);
  assign ovf_any = drop_full || (ext_drops_i != '0) || (eng_drops_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ovf_regs
    if (!rst_ni) begin
      ovf_q     <= 1'b0;
      ovf_cnt_q <= '0;
    end else if (ovf_any || ovf_clear) begin
      ovf_q     <= ovf_any;
      ovf_cnt_q <= ovf_sum[RAS_CNT_W] ? '1 : ovf_sum[RAS_CNT_W-1:0];
    end
  end

  assign level_o       = level_q;
  assign valid_o       = head_valid_q;
  assign head_uncorr_o = head_uncorr_q;
  assign head_o        = head_valid_q ? head_q : '0;
  assign overflow_o    = ovf_q;
  assign ovf_count_o   = ovf_cnt_q;
  assign drop_o        = drop_full;
  assign head_corr_o   = head_load && rd_corr;
  assign head_err_o    = head_load && rd_uncorr;

  // Whether a scrubber found the event is not part of the record.
  logic unused_log;

  assign unused_log = ev_i.scrub;

endmodule

`default_nettype wire
