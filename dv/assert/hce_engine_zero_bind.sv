// Binds the core zeroization checker to every hce_engine instance.
//
// Function: attaches hce_engine_zero_chk to the engine's cut-job and core zeroization signals
// and to the sequencer's command and midstate ports before the engine's hold (bound by name).
// Latency and handshakes: none.

bind hce_engine hce_engine_zero_chk u_hce_engine_zero_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .zero_cut_i (core_zero_cut),
    .core_zero_i(core_zero),
    .cmd_valid_i(seq_core_cmd_valid),
    .cmd_fire_i (core_cmd_valid && core_cmd_ready),
    .mid_valid_i(seq_core_mid_valid),
    .mid_fire_i (core_mid_valid && core_mid_ready)
);
