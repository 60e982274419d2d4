// Checker of the hce_cpl_writer ordering, bound to every instance of hce_cpl_writer.
//
// Function: one write command per record, of CPL_BYTES bytes at the record's ring address, source
// 0, in record order (offered from the cycle the record is taken); two full source beats per
// record, the last flag on the second only; a write done only for a record whose command was
// issued; the done to the queue manager only after the record's write done, in order, with the
// write done's status; at most PendDepth records between intake and write done. No property is
// checked at the first clock edge, where a simulator may see the random initial values before the
// reset. Input-only. Latency and handshakes: none.

`default_nettype none

module hce_cpl_writer_chk #(
    parameter int unsigned PendDepth = 8  // records in flight, at most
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

  logic                 cpl_hs;
  logic                 cmd_hs;
  logic                 src_hs;
  logic                 wdone_hs;
  logic                 done_hs;
  logic    [  CntW-1:0] taken_q;  // records taken
  logic    [  CntW-1:0] cmds_q;  // write commands issued
  logic    [  CntW-1:0] wdone_q;  // write dones taken
  logic    [  CntW-1:0] done_q;  // dones given to the queue manager
  logic                 beat_hi_q;  // the next source beat is a record's second
  logic    [ADDR_W-1:0] addr_q                                                  [QDepth];
  status_e              st_q                                                    [QDepth];
  logic    [      QW:0] st_wr_q;
  logic    [      QW:0] st_rd_q;

  assign cpl_hs   = cpl_valid_i && cpl_ready_o;
  assign cmd_hs   = wr_cmd_valid_o && wr_cmd_ready_i;
  assign src_hs   = wr_src_valid_o && wr_src_ready_i;
  assign wdone_hs = wr_done_valid_i && wr_done_ready_o;
  assign done_hs  = done_valid_o && done_ready_i;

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
  a_done_after_wdone :
  assert property (@(posedge clk_i) disable iff (chk_off)
      done_valid_o |-> (st_wr_q != st_rd_q) && (done_status_o == st_q[st_rd_q[QW-1:0]]))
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

endmodule

`default_nettype wire
