// Binds the read DMA checker to every hce_rdma instance.
//
// Function: one hce_rdma_chk per hce_rdma, connected by name to its ports and to its internal
// issue, slot, drain and packer status and, inside u_resv (hce_rdma_resv), to the reservation
// counts. Latency and handshakes: none.

`default_nettype none

bind hce_rdma hce_rdma_chk #(
    .DataWidth     (DataWidth),
    .NumOutstanding(NumOutstanding),
    .NumSlots      (NumSlots),
    .NumClients    (NumClients),
    .OutDepth      (OutDepth),
    .InflightW     (InflightW)
) u_rdma_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cmd_valid_i         (cmd_valid_i),
    .cmd_ready_o         (cmd_ready_o),
    .cmd_i               (cmd_i),
    .out_valid_o         (out_valid_o),
    .out_ready_i         (out_ready_i),
    .out_data_o          (out_data_o),
    .out_keep_o          (out_keep_o),
    .out_last_o          (out_last_o),
    .out_poison_o        (out_poison_o),
    .out_status_o        (out_status_o),
    .out_err_addr_o      (out_err_addr_o),
    .m_axi_arid_o        (m_axi_arid_o),
    .m_axi_araddr_o      (m_axi_araddr_o),
    .m_axi_arlen_o       (m_axi_arlen_o),
    .m_axi_arsize_o      (m_axi_arsize_o),
    .m_axi_arburst_o     (m_axi_arburst_o),
    .m_axi_arlock_o      (m_axi_arlock_o),
    .m_axi_arcache_o     (m_axi_arcache_o),
    .m_axi_arprot_o      (m_axi_arprot_o),
    .m_axi_arqos_o       (m_axi_arqos_o),
    .m_axi_arregion_o    (m_axi_arregion_o),
    .m_axi_arvalid_o     (m_axi_arvalid_o),
    .m_axi_arready_i     (m_axi_arready_i),
    .m_axi_rid_i         (m_axi_rid_i),
    .m_axi_rdata_i       (m_axi_rdata_i),
    .m_axi_rresp_i       (m_axi_rresp_i),
    .m_axi_rlast_i       (m_axi_rlast_i),
    .m_axi_rvalid_i      (m_axi_rvalid_i),
    .m_axi_rready_o      (m_axi_rready_o),
    .rbuf_rd_corr        (rbuf_rd_corr),
    .rbuf_rd_uncorr      (rbuf_rd_uncorr),
    .idle_o              (idle_o),
    .iss_gnt             (iss_gnt),
    .iss_gnt_valid       (iss_gnt_valid),
    .iss_ar_valid        (iss_ar_valid),
    .slots_iss_slot      (slots_iss_slot),
    .slot_busy           (slot_busy),
    .slot_credit_count   (slot_credit_count),
    .axi_credit_count    (axi_credit_count),
    .slot_quar_wait      (slot_quar_wait),
    .resv_held_q         (u_resv.held_q),
    .resv_spare_q        (u_resv.spare_q),
    .resv_iss_ok         (resv_iss_ok),
    .slots_free          (slots_free),
    .resv_end_client_q   (u_resv.end_client_q),
    .drain_gnt           (drain_gnt),
    .drain_slots_adv     (drain_slots_adv),
    .drain_slots_adv_slot(drain_slots_adv_slot),
    .drain_slots_adv_last(drain_slots_adv_last),
    .drain_free_client   (drain_free_client),
    .drain_inflight      (drain_inflight),
    .pack_drain_level    (pack_drain_level),
    .drain_order_overflow(drain_order_overflow),
    .pack_overflow       (pack_overflow)
);

`default_nettype wire
