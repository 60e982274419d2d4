// Binds the chain sequencer's checkers to every instance.
//
// Function: attaches hce_seq_chk to the hce_seq_ctl ports, hce_seq_stack_chk to the node
// stack's ports and RAM operations and hce_seq_nfifo_chk to the node FIFO's ports and counts.
// Latency and handshakes: none.

bind hce_seq_ctl hce_seq_chk u_hce_seq_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_valid_i(job_valid_i),
    .job_ready_o(job_ready_o),
    .job_i      (job_i),
    .cmd_valid_o(cmd_valid_o),
    .cmd_ready_i(cmd_ready_i),
    .cmd_o      (cmd_o),
    .blk_valid_o(blk_valid_o),
    .blk_ready_i(blk_ready_i),
    .blk_o      (blk_o),
    .mid_valid_o(mid_valid_o),
    .mid_ready_i(mid_ready_i),
    .mid_o      (mid_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_o      (out_o),
    .sts_valid_o(sts_valid_o),
    .sts_ready_i(sts_ready_i),
    .sts_o      (sts_o),
    .img_wr_o   (img_wr_o),
    .img_fin_o  (img_fin_o),
    .img_patch_o(img_patch_o),
    .val_shift_o(val_shift_o),
    .val_cap_o  (val_cap_o),
    .abort_i    (abort_i),
    .part_i     (leaves_a),
    .lane1_i    (Lane1)
);

bind hce_seq_stack hce_seq_stack_chk u_hce_seq_stack_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .push_i               (push_i),
    .pop_i                (pop_i),
    .busy_o               (busy_o),
    .push_go_i            (push_go),
    .pop_go_i             (pop_go),
    .words_i              (words_i),
    .sp_i                 (sp_q),
    .deep_i               (deep),
    .dep_i                (dep_q),
    .spill_valid_o        (spill_valid_o),
    .spill_ready_i        (spill_ready_i),
    .spill_o              (spill_o),
    .spill_start_i        (spill_start),
    .spill_done_valid_i   (spill_done_valid_i),
    .infl_i               (infl_q),
    .rf_req_valid_o       (rf_req_valid_o),
    .rf_req_ready_i       (rf_req_ready_i),
    .rf_req_o             (rf_req_o),
    .rf_dat_valid_i       (rf_dat_valid_i),
    .rf_dat_ready_o       (rf_dat_ready_o),
    .rf_dat_i             (rf_dat_i),
    .pend_i               (pend_q),
    .unreq_i              (unreq_q),
    .op_wr_i              (op_wr),
    .op_rd_i              (op_rd),
    .scr_rd_i             (scr_rd),
    .scr_wb_i             (scr_wb),
    .scr_dec_i            (scr_dec),
    .rd_valid_i           (rd_valid),
    .rd_corr_i            (rd_corr),
    .ras_stk_inj_wr_i     (ras_stk_inj_wr_i),
    .ras_stk_inj_rd_i     (ras_stk_inj_rd_i),
    .stk_ras_inj_done_o   (stk_ras_inj_done_o),
    .stk_ras_inj_wr_acc_o (stk_ras_inj_wr_acc_o),
    .stk_ras_inj_rd_acc_o (stk_ras_inj_rd_acc_o),
    .ras_stk_scrub_valid_i(ras_stk_scrub_valid_i),
    .ras_stk_scrub_ready_o(ras_stk_scrub_ready_o),
    .ras_stk_scrub_addr_i (ras_stk_scrub_addr_i),
    .stk_ras_err_valid_o  (stk_ras_err_valid_o),
    .stk_ras_err_o        (stk_ras_err_o)
);

bind hce_seq_nfifo hce_seq_nfifo_chk #(
    .Words(Words)
) u_hce_seq_nfifo_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .words_i  (words_i),
    .push_i   (push_i),
    .pop_i    (pop_i),
    .pop_two_i(pop_two_i),
    .room_o   (room_o),
    .ncnt_i   (ncnt_q),
    .wcnt_i   (wcnt_q)
);
