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
    .idle_o               (idle_o),
    .seq_idle_i           (sq_idle)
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

// The block framer's chunked word count: exact in every cycle (hce_pad_wcnt_chk).
bind hce_pad_frame hce_pad_wcnt_chk #(
    .CountW(WcntCountW),
    .LoW   (WcntLoW),
    .Chunks(WcntChunks),
    .ChunkW(WcntChunkW),
    .BaseW (BASE_W)
) u_wcnt_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (pass_start_i),
    .word_i (fr_wcnt_word),
    .count_i(fr_wcnt_q),
    .ones_i (fr_wcnt_ones_q),
    .base_i (cfg_i.len_base)
);
