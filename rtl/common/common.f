# Abacus-HCE common cells, in dependency order (hce_pkg comes from rtl/pkg/pkg.f).
rtl/common/hce_secded_pkg.sv
rtl/common/hce_sync_2ff.sv
rtl/common/hce_rst_seen_cdc.sv
rtl/common/hce_pulse_sync.sv
rtl/common/hce_cdc_hold.sv
rtl/common/hce_rst_sync.sv
rtl/common/hce_clk_gate.sv
rtl/common/hce_ram_1p_macro.sv
rtl/common/hce_ram_1p_tiles.sv
rtl/common/hce_ram_1p.sv
rtl/common/hce_ram_2p_macro.sv
rtl/common/hce_ram_2p_tiles.sv
rtl/common/hce_ram_2p.sv
rtl/common/hce_fifo_sync.sv
rtl/common/hce_fifo_async.sv
rtl/common/hce_secded_enc.sv
rtl/common/hce_secded_dec.sv
rtl/common/hce_secded_ram.sv
rtl/common/hce_arb_prio.sv
rtl/common/hce_arb_rr.sv
rtl/common/hce_arb_wrr.sv
rtl/common/hce_credit_cnt.sv
rtl/common/hce_reg_slice.sv
rtl/common/hce_inc_prefix.sv
