# Chain and tree sequencer (hce_seq) and its submodules; needs rtl/pkg/pkg.f and
# rtl/core/core.f (hce_core_pkg) first.
rtl/seq/hce_seq_pkg.sv
rtl/seq/hce_seq_patch.sv
rtl/seq/hce_seq_img.sv
rtl/seq/hce_seq_val.sv
rtl/seq/hce_seq_leaf.sv
rtl/seq/hce_seq_stack.sv
rtl/seq/hce_seq_nfifo.sv
rtl/seq/hce_seq_xmsg.sv
rtl/seq/hce_seq_ctl.sv
rtl/seq/hce_seq_hold.sv
rtl/seq/hce_seq_pair.sv
rtl/seq/hce_seq.sv
