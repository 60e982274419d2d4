// Binds the key store checkers to every hce_keys instance.
//
// Function: attaches hce_keys_chk to the ports and RAM port of hce_keys, and hce_keys_done_chk
// to the load port's done report in hce_keys_intake. Latency and handshakes: none.

`default_nettype none

bind hce_keys hce_keys_chk #(
    .NumCores (NumCores),
    .RetPerEng(RetPerEng),
    .RecTagW  (RecTagW)
) u_hce_keys_chk (
    .aclk_i             (aclk_i),
    .arst_ni            (arst_ni),
    .eclk_i             (eclk_i),
    .erst_ni            (erst_ni),
    .key_valid_i        (key_valid_i),
    .key_ready_o        (key_ready_o),
    .a_port_load        (a_port_load),
    .csr_key_valid_i    (csr_key_valid_i),
    .csr_key_ready_o    (csr_key_ready_o),
    .csr_key_i          (csr_key_i),
    .eng_key_req_valid_i(eng_key_req_valid_i),
    .key_eng_req_ready_o(key_eng_req_ready_o),
    .eng_key_req_i      (eng_key_req_i),
    .key_eng_rsp_valid_o(key_eng_rsp_valid_o),
    .key_eng_rsp_o      (key_eng_rsp_o),
    .key_eng_zeroize_o  (key_eng_zeroize_o),
    .use_user_valid     (use_user_valid),
    .ram_wr_en          (ram_wr_en),
    .ram_rd_en          (ram_rd_en),
    .e_ready_q          (e_ready_q),
    .key_inj_wr         (key_inj_wr),
    .use_rd_req         (use_rd_req),
    .e_start            (e_start),
    .e_op_idle          (e_op_idle),
    .op_drain           (e_op_drain),
    .cpl_accept_i       (cpl_accept_i),
    .cpl_accept_id_i    (cpl_accept_id_i),
    .cpl_accept_ready_o (cpl_accept_ready_o),
    .rec_done_i         (rec_done_i),
    .e_acc_valid        (e_acc_valid),
    .e_acc_id           (e_acc.id),
    .e_acc_num          (e_acc.num),
    .e_wipe             (e_wipe),
    .use_user_id        (use_user_id),
    .use_ret_valid      (use_ret_valid),
    .use_ret_id         (use_ret_id),
    .use_ret_match      (use_ret_match),
    .use_ret_num        (use_ret_num)
);

bind hce_keys_intake hce_keys_done_chk u_hce_keys_done_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_valid_i(key_valid_i),
    .key_ready_o(key_ready_o),
    .key_done_o (key_done_o),
    .e_ready_i  (sync_e_ready)
);

`default_nettype wire
