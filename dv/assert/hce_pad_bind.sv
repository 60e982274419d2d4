// Binds the framing unit's port checker to every hce_pad instance.
//
// Function: attaches hce_pad_chk to all hce_pad ports. Latency and handshakes: none.

bind hce_pad hce_pad_chk u_hce_pad_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .job_valid_i          (job_valid_i),
    .job_ready_o          (job_ready_o),
    .job_i                (job_i),
    .sess_nocore_i        (sess_i.nocore),
    .dat_valid_i          (dat_valid_i),
    .dat_ready_o          (dat_ready_o),
    .dat_i                (dat_i),
    .key_req_valid_o      (key_req_valid_o),
    .key_req_ready_i      (key_req_ready_i),
    .key_req_o            (key_req_o),
    .key_rsp_valid_i      (key_rsp_valid_i),
    .key_rsp_i            (key_rsp_i),
    .pad_core_cmd_valid_o (pad_core_cmd_valid_o),
    .pad_core_cmd_ready_i (pad_core_cmd_ready_i),
    .pad_core_cmd_o       (pad_core_cmd_o),
    .pad_core_word_valid_o(pad_core_word_valid_o),
    .pad_core_word_ready_i(pad_core_word_ready_i),
    .pad_core_word_o      (pad_core_word_o),
    .pad_sqz_cmd_valid_o  (pad_sqz_cmd_valid_o),
    .pad_sqz_cmd_ready_i  (pad_sqz_cmd_ready_i),
    .pad_sqz_cmd_o        (pad_sqz_cmd_o),
    .sqz_pad_fb_valid_i   (sqz_pad_fb_valid_i),
    .sqz_pad_fb_ready_o   (sqz_pad_fb_ready_o),
    .sqz_pad_fb_i         (sqz_pad_fb_i),
    .abort_i              (abort_i),
    .idle_o               (idle_o)
);
