// Binds the engine's internal checker to every hce_engine instance.
//
// Function: attaches hce_engine_int_chk to the engine's cut-job and core zeroization signals,
// the sequencer's command and midstate ports before the engine's hold, the sequencer's job and
// split flags, the engine's status and parity report ports and lane 1's report registers
// (bound by name). Latency and handshakes: none.

bind hce_engine hce_engine_int_chk u_hce_engine_int_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .zero_cut_i     (core_zero_cut),
    .core_zero_i    (core_zero),
    .cmd_valid_i    (seq_core_cmd_valid),
    .cmd_fire_i     (core_cmd_valid && core_cmd_ready),
    .mid_valid_i    (seq_core_mid_valid),
    .mid_fire_i     (core_mid_valid && core_mid_ready),
    .seq_job_i      (!seq_idle),
    .split_job_i    (seq_split_job),
    .sts_fire_i     (sts_valid_o && sts_ready_i),
    .sts_parity_i   (par_sts_parity),
    .par_err_valid_i(par_err_valid_o),
    .lane1_rep_i    (core_par_err_valid && core_par_err.lanes[1]),
    .lane1_pend_i   (par_pend_q[1].valid),
    .lane1_held_i   (par_held_q[1].valid)
);
