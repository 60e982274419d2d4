# hce_arb_wrr: grant one-hot, only to a requester, held without an ack, turns of the weight
# (0 counts as 1), every requester granted within the sum of the other requesters' turns
# (hce_arb_formal.sv, with the induction aids of hce_arb_wrr_aid.sv). Proved by k-induction
# (abc pdr does not decide it within the time-out). N 8 with 8-bit weights (Datacenter-RoT's
# queue arbiter) is not decided by bitwuzla, yices or boolector within 300 s either: it is
# proved at N 8 with 2-bit weights and at N 2 (Secure-boot's) with 8-bit weights.
[tasks]
n2_w8
n3_w2
n8_w2

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
n2_w8: read_slang -G N=2 -G Weighted=1 -G WeightW=8 --top hce_arb_formal -f files.f
n8_w2: read_slang -G N=8 -G Weighted=1 -G WeightW=2 --top hce_arb_formal -f files.f
n3_w2: read_slang -G N=3 -G Weighted=1 -G WeightW=2 --top hce_arb_formal -f files.f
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
