// Binds the dispatcher checkers: hce_disp_retire_chk to every retire path (one per core),
// hce_disp_chk to the dispatcher, hce_disp_win_chk to its window, hce_disp_bridge_chk to
// every engine bridge, and hce_disp_spill_chk and hce_disp_spill_rst_chk (transfers of one
// job never reach another across an eclk reset) to every core's spill and refill paths.
//
// Function: attaches the write-port byte count and completion checks to each hce_disp_retire
// instance, the engine header, lane, read command, exactly-once and input stage checks to
// hce_disp, and the handshake, lane and abort checks to each hce_eng_bridge. Latency and
// handshakes: none.

bind hce_disp_spill hce_disp_spill_chk #(
    .DataWidth(DataWidth)
) u_hce_disp_spill_chk (
    .aclk_i          (aclk_i),
    .arst_ni         (arst_ni),
    .a_spill_valid_o (a_spill_valid_o),
    .a_spill_ready_i (a_spill_ready_i),
    .a_spill_addr_o  (a_spill_addr_o),
    .a_spill_o       (a_spill_o),
    .a_rd_cmd_valid_o(a_rd_cmd_valid_o),
    .a_rd_cmd_ready_i(a_rd_cmd_ready_i),
    .a_rd_cmd_o      (a_rd_cmd_o),
    .a_rd_valid_i    (a_rd_valid_i),
    .a_rd_ready_o    (a_rd_ready_o),
    .a_rd_last_i     (a_rd_last_i),
    .out_q           (out_q)
);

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

bind hce_disp hce_disp_chk #(
    .NumCores(NumCores),
    .MaxJobs (MaxJobs),
    .LaneJobs(LaneJobs),
    .InStages(InStages)
) u_hce_disp_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_valid_i    (job_valid_i),
    .job_ready_i    (job_ready_o),
    .job_i          (job_i),
    .stg_valid_i    (stg_valid),
    .stg_ready_i    (stg_ready),
    .stg_job_i      (stg_job),
    .eng_job_valid_i(eng_job_valid_o),
    .eng_job_ready_i(eng_job_ready_i),
    .eng_job_i      (eng_job_o),
    .eng_out_valid_i(eng_out_valid_i),
    .eng_out_ready_i(eng_out_ready_o),
    .eng_out_i      (eng_out_i),
    .eng_sts_valid_i(eng_sts_valid_i),
    .eng_sts_ready_i(eng_sts_ready_o),
    .eng_sts_i      (eng_sts_i),
    .eng_abort_i    (eng_abort_o),
    .eng_qabort_i   (eng_qabort_o),
    .rd_cmd_valid_i (rd_cmd_valid_o),
    .rd_cmd_ready_i (rd_cmd_ready_i),
    .rd_cmd_i       (rd_cmd_o),
    .cpl_valid_i    (cpl_valid_o),
    .cpl_ready_i    (cpl_ready_i),
    .cpl_id_i       (cpl_id_o),
    .cpl_status_i   (cpl_status_o),
    .lone_timeout_i (lone_timeout)
);

// The window's lane fill: an empty lane beside a busy one, or any empty lane after the lone
// wait, takes an eligible job that may go.
bind hce_disp_win hce_disp_win_chk #(
    .NumCores           (NumCores),
    .MaxJobs            (MaxJobs),
    .PairWaitFetchCycles(PairWaitFetchCycles),
    .LaneJobs           (LaneJobs),
    .Depth              (Depth)
) u_hce_disp_win_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .win_valid_i   (win_valid_q),
    .win_job_i     (win_q),
    .occ_i         (occ_q),
    .hold_i        (spill_hold),
    .iss_valid_i   (iss_valid_q),
    .pick_iss_i    (pick_iss),
    .pick_kind_i   (pick_kind),
    .pick_job_i    (cand[sel_idx]),
    .first_picked_i(first_picked),
    .has_pair_i    (has_pair)
);

bind hce_eng_bridge hce_disp_bridge_chk u_hce_disp_bridge_chk (
    .aclk_i          (aclk_i),
    .arst_ni         (arst_ni),
    .a_job_valid_i   (a_job_valid_i),
    .a_job_ready_i   (a_job_ready_o),
    .a_job_i         (a_job_i),
    .a_rderr_valid_i (a_rderr_valid_o),
    .a_rderr_ready_i (a_rderr_ready_i),
    .a_rderr_status_i(a_rderr_status_o),
    .a_out_valid_i   (a_out_valid_o),
    .a_out_ready_i   (a_out_ready_i),
    .a_out_beat_i    (a_out_beat_o),
    .a_sts_valid_i   (a_sts_valid_o),
    .a_sts_ready_i   (a_sts_ready_i),
    .a_sts_i         (a_sts_o),
    .a_abort_i       (a_abort_i),
    .a_qabort_i      (a_qabort_i),
    .eclk_i          (eclk_i),
    .erst_ni         (erst_ni),
    .e_job_valid_i   (e_job_valid_o),
    .e_job_ready_i   (e_job_ready_i),
    .e_job_i         (e_job_o),
    .e_dat_valid_i   (e_dat_valid_o),
    .e_dat_ready_i   (e_dat_ready_i),
    .e_dat_i         (e_dat_o),
    .e_out_valid_i   (e_out_valid_i),
    .e_out_ready_i   (e_out_ready_o),
    .e_out_i         (e_out_i),
    .e_sts_valid_i   (e_sts_valid_i),
    .e_sts_ready_i   (e_sts_ready_o),
    .e_sts_i         (e_sts_i),
    .e_abort_i       (e_abort_o),
    .e_qabort_i      (e_qabort_o)
);

// The engine bridge's recovery from an engine reset alone.
bind hce_eng_bridge_rst hce_eng_bridge_rst_chk #(
    .IdDepth(IdDepth),
    .CntW   (CntW)
) u_hce_eng_bridge_rst_chk (
    .clk_i        (aclk_i),
    .rst_ni       (arst_ni),
    .hold_i       (a_hold),
    .lost_i       (a_lost),
    .jfifo_valid_i(a_jfifo_valid_o),
    .jfifo_ready_i(a_jfifo_ready_i),
    .dfifo_valid_i(a_dfifo_valid_o),
    .dfifo_ready_i(a_dfifo_ready_i),
    .rfifo_valid_i(a_rfifo_valid_i),
    .rfifo_ready_i(a_rfifo_ready_o),
    .nosts_i      (nosts_q),
    .fab_i        (fab_q),
    .swallow_i    (swallow_q),
    .drop_i       (drop_q),
    .fab_take_i   (fab_take),
    .id_valid_i   (id_valid),
    .beat_drop_i  (beat_drop),
    .busy_i       (a_busy_o)
);

bind hce_disp_spill hce_disp_spill_rst_chk u_hce_disp_spill_rst_chk (
    .aclk_i         (aclk_i),
    .arst_ni        (arst_ni),
    .hold_i         (a_hold),
    .lost_i         (a_lost),
    .job_tree_i     (a_job_fire_i && (a_job_i.opcode == hce_pkg::OP_TREE)),
    .job_id_i       (a_job_i.id),
    .node_start_i   (a_node_start),
    .sfifo_take_i   (a_sfifo_valid && a_sfifo_ready),
    .fill_i         (fill_q),
    .done_take_i    (a_done_take),
    .done_fwd_i     (a_dfifo_valid && a_dfifo_ready),
    .req_take_i     (a_cmd_in_valid),
    .rd_take_i      (a_rd_valid_i && a_rd_ready_o),
    .rd_last_i      (a_rd_last_i),
    .word_push_i    (a_wfifo_valid),
    .busy_i         (a_busy_o),
    .eclk_i         (eclk_i),
    .erst_ni        (erst_ni),
    .e_spill_valid_i(e_spill_valid_i),
    .e_spill_ready_i(e_spill_ready_o),
    .e_spill_last_i (e_spill_i.last),
    .e_done_valid_i (e_spill_done_valid_o),
    .e_req_valid_i  (e_rf_req_valid_i),
    .e_req_ready_i  (e_rf_req_ready_o),
    .e_dat_valid_i  (e_rf_dat_valid_o),
    .e_dat_ready_i  (e_rf_dat_ready_i),
    .e_dat_last_i   (e_rf_dat_o.last)
);
