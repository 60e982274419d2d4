# Framing unit (hce_pad). Needs rtl/pkg/hce_pkg.sv and rtl/common/common.f before it.
rtl/pad/hce_pad_pkg.sv
rtl/pad/hce_pad_pack.sv
rtl/pad/hce_pad_frame.sv
rtl/pad/hce_pad_lane.sv
rtl/pad/hce_pad_dec.sv
rtl/pad/hce_pad_key.sv
rtl/pad/hce_pad_sqz_cmd.sv
rtl/pad/hce_pad_core_cmd.sv
rtl/pad/hce_pad_seq.sv
rtl/pad/hce_pad_sess_cnt.sv
rtl/pad/hce_pad_sess.sv
rtl/pad/hce_pad.sv
