# hce_arb_rr: grant one-hot, only to a requester, held without an ack, moved on after each
# ack, every requester granted within N acks (hce_arb_formal.sv). Proved by abc pdr.
[tasks]
n2
n5
n20

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n2: read_slang -G N=2 -G Weighted=0 --top hce_arb_formal -f files.f
n5: read_slang -G N=5 -G Weighted=0 --top hce_arb_formal -f files.f
n20: read_slang -G N=20 -G Weighted=0 --top hce_arb_formal -f files.f
prep -top hce_arb_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_arb_prio.sv
../../rtl/common/hce_arb_rr.sv
../../rtl/common/hce_arb_wrr.sv
hce_formal_init.sv
../../dv/assert/hce_arb_chk.sv
hce_arb_wrr_aid.sv
hce_arb_formal.sv

[file files.f]
hce_pkg.sv
hce_arb_prio.sv
hce_arb_rr.sv
hce_arb_wrr.sv
hce_formal_init.sv
hce_arb_chk.sv
hce_arb_wrr_aid.sv
hce_arb_formal.sv
