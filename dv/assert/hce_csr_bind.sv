// Binds the CSR block checkers to every instance of hce_csr, hce_csr_coal and hce_csr_perf.
//
// Function: connects hce_csr_chk to the AXI4-Lite port, the queue configuration and command
// outputs and the abort pulse of hce_csr; hce_csr_coal_chk to the record reports, the tick and
// the set pulses of the coalescing unit; hce_csr_perf_chk to the counter read select and
// events. Latency and handshakes: none.

`default_nettype none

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
    .cfg_i    (csr_qmgr_cfg_o),
    .cmd_i    (csr_qmgr_cmd_o),
    .abort_i  (csr_abort_o)
);

bind hce_csr_coal hce_csr_coal_chk #(
    .NumQueues(NumQueues)
) u_hce_csr_coal_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rec_irq_i(rec_irq_i),
    .rec_err_i(rec_err_i),
    .tick_i   (tick_q),
    .count0_i (gen_queue[0].count_q),
    .set_i    (set_o)
);

bind hce_csr_perf hce_csr_perf_chk #(
    .NumCnt(NumCnt)
) u_hce_csr_perf_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_sel_i   (rd_sel),
    .inc_i      (inc_q),
    .pair_elig_i(disp_pair_elig_i),
    .paired_i   (disp_paired_i)
);

`default_nettype wire
