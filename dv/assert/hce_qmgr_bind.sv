// Binds the queue manager and CSR block checkers to every instance of hce_qmgr and hce_csr.
//
// Function: connects hce_qmgr_chk to the ports and the per-queue event vectors of hce_qmgr,
// and hce_csr_chk to the AXI4-Lite port and the command outputs of hce_csr.
// Latency and handshakes: none.

`default_nettype none

bind hce_qmgr hce_qmgr_chk #(
    .NumQueues    (NumQueues),
    .DataWidth    (DataWidth),
    .PrefetchDepth(PrefetchDepth),
    .KeepW        (KEEP_W)
) u_hce_qmgr_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (csr_qmgr_cfg_i),
    .rdma_cmd_valid_i (rdma_cmd_valid_o),
    .rdma_cmd_ready_i (rdma_cmd_ready_i),
    .rdma_cmd_i       (rdma_cmd_o),
    .rdma_valid_i     (rdma_valid_i),
    .rdma_ready_i     (rdma_ready_o),
    .rdma_keep_i      (rdma_keep_i),
    .rdma_last_i      (rdma_last_i),
    .trk_valid_i      (u_fetch.trk_rd_valid),
    .job_valid_i      (job_valid_o),
    .job_ready_i      (job_ready_i),
    .job_i            (job_o),
    .cpl_valid_i      (cpl_valid_i),
    .cpl_ready_i      (cpl_ready_o),
    .cpl_id_i         (cpl_id_i),
    .cpl_status_i     (cpl_status_i),
    .cplw_valid_i     (cplw_valid_o),
    .cplw_ready_i     (cplw_ready_i),
    .cplw_addr_i      (cplw_addr_o),
    .cplw_cpl_i       (cplw_cpl_o),
    .cplw_queue_i     (cplw_queue_o),
    .cplw_done_valid_i(cplw_done_valid_i),
    .cplw_done_ready_i(cplw_done_ready_o),
    .cplw_done_queue_i(cplw_done_queue_i),
    .fetch_idx_i      (q_fetch_idx),
    .head_idx_i       (q_disp_idx),
    .cq_alloc_i       (q_cq_alloc),
    .sts_i            (qmgr_csr_sts_o),
    .fetch_ok_i       (q_fetch_ok),
    .fetch_cnt_i      (q_fetch_cnt),
    .fetch_issue_i    (q_fetch_issue),
    .fetch_done_i     (q_fetch_done),
    .land_valid_i     (q_land_valid),
    .disp_req_i       (q_disp_req),
    .disp_issue_i     (q_disp_issue),
    .flag_we_i        (q_flag_we),
    .cq_full_i        (q_cq_full),
    .cpl_accept_i     (q_cpl_accept),
    .cplw_done_i      (q_cplw_done),
    .job_fifo_wr_i    (u_disp.d2_valid),
    .job_fifo_ready_i (u_disp.fifo_wr_ready),
    .pend_valid_i     (u_cpl.pend_rd_valid)
);

bind hce_csr hce_csr_chk #(
    .NumQueues(NumQueues),
    .AddrWidth(AddrWidth)
) u_hce_csr_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .awvalid_i(s_axil_awvalid_i),
    .awready_i(s_axil_awready_o),
    .awaddr_i (s_axil_awaddr_i),
    .awprot_i (s_axil_awprot_i),
    .wvalid_i (s_axil_wvalid_i),
    .wready_i (s_axil_wready_o),
    .wdata_i  (s_axil_wdata_i),
    .wstrb_i  (s_axil_wstrb_i),
    .bvalid_i (s_axil_bvalid_o),
    .bready_i (s_axil_bready_i),
    .bresp_i  (s_axil_bresp_o),
    .arvalid_i(s_axil_arvalid_i),
    .arready_i(s_axil_arready_o),
    .araddr_i (s_axil_araddr_i),
    .arprot_i (s_axil_arprot_i),
    .rvalid_i (s_axil_rvalid_o),
    .rready_i (s_axil_rready_i),
    .rdata_i  (s_axil_rdata_o),
    .rresp_i  (s_axil_rresp_o),
    .cmd_i    (csr_qmgr_cmd_o),
    .abort_i  (csr_abort_o)
);

`default_nettype wire
