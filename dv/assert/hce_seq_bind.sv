// Binds the chain sequencer's step-control checker to every hce_seq_ctl instance.
//
// Function: attaches hce_seq_chk to the hce_seq_ctl ports. Latency and handshakes: none.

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
    .abort_i    (abort_i)
);
