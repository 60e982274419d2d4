// Binds the unified hash core checker to every hce_core instance and the valid/ready checker
// to the output request, output stream, digest feedback and status ports of every hce_squeeze.
//
// Function: hce_core_chk on the ports of hce_core and on its pass registers (bound by name);
// hce_onehot_chk on the state bank's write operations of the datapath controls; hce_hs_chk on
// four hce_squeeze streams. The core/squeeze interface itself is checked from
// the core side. Latency and handshakes: none.

bind hce_core hce_core_chk u_hce_core_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_valid_i     (pad_core_cmd_valid_i),
    .cmd_ready_i     (pad_core_cmd_ready_o),
    .cmd_i           (pad_core_cmd_i),
    .word_valid_i    (pad_core_word_valid_i),
    .word_ready_i    (pad_core_word_ready_o),
    .word_i          (pad_core_word_i),
    .word_rdy_i      (core_pad_word_rdy_o),
    .word_room_i     (u_buf.lane_open),
    .word_store_i    (u_buf.word_fire),
    .sqz_valid_i     (core_sqz_valid_o),
    .sqz_ready_i     (core_sqz_ready_i),
    .sqz_more_i      (core_sqz_more_i),
    .sqz_w32_i       (core_sqz_w32_o),
    .sqz_keccak_i    (core_sqz_keccak_o),
    .sqz_err_i       (core_sqz_err_o),
    .sqz_rate_i      (core_sqz_rate_o),
    .sqz_state_i     (core_sqz_state_o),
    .mid_valid_i     (mid_core_valid_i),
    .mid_ready_i     (mid_core_ready_o),
    .mid_i           (mid_core_i),
    .blk_valid_i     (blk_core_valid_i),
    .blk_ready_i     (blk_core_ready_o),
    .blk_i           (blk_core_i),
    .ctx_valid_i     (ctx_core_valid_i),
    .ctx_ready_i     (ctx_core_ready_o),
    .ctx_word_i      (ctx_core_word_i),
    .abort_i         (abort_i),
    .zeroize_i       (zeroize_i),
    .idle_i          (idle_o),
    .ras_inj_valid_i (ras_inj_valid_i),
    .par_inj_i       (ras_core_par_inj_i),
    .ras_parity_err_i(ras_parity_err_o),
    .cur_load_i      (cmd_to_cur),
    .promote_i       (promote),
    .ovl_sha_i       (ovl_sha),
    .ovl_kec_i       (ovl_kec),
    .nxt_valid_i     (nxt_valid_q),
    .nxt_lanes_i     (nxt_q.lanes),
    .off_valid_i     (off_valid_q),
    .off_lanes_i     (u_join.off_lanes_q),
    .iv_pend_i       (iv_pend_q),
    .set_full_i      (u_pass.set_full_q),
    .off_set_i       (off_set_q),
    .set_fill_i      (set_fill_iv | set_fill_mid | set_fill_wr),
    .set_take_i      ((ovl_sha || jn) ? set_half : 2'b00),
    .join_i          (jn),
    .fin_lanes_i     (fin_lanes),
    .stall_i         (u_seq.sha_stall && (state_q == ST_SHA_RUN)),
    .run_keccak_i    (keccak_q),
    .run_w32_i       (w32_q),
    .run_lanes_i     (lane_act_q),
    .run_idle_i      (state_q == ST_IDLE),
    .kill_half_i     (kill_half),
    .iv_load_i       (ctl.iv_load),
    .iv_half_i       (iv_half),
    .chain_upd_i     (ctl.chain_upd),
    .par_hit_i       (par_hit0 | par_hit1),
    .zero_half_i     (zero_half_q),
    .buf_clear_i     (buf_clear),
    .chain_bad_i     (chain_bad),
    .zero_i          (zero_q),
    .bank_i          (bank),
    .chain_i         (chain),
    .pre_i           (u_dp.pre_q),
    .dpre_i          (u_dp.dpre_q)
);

// The bank lanes' AND-OR multiplexers (hce_core_dp) need their sources one-hot or zero:
// zeroization, a Keccak round, a SHA-2 start or round, a midstate or restore write.
bind hce_core hce_onehot_chk #(
    .N(5)
) u_bank_op_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i ({ctl.zero_bank, ctl.kec_round, ctl.sha_start, ctl.sha_round, ctl.state_wr})
);

bind hce_squeeze hce_hs_chk #(
    .Width($bits(hce_pkg::sqz_cmd_t))
) u_sqz_cmd_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni && (abort_i == '0)),  // an abort may withdraw a command offered then
    .valid_i(pad_sqz_cmd_valid_i),
    .ready_i(pad_sqz_cmd_ready_o),
    .data_i (pad_sqz_cmd_i)
);

bind hce_squeeze hce_hs_chk #(
    .Width($bits(hce_pkg::ebeat_t))
) u_sqz_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i (out_o)
);

bind hce_squeeze hce_hs_chk #(
    .Width($bits(hce_pkg::ebeat_t))
) u_sqz_fb_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sqz_pad_fb_valid_o),
    .ready_i(sqz_pad_fb_ready_i),
    .data_i (sqz_pad_fb_o)
);

bind hce_squeeze hce_hs_chk #(
    .Width($bits(hce_pkg::eng_sts_t))
) u_sqz_sts_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sts_valid_o),
    .ready_i(sts_ready_i),
    .data_i (sts_o)
);
