// Binds the sequencer's ownership and pass pairing checkers to every hce_seq instance.
//
// Function: attaches hce_seq_own_chk to the ownership and open-stream logic of hce_seq and
// hce_seq_pair_chk to the core's command and block ports as the pass pairing drives them (a
// file of its own, so that the node stack's bench, which has no hce_seq, need not compile it).
// Latency and handshakes: none.

`default_nettype none

bind hce_seq hce_seq_own_chk #(
    .OpenW(OpenW)
) u_hce_seq_own_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .open_q         (open_q),
    .pad_job_valid_o(pad_job_valid_o),
    .pad_job_ready_i(pad_job_ready_i),
    .hdr_lane       (hdr_lane),
    .pad_dat_valid_o(pad_dat_valid_o),
    .pad_dat_ready_i(pad_dat_ready_i),
    .pad_last       (pad_last),
    .own_seq_q      (own_seq_q),
    .pad_idle_i     (pad_idle_i),
    .core_idle_i    (core_idle_i),
    .sqz_idle_i     (sqz_idle_i),
    .ctl_idle       (&ctl_idle)
);

bind hce_seq hce_seq_pair_chk u_hce_seq_pair_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .own_seq_q       (own_seq_q),
    .whole_run       (whole_run),
    .core_cmd_valid_o(core_cmd_valid_o),
    .core_cmd_ready_i(core_cmd_ready_i),
    .core_cmd_o      (core_cmd_o),
    .core_blk_valid_o(core_blk_valid_o),
    .core_blk_ready_i(core_blk_ready_i),
    .core_blk_o      (core_blk_o),
    .ctl_abort       (ctl_abort)
);

`default_nettype wire
