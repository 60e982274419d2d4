// Binds the dispatcher checkers: hce_disp_retire_chk to every retire path (one per core).
//
// Function: attaches the write-port byte count and completion checks to each hce_disp_retire
// instance. Latency and handshakes: none.

bind hce_disp_retire hce_disp_retire_chk u_hce_disp_retire_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_cmd_valid_i (wr_cmd_valid_o),
    .wr_cmd_ready_i (wr_cmd_ready_i),
    .wr_cmd_i       (wr_cmd_o),
    .wr_src_valid_i (wr_src_valid_o),
    .wr_src_ready_i (wr_src_ready_i),
    .wr_src_data_i  (wr_src_data_o),
    .wr_src_keep_i  (wr_src_keep_o),
    .wr_src_last_i  (wr_src_last_o),
    .cpl_valid_i    (cpl_valid_o),
    .cpl_ready_i    (cpl_ready_i),
    .cpl_status_i   (cpl_status_o),
    .cpl_out_bytes_i(cpl_out_bytes_o)
);
