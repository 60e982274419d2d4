// Binds the engine port checker to every hce_engine instance.
//
// Function: attaches hce_engine_port_chk, with the instance's CoreIndex, to all hce_engine
// ports, and hce_sqz_pack_chk to the engine's output and the squeeze unit's feedback stream.
// Latency and handshakes: none.

bind hce_engine hce_engine_port_chk #(
    .CoreIndex(CoreIndex)
) u_hce_engine_port_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_valid_i     (job_valid_i),
    .job_ready_o     (job_ready_o),
    .job_i           (job_i),
    .dat_valid_i     (dat_valid_i),
    .dat_ready_o     (dat_ready_o),
    .dat_i           (dat_i),
    .key_req_valid_o (key_req_valid_o),
    .key_req_ready_i (key_req_ready_i),
    .key_req_o       (key_req_o),
    .key_rsp_valid_i (key_rsp_valid_i),
    .key_rsp_i       (key_rsp_i),
    .key_zeroize_i   (key_zeroize_i),
    .out_valid_o     (out_valid_o),
    .out_ready_i     (out_ready_i),
    .out_o           (out_o),
    .sts_valid_o     (sts_valid_o),
    .sts_ready_i     (sts_ready_i),
    .sts_o           (sts_o),
    .abort_i         (abort_i),
    .idle_o          (idle_o),
    .ras_inj_valid_i (ras_inj_valid_i),
    .ras_inj_lane_i  (ras_inj_lane_i),
    .ras_parity_err_o(ras_parity_err_o),
    .zero_cut_i      (core_zero_cut)
);

// Packed output and feedback beats of the squeeze unit (every beat but a lane's last full).
bind hce_engine hce_sqz_pack_chk u_hce_sqz_out_pack_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .beat_i (out_o)
);

bind hce_squeeze hce_sqz_pack_chk u_hce_sqz_fb_pack_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sqz_pad_fb_valid_o),
    .beat_i (sqz_pad_fb_o)
);
