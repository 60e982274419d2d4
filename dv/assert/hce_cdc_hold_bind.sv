// Binds the word crossing checker to every hce_cdc_hold (to the module, so to every instance).
// Latency and handshakes: none.

`default_nettype none

bind hce_cdc_hold hce_cdc_hold_chk #(
    .Width(Width)
) u_cdc_hold_chk (
    .src_clk_i   (src_clk_i),
    .src_rst_ni  (src_rst_ni),
    .src_take_i  (src_take),
    .src_pend_i  (src_pend_q),
    .src_ack_i   (src_ack_o),
    .src_valid_i (src_valid_i),
    .src_ready_i (src_ready_o),
    .hold_valid_i(cdc_hold_q.valid),
    .hold_data_i (cdc_hold_q.data),
    .dst_clk_i   (dst_clk_i),
    .dst_rst_ni  (dst_rst_ni),
    .dst_valid_i (dst_valid_o),
    .dst_data_i  (dst_data_o)
);

`default_nettype wire
