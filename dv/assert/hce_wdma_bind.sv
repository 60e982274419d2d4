// Binds the write DMA checker to every hce_wdma instance and the completion writer checkers to
// every hce_cpl_writer instance.
//
// Function: attaches hce_wdma_chk, with the instance's parameters, to all hce_wdma ports and to
// its internal grant strobes (the granted source, the command's last burst, the zero-byte
// retires), and to hce_cpl_writer one hce_hs_chk per valid/ready interface and
// hce_cpl_writer_chk for its record, beat and done ordering. Latency and handshakes: none.

bind hce_wdma hce_wdma_chk #(
    .DataWidth     (DataWidth),
    .NumOutstanding(NumOutstanding),
    .NumSources    (NumSources)
) u_hce_wdma_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_valid_i     (cmd_valid_i),
    .cmd_ready_o     (cmd_ready_o),
    .cmd_i           (cmd_i),
    .src_valid_i     (src_valid_i),
    .src_ready_o     (src_ready_o),
    .src_data_i      (src_data_i),
    .src_keep_i      (src_keep_i),
    .src_last_i      (src_last_i),
    .done_valid_o    (done_valid_o),
    .done_ready_i    (done_ready_i),
    .done_o          (done_o),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awqos_o   (m_axi_awqos_o),
    .m_axi_awregion_o(m_axi_awregion_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .ras_to_tick_i   (ras_to_tick_i),
    .ras_wr_limit_i  (ras_wr_limit_i),
    .idle_o          (idle_o),
    .slot_tout_i     (resp_slot_tout),
    .gnt_src_i       (gnt_src),
    .gnt_last_i      (gnt_burst.last),
    .zero_retire_i   (zero_retire)
);

bind hce_cpl_writer hce_hs_chk #(
    .Width(hce_pkg::ADDR_W + $bits(hce_pkg::cpl_t) + hce_pkg::QUEUE_W)
) u_hce_cpl_in_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(cpl_valid_i),
    .ready_i(cpl_ready_o),
    .data_i ({cpl_addr_i, cpl_i, cpl_queue_i})
);

bind hce_cpl_writer hce_hs_chk #(
    .Width($bits(hce_pkg::wr_cmd_t))
) u_hce_cpl_cmd_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(wr_cmd_valid_o),
    .ready_i(wr_cmd_ready_i),
    .data_i (wr_cmd_o)
);

bind hce_cpl_writer hce_hs_chk #(
    .Width(hce_pkg::EBEAT_W + hce_pkg::EKEEP_CNT_W + 1)
) u_hce_cpl_src_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(wr_src_valid_o),
    .ready_i(wr_src_ready_i),
    .data_i ({wr_src_data_o, wr_src_keep_o, wr_src_last_o})
);

bind hce_cpl_writer hce_hs_chk #(
    .Width($bits(hce_pkg::wr_done_t))
) u_hce_cpl_wdone_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(wr_done_valid_i),
    .ready_i(wr_done_ready_o),
    .data_i (wr_done_i)
);

bind hce_cpl_writer hce_hs_chk #(
    .Width(hce_pkg::QUEUE_W + hce_pkg::STATUS_W)
) u_hce_cpl_done_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(done_valid_o),
    .ready_i(done_ready_i),
    .data_i ({done_queue_o, done_status_o})
);

bind hce_cpl_writer hce_cpl_writer_chk #(
    .PendDepth(PendDepth),
    .DataWidth(DataWidth)
) u_hce_cpl_writer_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cpl_valid_i    (cpl_valid_i),
    .cpl_ready_o    (cpl_ready_o),
    .cpl_addr_i     (cpl_addr_i),
    .wr_cmd_valid_o (wr_cmd_valid_o),
    .wr_cmd_ready_i (wr_cmd_ready_i),
    .wr_cmd_o       (wr_cmd_o),
    .wr_src_valid_o (wr_src_valid_o),
    .wr_src_ready_i (wr_src_ready_i),
    .wr_src_keep_o  (wr_src_keep_o),
    .wr_src_last_o  (wr_src_last_o),
    .wr_done_valid_i(wr_done_valid_i),
    .wr_done_ready_o(wr_done_ready_o),
    .wr_done_i      (wr_done_i),
    .done_valid_o   (done_valid_o),
    .done_ready_i   (done_ready_i),
    .done_status_o  (done_status_o)
);
