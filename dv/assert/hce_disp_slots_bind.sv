// Binds the slot table checker to the dispatcher's hce_disp_slots.
//
// Function: hce_disp_slots_chk on the slot table's held counts, holders and park registers
// (bound by name). Latency and handshakes: none.

bind hce_disp_slots hce_disp_slots_chk #(
    .NumCores (NumCores),
    .NumQueues(NumQueues),
    .NumCtx   (NumCtx),
    .MaxJobs  (MaxJobs)
) u_hce_disp_slots_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .disp_valid_i    (disp_valid_i),
    .disp_uses_i     (disp_uses_i),
    .disp_slot_i     (disp_slot_i),
    .disp_queue_i    (disp_queue_i),
    .disp_core_i     (disp_core_i),
    .pend_valid_i    (inc_valid_q),
    .pend_slot_i     (inc_slot_q),
    .ret_valid_i     (ret_valid_i),
    .tab_i           (tab_q),
    .park_valid_i    (park_valid_q),
    .park_set_i      (park_set_i),
    .park_queue_i    (park_queue_i),
    .park_clr_i      (park_clr_i),
    .park_clr_queue_i(park_clr_queue_i)
);
