// Checker of the hce_cpl_writer ordering, bound to every instance of hce_cpl_writer.
//
// Function: with a record in one bus beat (DataWidth 128): one write command per record, of
// CPL_BYTES bytes at the record's ring address, source 0, in record order (offered from the
// cycle the record is taken); two full source beats per record, the last flag on the second
// only. Phase last (DataWidth 64): per record a rest command (8 bytes at the address + 8) in
// record order, and a phase command (at the address, 8 bytes, or none after a failed rest)
// only after the rest's write done (a_phase_after_rest), one full last beat per command. Both:
// a write done only for an issued command; the done to the queue manager only with or after
// the record's last write done, in order, with the first failing status; at most PendDepth records
// between intake and done. No property is checked at the first clock edge, where a simulator may
// see the random initial values before the reset.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_cpl_writer_chk #(
    parameter int unsigned PendDepth = 8,   // records in flight, at most
    parameter int unsigned DataWidth = 128  // AXI data bits
) (
    input wire logic                                         clk_i,            // aclk
    input wire logic                                         rst_ni,           // active low
    // Records in
    input wire logic                                         cpl_valid_i,      // record valid
    input wire logic                                         cpl_ready_o,      // record ready
    input wire logic              [     hce_pkg::ADDR_W-1:0] cpl_addr_i,       // ring slot address
    // Write command
    input wire logic                                         wr_cmd_valid_o,   // command valid
    input wire logic                                         wr_cmd_ready_i,   // command ready
    input wire hce_pkg::wr_cmd_t                             wr_cmd_o,         // command
    // Record bytes
    input wire logic                                         wr_src_valid_o,   // beat valid
    input wire logic                                         wr_src_ready_i,   // beat ready
    input wire logic              [hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_o,    // byte count
    input wire logic                                         wr_src_last_o,    // last beat
    // Write done
    input wire logic                                         wr_done_valid_i,  // done valid
    input wire logic                                         wr_done_ready_o,  // done ready
    input wire hce_pkg::wr_done_t                            wr_done_i,        // done record
    // Record written
    input wire logic                                         done_valid_o,     // done valid
    input wire logic                                         done_ready_i,     // done ready
    input wire hce_pkg::status_e                             done_status_o     // status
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

  localparam int unsigned QDepth = 16;  // records between intake and command, or done and out
  localparam int unsigned QW = $clog2(QDepth);
  localparam int unsigned CntW = 16;
  localparam logic [EKEEP_CNT_W-1:0] KeepFull = EKEEP_CNT_W'(EBEAT_BYTES);

  localparam bit PhaseLast = (DataWidth < CPL_W);

  logic cpl_hs;
  logic cmd_hs;
  logic src_hs;
  logic wdone_hs;
  logic done_hs;

  assign cpl_hs   = cpl_valid_i && cpl_ready_o;
  assign cmd_hs   = wr_cmd_valid_o && wr_cmd_ready_i;
  assign src_hs   = wr_src_valid_o && wr_src_ready_i;
  assign wdone_hs = wr_done_valid_i && wr_done_ready_o;
  assign done_hs  = done_valid_o && done_ready_i;

  if (!PhaseLast) begin : gen_whole
    logic    [  CntW-1:0] taken_q;  // records taken
    logic    [  CntW-1:0] cmds_q;  // write commands issued
    logic    [  CntW-1:0] wdone_q;  // write dones taken
    logic    [  CntW-1:0] done_q;  // dones given to the queue manager
    logic                 beat_hi_q;  // the next source beat is a record's second
    logic    [ADDR_W-1:0] addr_q                                                  [QDepth];
    status_e              st_q                                                    [QDepth];
    logic    [      QW:0] st_wr_q;
    logic    [      QW:0] st_rd_q;


    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_q <= '0;
        cmds_q <= '0;
        wdone_q <= '0;
        done_q <= '0;
        beat_hi_q <= 1'b0;
        st_wr_q <= '0;
        st_rd_q <= '0;
      end else begin
        if (cpl_hs) begin
          addr_q[taken_q[QW-1:0]] <= cpl_addr_i;
          taken_q <= taken_q + 1'b1;
        end
        if (cmd_hs) begin
          cmds_q <= cmds_q + 1'b1;
        end
        if (src_hs) begin
          beat_hi_q <= !beat_hi_q;
        end
        if (wdone_hs) begin
          wdone_q <= wdone_q + 1'b1;
          st_q[st_wr_q[QW-1:0]] <= wr_done_i.status;
          st_wr_q <= st_wr_q + 1'b1;
        end
        if (done_hs) begin
          done_q  <= done_q + 1'b1;
          st_rd_q <= st_rd_q + 1'b1;
        end
      end
    end

    a_cmd_shape :
    assert property (@(posedge clk_i) disable iff (chk_off)
      wr_cmd_valid_o |-> (wr_cmd_o.len == LEN_W'(CPL_BYTES)) && (wr_cmd_o.source == '0) &&
                         ((cmds_q != taken_q) ? (wr_cmd_o.addr == addr_q[cmds_q[QW-1:0]]) :
                                                (cpl_hs && (wr_cmd_o.addr == cpl_addr_i))))
    else $error("completion write command not the next record's 16 bytes at its address");
    a_src_beat :
    assert property (@(posedge clk_i) disable iff (chk_off)
      wr_src_valid_o |-> (wr_src_keep_o == KeepFull) && (wr_src_last_o == beat_hi_q))
    else $error("record beat not full, or last flag not on the second beat");
    a_wdone_after_cmd :
    assert property (@(posedge clk_i) disable iff (chk_off)
      wr_done_valid_i && wr_done_ready_o |-> (wdone_q != cmds_q))
    else $error("write done taken for a record whose command was not issued");
    // The done comes with its write done (the writer has no output register) or after it.
    a_done_after_wdone :
    assert property (@(posedge clk_i) disable iff (chk_off)
      done_valid_o |-> ((st_wr_q != st_rd_q) && (done_status_o == st_q[st_rd_q[QW-1:0]])) ||
                       ((st_wr_q == st_rd_q) && wdone_hs && (done_status_o == wr_done_i.status)))
    else $error("record done before its write done, or with another status");
    a_pending :
    assert property (@(posedge clk_i) disable iff (chk_off) (taken_q - wdone_q) <= CntW'(PendDepth))
    else $error("more than %0d records between intake and write done", PendDepth);
    a_q_room :
    assert property (@(posedge clk_i) disable iff (chk_off)
      ((taken_q - cmds_q) < CntW'(QDepth)) && ((st_wr_q - st_rd_q) < (QW + 1)'(QDepth)))
    else $error("checker queue overflow");


    // Cover point (collected with --coverage-user): PendDepth records between intake and write
    // done (the limit).
    c_pending_limit :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (taken_q - wdone_q) == CntW'(PendDepth));

  end else begin : gen_phase_last
    localparam int unsigned KDepth = 2 * QDepth;  // commands between issue and write done
    localparam int unsigned KW = $clog2(KDepth);
    localparam logic [ADDR_W-1:0] RestOffset = ADDR_W'(EBEAT_BYTES);
    logic [CntW-1:0] taken_q;  // records taken
    logic [CntW-1:0] rest_cmd_q;  // rest commands taken
    logic [CntW-1:0] phase_cmd_q;  // phase commands taken
    logic [CntW-1:0] wdone_q;  // write dones taken
    logic [CntW-1:0] rest_done_q;  // rest parts' write dones
    logic [CntW-1:0] phase_done_q;  // phase parts' write dones
    logic [CntW-1:0] done_q;  // dones given to the queue manager
    logic [ADDR_W-1:0] addr_q[QDepth];
    status_e rest_st_q[QDepth];
    status_e phase_st_q[QDepth];
    logic kind_q[KDepth];  // 1: the command was a phase part
    logic [CntW-1:0] cmd_n;  // commands taken
    logic cmd_phase;  // the offered command is a phase part (address bit 3 clear)
    logic wdone_phase;  // the write done taken is a phase part's
    logic [ADDR_W-1:0] rec_addr;  // address of the record the offered command belongs to
    status_e rec_rest_st;
    logic cmd_bad;
    logic phase_early;
    logic done_bad;
    logic phase_now;  // the record's phase part's write done is taken in this cycle
    status_e exp_status;

    assign cmd_n = rest_cmd_q + phase_cmd_q;
    assign cmd_phase = (wr_cmd_o.addr & RestOffset) == '0;
    assign wdone_phase = kind_q[wdone_q[KW-1:0]];

    always_comb begin : flags
      cmd_bad = 1'b0;
      phase_early = 1'b0;
      rec_addr = '0;
      rec_rest_st = ST_OK;
      if (wr_cmd_valid_o && !cmd_phase) begin
        rec_addr = (rest_cmd_q != taken_q) ? addr_q[rest_cmd_q[QW-1:0]] : cpl_addr_i;
        cmd_bad = (wr_cmd_o.source != '0) || (wr_cmd_o.len != LEN_W'(EBEAT_BYTES)) ||
                  (wr_cmd_o.addr != (rec_addr | RestOffset)) ||
                  ((rest_cmd_q == taken_q) && !cpl_hs);
      end else if (wr_cmd_valid_o) begin
        rec_addr = addr_q[phase_cmd_q[QW-1:0]];
        rec_rest_st = rest_st_q[phase_cmd_q[QW-1:0]];
        phase_early = (phase_cmd_q == rest_done_q);
        cmd_bad = (wr_cmd_o.source != '0) || (wr_cmd_o.addr != rec_addr) ||
                  (wr_cmd_o.len != ((rec_rest_st == ST_OK) ? LEN_W'(EBEAT_BYTES) : '0));
      end
      // The done comes with its phase part's write done (the writer has no output register) or
      // after it.
      phase_now = (done_q == phase_done_q);
      exp_status = (rest_st_q[done_q[QW-1:0]] != ST_OK) ? rest_st_q[done_q[QW-1:0]] :
                   phase_now ? wr_done_i.status : phase_st_q[done_q[QW-1:0]];
      done_bad = done_valid_o && ((phase_now && !(wdone_hs && wdone_phase)) ||
                                  (done_status_o != exp_status));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : counts
      if (!rst_ni) begin
        taken_q      <= '0;
        rest_cmd_q   <= '0;
        phase_cmd_q  <= '0;
        wdone_q      <= '0;
        rest_done_q  <= '0;
        phase_done_q <= '0;
        done_q       <= '0;
      end else begin
        taken_q      <= taken_q + CntW'(cpl_hs);
        rest_cmd_q   <= rest_cmd_q + CntW'(cmd_hs && !cmd_phase);
        phase_cmd_q  <= phase_cmd_q + CntW'(cmd_hs && cmd_phase);
        wdone_q      <= wdone_q + CntW'(wdone_hs);
        rest_done_q  <= rest_done_q + CntW'(wdone_hs && !wdone_phase);
        phase_done_q <= phase_done_q + CntW'(wdone_hs && wdone_phase);
        done_q       <= done_q + CntW'(done_hs);
      end
    end

    always_ff @(posedge clk_i) begin : store
      if (cpl_hs) begin
        addr_q[taken_q[QW-1:0]] <= cpl_addr_i;
      end
      if (cmd_hs) begin
        kind_q[cmd_n[KW-1:0]] <= cmd_phase;
      end
      if (wdone_hs && !wdone_phase) begin
        rest_st_q[rest_done_q[QW-1:0]] <= wr_done_i.status;
      end
      if (wdone_hs && wdone_phase) begin
        phase_st_q[phase_done_q[QW-1:0]] <= wr_done_i.status;
      end
    end

    a_cmd_shape :
    assert property (@(posedge clk_i) disable iff (chk_off) !cmd_bad)
    else $error("completion write command not the next record part's bytes at its address");
    // The atomicity rule: the part with the phase is issued only after the rest's write done.
    a_phase_after_rest :
    assert property (@(posedge clk_i) disable iff (chk_off) !phase_early)
    else $error("phase part of a record offered before the write done of its rest");
    a_src_beat :
    assert property (@(posedge clk_i) disable iff (chk_off)
        wr_src_valid_o |-> (wr_src_keep_o == KeepFull) && wr_src_last_o)
    else $error("record beat not full, or not last");
    a_wdone_after_cmd :
    assert property (@(posedge clk_i) disable iff (chk_off) wdone_hs |-> (wdone_q != cmd_n))
    else $error("write done taken for a command not issued");
    a_done_after_wdone :
    assert property (@(posedge clk_i) disable iff (chk_off) !done_bad)
    else $error("record done before its phase part's write done, or with another status");
    a_pending :
    assert property (@(posedge clk_i) disable iff (chk_off)
        (taken_q - phase_done_q) <= CntW'(PendDepth))
    else $error("more than %0d records between intake and last write done", PendDepth);
    a_q_room :
    assert property (@(posedge clk_i) disable iff (chk_off) ((taken_q - done_q) < CntW'(QDepth)))
    else $error("checker queue overflow");
    // Cover point: PendDepth records between intake and their last write done (the limit).
    c_pending_limit :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (taken_q - phase_done_q) == CntW'(PendDepth));
  end
endmodule

`default_nettype wire
