# hce_fifo_sync: no overflow or underflow, level = pushes - pops, data order, full and empty
# exact (hce_fifo_sync_formal.sv). Proved by abc pdr, which needs no induction depth.
[tasks]
d2_ft1
d5_ft0
d8_ft0

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
d2_ft1: read_slang -G Depth=2 -G FallThrough=1 --top hce_fifo_sync_formal -f files.f
d5_ft0: read_slang -G Depth=5 -G FallThrough=0 --top hce_fifo_sync_formal -f files.f
d8_ft0: read_slang -G Depth=8 -G FallThrough=0 --top hce_fifo_sync_formal -f files.f
prep -top hce_fifo_sync_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_fifo_sync.sv
hce_formal_init.sv
../../dv/assert/hce_order_chk.sv
hce_fifo_sync_formal.sv

[file files.f]
hce_pkg.sv
hce_fifo_sync.sv
hce_formal_init.sv
hce_order_chk.sv
hce_fifo_sync_formal.sv
