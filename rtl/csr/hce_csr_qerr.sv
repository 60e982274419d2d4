// Queue error registers of the CSR block: QERR and CPL_FAIL_IDX of every queue block.
//
// Function: per queue, QERR.CPL_FAIL (a completion-record write failed since the last RESTART),
// QERR.CPL_FAIL_CNT (failed record writes since RESTART, saturating at 255) and CPL_FAIL_IDX
// (completion slot and sq_index of the first failed record since RESTART), all from the RAS
// unit's one event per failed record write; QERR.CFG_REFUSED (sticky, write 1 to clear) from
// the CSR block's refused SIZE or ring-base writes; QERR.CQ_NOROOM, the queue manager's level
// (no completion slot free for the next dispatch), read as it is. RESTART clears CPL_FAIL,
// CPL_FAIL_CNT and CPL_FAIL_IDX; an event in the cycle of a RESTART or of a clear is kept (a
// set wins), so no failure report is lost.
// Latency: an event or a write is in the read view one cycle later.
// Handshakes: none; every input is a pulse except cq_noroom_i.

`default_nettype none

module hce_csr_qerr #(
    parameter int unsigned NumQueues = 8  // queue blocks present, 1 to 8
) (
    input  wire logic                                 clk_i,             // aclk
    input  wire logic                                 rst_ni,            // aclk reset
    // RAS unit: one event per failed completion-record write
    input  wire logic                                 cpl_fail_valid_i,  // pulse
    input  wire logic [   hce_pkg::QUEUE_W-1:0]       cpl_fail_queue_i,  // its queue
    input  wire logic [hce_pkg::RING_IDX_W-1:0]       cpl_fail_slot_i,   // cpl slot
    input  wire logic [hce_pkg::RING_IDX_W-1:0]       cpl_fail_index_i,  // sq_index
    // Queue manager: no completion slot free for the next dispatch (level)
    input  wire logic [          NumQueues-1:0]       cq_noroom_i,
    // CSR block: per queue, a refused SIZE or base write, a QERR write of 1 to CFG_REFUSED,
    // the RESTART command pulse
    input  wire logic [          NumQueues-1:0]       cfg_refused_i,
    input  wire logic [          NumQueues-1:0]       clear_refused_i,
    input  wire logic [          NumQueues-1:0]       restart_i,
    // Read views
    output logic      [          NumQueues-1:0][31:0] qerr_o,            // QERR
    output logic      [          NumQueues-1:0][31:0] fail_idx_o         // CPL_FAIL_IDX
);

  import hce_pkg::*;

  // QERR fields (RAS unit microarchitecture, "Registers", per queue).
  localparam int unsigned QERR_CPL_FAIL_BIT = 0;
  localparam int unsigned QERR_CFG_REFUSED_BIT = 1;
  localparam int unsigned QERR_CQ_NOROOM_BIT = 2;
  localparam int unsigned QERR_CNT_LSB = 8;
  localparam int unsigned FAIL_CNT_W = 8;
  localparam logic [FAIL_CNT_W-1:0] FAIL_CNT_MAX = '1;

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_qerr: NumQueues must be 1 to 8");
  end

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic                  fail_ev;  // a failed record write of this queue, this cycle
    logic                  fail_q;  // CPL_FAIL
    logic                  fail_d;
    logic [FAIL_CNT_W-1:0] cnt_q;  // CPL_FAIL_CNT
    logic [FAIL_CNT_W-1:0] cnt_d;
    logic                  refused_q;  // CFG_REFUSED
    logic                  refused_d;
    logic                  idx_we;  // the first failure since RESTART names its record
    logic [RING_IDX_W-1:0] slot_q;
    logic [RING_IDX_W-1:0] index_q;

    assign fail_ev = cpl_fail_valid_i && (32'(cpl_fail_queue_i) == q);

    // CPL_FAIL and CPL_FAIL_CNT: cleared by RESTART, set and counted by an event (the event of
    // the RESTART cycle is the first of the new count).
    always_comb begin : fail_next
      fail_d = restart_i[q] ? 1'b0 : fail_q;
      cnt_d  = restart_i[q] ? '0 : cnt_q;
      if (fail_ev) begin
        fail_d = 1'b1;
        if (cnt_d != FAIL_CNT_MAX) begin
          cnt_d = cnt_d + 1'b1;
        end
      end
    end

    // CFG_REFUSED: write 1 to clear; a refusal in the same cycle wins.
    always_comb begin : refused_next
      refused_d = refused_q && !clear_refused_i[q];
      if (cfg_refused_i[q]) begin
        refused_d = 1'b1;
      end
    end

    // CPL_FAIL_IDX holds the first failed record since RESTART (zero after it).
    assign idx_we = restart_i[q] || (fail_ev && (!fail_q || restart_i[q]));

    always_ff @(posedge clk_i or negedge rst_ni) begin : flag_regs
      if (!rst_ni) begin
        fail_q    <= 1'b0;
        cnt_q     <= '0;
        refused_q <= 1'b0;
      end else begin
        fail_q    <= fail_d;
        cnt_q     <= cnt_d;
        refused_q <= refused_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : idx_regs
      if (!rst_ni) begin
        slot_q  <= '0;
        index_q <= '0;
      end else if (idx_we) begin
        slot_q  <= fail_ev ? cpl_fail_slot_i : '0;
        index_q <= fail_ev ? cpl_fail_index_i : '0;
      end
    end

    always_comb begin : read_view
      qerr_o[q]                           = '0;
      qerr_o[q][QERR_CPL_FAIL_BIT]        = fail_q;
      qerr_o[q][QERR_CFG_REFUSED_BIT]     = refused_q;
      qerr_o[q][QERR_CQ_NOROOM_BIT]       = cq_noroom_i[q];
      qerr_o[q][QERR_CNT_LSB+:FAIL_CNT_W] = cnt_q;
      fail_idx_o[q]                       = {index_q, slot_q};
    end
  end

endmodule

`default_nettype wire
