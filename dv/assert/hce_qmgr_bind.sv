// Binds the queue manager checkers to every instance of hce_qmgr and hce_qmgr_queue.
//
// Function: connects hce_qmgr_chk to the ports, the per-queue event vectors, the two arbiters'
// requests and grants and the prefetch buffer banks of hce_qmgr, and hce_qmgr_queue_chk to the
// state of every queue. Latency and handshakes: none.

`default_nettype none

bind hce_qmgr hce_qmgr_chk #(
    .NumQueues    (NumQueues),
    .DataWidth    (DataWidth),
    .PrefetchDepth(PrefetchDepth),
    .PrefetchReads(PrefetchReads),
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
    .job_occupancy_i  (u_disp.occupancy),
    .bank_rd_valid_i  (u_disp.bank_rd_valid),
    .buf_rd_i         (u_disp.rd_main),
    .buf_rd_slot_i    (u_disp.rd_slot),
    .buf_wr_en_i      (u_disp.buf_wr_en_i),
    .buf_wr_slot_i    (u_disp.buf_wr_addr_i),
    .pend_valid_i     (u_cpl.pend_rd_valid),
    .fetch_req_i      (u_fetch.arb_req),
    .fetch_gnt_i      (u_fetch.arb_gnt),
    .disp_gnt_i       (u_disp.arb_gnt),
    .irq_status_i     (irq_status_q),
    .irq_enable_i     (csr_qmgr_ctrl_i.irq_enable),
    .irq_cq_i         (irq_cq_o),
    .irq_err_i        (irq_err_o)
);

bind hce_qmgr_queue hce_qmgr_queue_chk #(
    .PrefetchDepth(PrefetchDepth),
    .JobWindow    (JobWindow),
    .CntW         (CNT_W),
    .JcntW        (JCNT_W)
) u_hce_qmgr_queue_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .glb_enable_i (glb_enable_i),
    .q_stop_i     (q_stop),
    .drain_i      (drain_q),
    .head_we_i    (head_we),
    .cq_reset_i   (cq_reset),
    .busy_i       (q_busy),
    .sq_head_m_i  (sq_head_m),
    .sq_fetch_i   (sq_fetch_q),
    .sq_mask_i    (sq_mask),
    .cq_mask_i    (cq_mask),
    .cq_alloc_i   (cq_alloc_m),
    .fetch_ok_i   (fetch_ok_o),
    .fetch_cnt_i  (fetch_cnt_o),
    .fetch_issue_i(fetch_issue_i),
    .fetch_done_i (fetch_done_i),
    .cmd_out_i    (cmd_out_q),
    .land_valid_i (land_valid_i),
    .slot_ready_i (slot_ready_q),
    .disp_req_i   (disp_req_o),
    .disp_issue_i (disp_issue_i),
    .job_pend_i   (job_pend_q),
    .job_cnt_i    (job_cnt_q),
    .job_lim_i    (job_lim),
    .cpl_accept_i (cpl_accept_i),
    .cq_full_i    (cq_full_o),
    .cq_resv_i    (cq_resv_m),
    .cq_noroom_i  (cq_noroom_q)
);

`default_nettype wire

