// Binds the framing unit's checkers: the port checker to every hce_pad instance, the job
// sequencer's checker to every hce_pad_seq instance and the word count rules to every framer.
//
// Function: attaches hce_pad_chk to all hce_pad ports and hce_pad_seq_chk to the sequencer's
// header registers, lane states and command ports. Latency and handshakes: none.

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
    .core_pad_word_rdy_i  (core_pad_word_rdy_i),
    .pad_sqz_cmd_valid_o  (pad_sqz_cmd_valid_o),
    .pad_sqz_cmd_ready_i  (pad_sqz_cmd_ready_i),
    .pad_sqz_cmd_o        (pad_sqz_cmd_o),
    .sqz_pad_fb_valid_i   (sqz_pad_fb_valid_i),
    .sqz_pad_fb_ready_o   (sqz_pad_fb_ready_o),
    .sqz_pad_fb_i         (sqz_pad_fb_i),
    .abort_i              (abort_i),
    .qabort_i             (qabort_i),
    .idle_o               (idle_o)
);

// The job sequencer's internal checker: header registers, lane jobs, shared command ports.
bind hce_pad_seq hce_pad_seq_chk u_hce_pad_seq_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .hd_valid_q      (hd_valid_q),
    .hd_load         (hd_load),
    .hdr_take        (hdr_take),
    .lane_idle       ({sq_state_q[1] == LS_IDLE, sq_state_q[0] == LS_IDLE}),
    .lane_cmd        ({sq_state_q[1] == LS_CMD, sq_state_q[0] == LS_CMD}),
    .lane_sqz        ({sq_state_q[1] == LS_SQZ, sq_state_q[0] == LS_SQZ}),
    .whole_q         (sq_whole_q),
    .lane_busy       (sq_busy),
    .core_cmd_valid_o(core_cmd_valid_o),
    .core_cmd_ready_i(core_cmd_ready_i),
    .core_cmd_lanes  (core_cmd_o.lanes),
    .sqz_valid_o     (sqz_valid_o),
    .sqz_ready_i     (sqz_ready_i),
    .sqz_lane        (sqz_sel)
);

// The block framer's chunked word count: the SHA-2 length field is never offered while the
// count's upper bits still have a carry to take, and no carry into them is made while one is
// pending (the low chunk is zero after a carry). Each rule says two flags are never high
// together, which the common cells' at-most-one-bit checker states.
bind hce_pad_frame hce_onehot_chk #(
    .N(2)
) u_wcnt_len_settled_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i ({out_valid_o && fr_len_word, fr_wcnt_cy_q})
);

bind hce_pad_frame hce_onehot_chk #(
    .N(2)
) u_wcnt_carry_single_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i ({fr_wcnt_cy_d, fr_wcnt_cy_q})
);
