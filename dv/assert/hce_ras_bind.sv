// Binds the RAS unit checker to every instance of hce_ras.
//
// Function: connects hce_ras_chk to the log arbiter, the log level, the counters, the cause
// register, the error interrupt pulse and the injection registers' armed levels and done
// inputs. Latency and handshakes: none.

`default_nettype none

bind hce_ras hce_ras_chk #(
    .NumEv  (NumEv),
    .NumCnt (NumCnt),
    .NumRams(NumRams)
) u_hce_ras_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .log_write_i (arb_gnt_valid),
    .log_level_i (log_level),
    .arb_gnt_i   (arb_gnt),
    .fifo_valid_i(fifo_valid),
    .cnt_i       (cnt_q),
    .cnt_clear_i (cnt_clear_q),
    .cause_i     (cause_q),
    .cause_set_i (cause_set),
    .cause_en_i  (cause_en_q),
    .irq_i       (irq_q),
    .inj_armed_i (inj_armed),
    .inj_done_i  (inj_done)
);



// The engine-side crossings: each core's parity crossing and the crossings of the key store,
// the context store and the node stacks, with their drop counters (u_drop).
bind hce_ras_cdc hce_ras_cdc_chk #(
    .IsRam(1'b0)
) u_hce_ras_cdc_chk (
    .aclk_i        (aclk_i),
    .arst_ni       (arst_ni),
    .a_ev_valid_i  (a_ev_valid_o),
    .a_ev_i        (a_ev_o),
    .eclk_i        (eclk_i),
    .erst_ni       (erst_ni),
    .e_armed_i     (e_inj_o.armed),
    .e_cmd_i       (32'(e_cmd_q)),
    .e_inj_wr_i    (1'b0),
    .e_inj_rd_i    (1'b0),
    .e_inj_done_i  (e_done_i),
    .e_inj_many_i  (1'b0),
    .a_e_up_i      (a_e_up),
    .a_drops_i     (a_drops_o),
    .e_drop_i      (e_drop || e_lost_i),
    .e_cnt_i       (u_drop.e_bin_q),
    .e_gray_i      (u_drop.e_gray_q),
    .a_log_corr_i  (1'b1),
    .e_log_corr_i  (1'b1),
    .e_rep_lost_i  (1'b0),
    .e_rep_uncorr_i(1'b0)
);

bind hce_ras_ram_cdc hce_ras_cdc_chk #(
    .IsRam  (1'b1),
    .Src    (Src),
    .NumDrop(NumPorts)
) u_hce_ras_cdc_chk (
    .aclk_i        (aclk_i),
    .arst_ni       (arst_ni),
    .a_ev_valid_i  (a_ev_valid_o),
    .a_ev_i        (a_ev_o),
    .eclk_i        (eclk_i),
    .erst_ni       (erst_ni),
    .e_armed_i     (e_pend_q),
    .e_cmd_i       (32'({e_on_read_q, e_mask_q[23:0]})),
    .e_inj_wr_i    (e_inj_wr_o != '0),
    .e_inj_rd_i    (e_inj_rd_o != '0),
    .e_inj_done_i  (e_inj_done_i != '0),
    .e_inj_many_i  (!$onehot0(e_inj_done_i)),
    .a_e_up_i      (a_e_up),
    .a_drops_i     (a_drops_o),
    .e_drop_i      (e_drop),
    .e_cnt_i       (u_drop.e_bin_q),
    .e_gray_i      (u_drop.e_gray_q),
    .a_log_corr_i  (a_log_corr_i),
    .e_log_corr_i  (e_log_corr),
    .e_rep_lost_i  (e_lost),
    .e_rep_uncorr_i(e_err_uncorr_i)
);

`default_nettype wire

// The scrub sequencer checker, on every hce_ras_scrub (the prefetch buffer's, in the queue
// manager).
`default_nettype none

bind hce_ras_scrub hce_ras_scrub_chk #(
    .Depth(Depth),
    .AddrW(AddrW)
) u_hce_ras_scrub_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .enable_i  (enable_i),
    .interval_i(interval_i),
    .elig_i    (elig_i),
    .req_o     (req_o),
    .addr_o    (addr_o),
    .gnt_i     (gnt_i)
);

`default_nettype wire
