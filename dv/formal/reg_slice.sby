# hce_reg_slice: at most two words, no underflow, data order, out_valid and in_ready exact
# (hce_reg_slice_formal.sv). Proved by abc pdr.
[tasks]
w1
w8

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
w1: read_slang -G Width=1 --top hce_reg_slice_formal -f files.f
w8: read_slang -G Width=8 --top hce_reg_slice_formal -f files.f
prep -top hce_reg_slice_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_reg_slice.sv
hce_formal_init.sv
../../dv/assert/hce_order_chk.sv
hce_reg_slice_formal.sv

[file files.f]
hce_pkg.sv
hce_reg_slice.sv
hce_formal_init.sv
hce_order_chk.sv
hce_reg_slice_formal.sv
