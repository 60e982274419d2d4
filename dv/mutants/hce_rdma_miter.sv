// Equivalence miter of the read DMA and its mutant c10 (make mutants, dv/mutants/mutants.tsv).
//
// Function: hce_rdma and hce_rdma_mutant (the same file with the row's faulty line, R beats
// taken on RVALID alone, written by the mutants script) side by side on the same free inputs,
// from the same power-up state, reset in the first cycle and free after it, with Secure-boot's
// parameters. The one input rule assumed is the AXI4 one that a subordinate asserts RVALID
// only after the handshake of the read's address (AMBA AXI and ACE Protocol Specification,
// "Dependencies between channel handshake signals"), which also keeps RVALID low in reset.
// Asserted in every later cycle, reset cycles included: the mutant's R-beat enable equals the
// original's (the one net the faulty line drives), so both copies take the same R beats, and
// the rest of the two files, the same text, gives the same state and outputs cycle for cycle.
// Two helper assertions make it inductive: an AR handshake since reset means RREADY is high,
// and ARVALID is low while RREADY is low. Formal proofs only (dv/mutants/rdma_c10.sby:
// k-induction, and a cover of an R beat taken).
// Latency: none. Handshakes: none (every input free but RVALID).

`default_nettype none

module hce_rdma_miter #(
    parameter int unsigned DataWidth = 64,  // Secure-boot's AXI data width
    parameter int unsigned NumOutstanding = 2,  // Secure-boot's bursts in flight
    parameter int unsigned BufBytes = 512,  // Secure-boot's read buffer
    parameter int unsigned NumClients = 3,  // descriptor fetch, one core's two lanes
    // Derived: read buffer codeword width
    localparam int unsigned CodeW = DataWidth + 2 + hce_pkg::secded_check_bits(DataWidth + 2)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, low in cycle 0
    input wire logic [NumClients-1:0] cmd_valid_i,  // commands offered
    input wire hce_pkg::rd_cmd_t [NumClients-1:0] cmd_i,  // commands
    input wire logic [NumClients-1:0] out_ready_i,  // output streams taken
    input wire logic m_axi_arready_i,  // ARREADY
    input wire logic [hce_pkg::AXI_ID_W-1:0] m_axi_rid_i,  // RID
    input wire logic [DataWidth-1:0] m_axi_rdata_i,  // RDATA
    input wire logic [1:0] m_axi_rresp_i,  // RRESP
    input wire logic m_axi_rlast_i,  // RLAST
    input wire logic m_axi_rvalid_i,  // RVALID (after an AR handshake only)
    input wire logic ras_inj_wr_i,  // write injection
    input wire logic [CodeW-1:0] ras_inj_wmask_i,  // write flip mask
    input wire logic ras_inj_rd_i,  // read injection
    input wire logic [CodeW-1:0] ras_inj_rmask_i,  // read flip mask
    input wire logic ras_to_tick_i,  // time-out tick
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] ras_rd_limit_i  // RD_LIMIT
);

  logic gold_ar_valid;
  logic mut_ar_valid;

  hce_rdma #(
      .DataWidth     (DataWidth),
      .NumOutstanding(NumOutstanding),
      .BufBytes      (BufBytes),
      .NumClients    (NumClients)
  ) u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .out_ready_i     (out_ready_i),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .ras_inj_wr_i    (ras_inj_wr_i),
      .ras_inj_wmask_i (ras_inj_wmask_i),
      .ras_inj_rd_i    (ras_inj_rd_i),
      .ras_inj_rmask_i (ras_inj_rmask_i),
      .ras_to_tick_i   (ras_to_tick_i),
      .ras_rd_limit_i  (ras_rd_limit_i),
      .cmd_ready_o     (),
      .out_valid_o     (),
      .out_data_o      (),
      .out_keep_o      (),
      .out_last_o      (),
      .out_poison_o    (),
      .out_status_o    (),
      .out_err_addr_o  (),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arlock_o  (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arqos_o   (),
      .m_axi_arregion_o(),
      .m_axi_arvalid_o (gold_ar_valid),
      .m_axi_rready_o  (),
      .ras_inj_done_o  (),
      .ras_buf_valid_o (),
      .ras_buf_ev_o    (),
      .ras_axi_valid_o (),
      .ras_axi_ev_o    (),
      .ras_rd_quar_o   (),
      .ras_stuck_o     (),
      .ras_to_valid_o  (),
      .ras_to_ev_o     (),
      .idle_o          ()
  );

  hce_rdma_mutant #(
      .DataWidth     (DataWidth),
      .NumOutstanding(NumOutstanding),
      .BufBytes      (BufBytes),
      .NumClients    (NumClients)
  ) u_mut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .out_ready_i     (out_ready_i),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .ras_inj_wr_i    (ras_inj_wr_i),
      .ras_inj_wmask_i (ras_inj_wmask_i),
      .ras_inj_rd_i    (ras_inj_rd_i),
      .ras_inj_rmask_i (ras_inj_rmask_i),
      .ras_to_tick_i   (ras_to_tick_i),
      .ras_rd_limit_i  (ras_rd_limit_i),
      .cmd_ready_o     (),
      .out_valid_o     (),
      .out_data_o      (),
      .out_keep_o      (),
      .out_last_o      (),
      .out_poison_o    (),
      .out_status_o    (),
      .out_err_addr_o  (),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arlock_o  (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arqos_o   (),
      .m_axi_arregion_o(),
      .m_axi_arvalid_o (mut_ar_valid),
      .m_axi_rready_o  (),
      .ras_inj_done_o  (),
      .ras_buf_valid_o (),
      .ras_buf_ev_o    (),
      .ras_axi_valid_o (),
      .ras_axi_ev_o    (),
      .ras_rd_quar_o   (),
      .ras_stuck_o     (),
      .ras_to_valid_o  (),
      .ras_to_ev_o     (),
      .idle_o          ()
  );

  // The first cycle of the trace (an initial value: formal proofs only).
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : init_reg
    init_q <= 1'b0;
  end

  always_comb begin : reset_first
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // An AR handshake of the original since reset; the subordinate answers that one copy (both
  // issue the same ARs as long as their R-beat enables agree, which is the claim).
  logic ar_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ar_seen_reg
    if (!rst_ni) begin
      ar_seen_q <= 1'b0;
    end else if (gold_ar_valid && m_axi_arready_i) begin
      ar_seen_q <= 1'b1;
    end
  end

  always_comb begin : axi_r_after_ar
    if (!ar_seen_q) begin
      assume (!m_axi_rvalid_i);
    end
  end

  // The claim and the two helpers of the induction.
  always_comb begin : equal_accept
    if (!init_q) begin
      assert (u_gold.r_accept == u_mut.r_accept);
      assert (!ar_seen_q || u_gold.rready_q);
      assert (u_gold.rready_q || !gold_ar_valid);
      // Not vacuous: R beats are taken under these assumptions.
      cover (u_gold.r_accept);
    end
  end

  logic unused_mut;

  assign unused_mut = mut_ar_valid;

endmodule

`default_nettype wire
