# Every bound checker of the block, for simulations of hce_top: the common cells' checkers,
# then each unit's checker and bind file, then the top-level port checker.
-f dv/assert/assert.f
dv/assert/hce_engine_port_chk.sv
dv/assert/hce_sqz_pack_chk.sv
dv/assert/hce_engine_bind.sv
dv/assert/hce_engine_int_chk.sv
dv/assert/hce_engine_int_bind.sv
dv/assert/hce_core_chk.sv
dv/assert/hce_core_bind.sv
dv/assert/hce_pad_chk.sv
dv/assert/hce_pad_wcnt_chk.sv
dv/assert/hce_pad_seq_chk.sv
dv/assert/hce_pad_bind.sv
dv/assert/hce_seq_chk.sv
dv/assert/hce_seq_stack_chk.sv
dv/assert/hce_seq_nfifo_chk.sv
dv/assert/hce_seq_bind.sv
dv/assert/hce_seq_own_chk.sv
dv/assert/hce_seq_pair_chk.sv
dv/assert/hce_seq_own_bind.sv
dv/assert/hce_rdma_chk.sv
dv/assert/hce_rdma_bind.sv
dv/assert/hce_wdma_chk.sv
dv/assert/hce_cpl_writer_chk.sv
dv/assert/hce_wdma_bind.sv
dv/assert/hce_qmgr_chk.sv
dv/assert/hce_qmgr_queue_chk.sv
dv/assert/hce_qmgr_bind.sv
dv/assert/hce_csr_chk.sv
dv/assert/hce_csr_coal_chk.sv
dv/assert/hce_csr_perf_chk.sv
dv/assert/hce_csr_bind.sv
dv/assert/hce_disp_retire_chk.sv
dv/assert/hce_disp_spill_chk.sv
dv/assert/hce_disp_spill_rst_chk.sv
dv/assert/hce_disp_chk.sv
dv/assert/hce_disp_win_chk.sv
dv/assert/hce_disp_bridge_chk.sv
dv/assert/hce_eng_bridge_rst_chk.sv
dv/assert/hce_disp_bind.sv
dv/assert/hce_keys_chk.sv
dv/assert/hce_keys_done_chk.sv
dv/assert/hce_keys_bind.sv
dv/assert/hce_ras_chk.sv
dv/assert/hce_ras_scrub_chk.sv
dv/assert/hce_ras_cdc_chk.sv
dv/assert/hce_ras_bind.sv
dv/assert/hce_qmgr_once_chk.sv
dv/assert/hce_ctx_chk.sv
dv/assert/hce_ctx_eng_chk.sv
dv/assert/hce_ctx_bind.sv
dv/assert/hce_disp_slots_chk.sv
dv/assert/hce_disp_slots_bind.sv
dv/assert/hce_top_port_chk.sv
dv/assert/hce_top_bind.sv
