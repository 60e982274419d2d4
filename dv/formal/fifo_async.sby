# hce_fifo_async: each side's occupancy rules (the bound hce_fifo_chk of both sides) with two
# free clocks and free resets of either side (hce_fifo_async_formal.sv). Multiclock, abc pdr.
[tasks]
d4
d8

[options]
mode prove
multiclock on
timeout 300

[engines]
abc pdr

[script]
d4: read_slang -G Depth=4 -G OutReg=0 --top hce_fifo_async_formal -f files.f
d8: read_slang -G Depth=8 -G OutReg=0 --top hce_fifo_async_formal -f files.f
prep -top hce_fifo_async_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_sync_2ff.sv
../../rtl/common/hce_fifo_async.sv
../../dv/assert/hce_fifo_chk.sv
hce_fifo_async_formal.sv

[file files.f]
hce_pkg.sv
hce_sync_2ff.sv
hce_fifo_async.sv
hce_fifo_chk.sv
hce_fifo_async_formal.sv
