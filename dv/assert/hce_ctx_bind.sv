// Binds the context store checker to every hce_ctx and the valid/ready checker to each
// engine's request, response, restore-word and partial-word streams.
//
// Function: hce_ctx_chk on the port arbitration, RAM operations, injection, valid flags, held
// slots and restore word order of hce_ctx (bound by name); hce_hs_chk on four streams of every
// hce_ctx_eng. Latency and handshakes: none.

bind hce_ctx hce_ctx_chk #(
    .NumEng(NumEng),
    .NumCtx(NumCtx)
) u_hce_ctx_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hold_valid_i (eng_hold_valid),
    .hold_slot_i  (eng_hold_slot),
    .port_req_i   (eng_port_req),
    .port_gnt_i   (eng_port_gnt),
    .port_done_i  (eng_port_done),
    .port_free_i  (port_free),
    .busy_i       (busy_q),
    .owner_i      (owner_q),
    .eng_rd_i     (eng_port_rd),
    .eng_wr_i     (eng_port_wr),
    .zf_wr_i      (zf_wr),
    .scr_rd_i     (scr_rd),
    .scr_wb_i     (scr_wb),
    .inj_wr_i     (ctx_inj_wr),
    .flag_set_i   (eng_flag_set),
    .flag_clr_i   (eng_flag_clr),
    .flags_i      (flags_q),
    .state_valid_i(ctx_core_valid_o),
    .state_ready_i(ctx_core_ready_i),
    .state_word_i (ctx_core_word_o),
    .part_valid_i (ctx_pad_part_valid_o),
    .part_ready_i (ctx_pad_part_ready_i),
    .abort_i      (eng_ctx_abort_i)
);

bind hce_ctx_eng hce_hs_chk #(
    .Width($bits(hce_pkg::ctx_req_t))
) u_hce_ctx_req_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(req_valid_i),
    .ready_i(req_ready_o),
    .data_i (req_i)
);

bind hce_ctx_eng hce_hs_chk #(
    .Width($bits(hce_pkg::ctx_rsp_t))
) u_hce_ctx_rsp_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(rsp_valid_o),
    .ready_i(rsp_ready_i),
    .data_i (rsp_o)
);

// The restore-word stream follows the core's abort rule (unified core microarchitecture,
// "Abort and zeroization"): in an abort cycle the core takes no restore word and the pass they
// were for is gone, so a word offered then is dropped; the core's own checker exempts the
// abort cycle on these wires in the same way. The partial-word stream has no such exemption.
bind hce_ctx_eng hce_hs_chk #(
    .Width($bits(hce_core_pkg::core_state_word_t))
) u_hce_ctx_state_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni && !abort_i),
    .valid_i(state_valid_o),
    .ready_i(state_ready_i),
    .data_i (state_word_o)
);

bind hce_ctx_eng hce_hs_chk #(
    .Width($bits(hce_pkg::ebeat_t))
) u_hce_ctx_part_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(part_valid_o),
    .ready_i(part_ready_i),
    .data_i (part_o)
);

bind hce_ctx_eng hce_ctx_eng_chk #(
    .PauseCycles(PauseCycles)
) u_hce_ctx_eng_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_i    ((state_q == E_READ) && ((req_q.op == hce_pkg::CTX_OP_RESTORE) ||
                                        (req_q.op == hce_pkg::CTX_OP_PREFIX))),
    .progress_i(issue_rd || (inflight_q != '0)),
    .pause_i(state_q == E_PAUSE)
);
