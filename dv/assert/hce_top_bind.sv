// Binds the top-level port checker to hce_top.
//
// Function: attaches hce_top_port_chk, with the instance's Config, to every hce_top port
// except eclk_i and erst_ni (no port of hce_top is in the eclk domain). Latency and
// handshakes: none.

bind hce_top hce_top_port_chk #(
    .Config(Config)
) u_hce_top_port_chk (
    .aclk_i          (aclk_i),
    .arst_ni         (arst_ni),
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
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arlock_o  (m_axi_arlock_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arqos_o   (m_axi_arqos_o),
    .m_axi_arregion_o(m_axi_arregion_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .key_valid_i     (key_valid_i),
    .key_ready_o     (key_ready_o),
    .key_slot_i      (key_slot_i),
    .key_data_i      (key_data_i),
    .key_len_i       (key_len_i),
    .key_policy_i    (key_policy_i),
    .irq_cq_o        (irq_cq_o),
    .irq_err_o       (irq_err_o)
);

// One completion record per (queue, sq_index) per pass over the submission ring, at the
// queue manager's hand-over and record ports inside hce_top.
bind hce_top hce_qmgr_once_chk #(
    .NumQueues(NumQueues)
) u_hce_qmgr_once_chk (
    .clk_i      (aclk_i),
    .rst_ni     (a_rst_n),
    .job_valid_i(qm_job_valid),
    .job_ready_i(qm_job_ready),
    .job_id_i   (qm_job.id),
    .rec_valid_i(cplw_valid),
    .rec_ready_i(cplw_ready),
    .rec_i      (cplw_cpl)
);
