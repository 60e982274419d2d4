# Dispatcher and engine bridge
rtl/disp/hce_disp_pkg.sv
rtl/disp/hce_desc_check.sv
rtl/disp/hce_disp_seq_check.sv
rtl/disp/hce_disp_retire.sv
rtl/disp/hce_disp_slots.sv
rtl/disp/hce_disp_win.sv
rtl/disp/hce_disp.sv
rtl/disp/hce_beat_dsize.sv
rtl/disp/hce_eng_bridge_rst.sv
rtl/disp/hce_eng_bridge.sv
rtl/disp/hce_disp_spill.sv
