# hce_arb_prio: every grant bit as the contract gives it, one-hot, valid and index
# (hce_arb_prio_formal.sv). Combinational: proved for every input by abc pdr.
[tasks]
n2
n5
n16

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
n2: read_slang -G N=2 --top hce_arb_prio_formal -f files.f
n5: read_slang -G N=5 --top hce_arb_prio_formal -f files.f
n16: read_slang -G N=16 --top hce_arb_prio_formal -f files.f
prep -top hce_arb_prio_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_arb_prio.sv
hce_arb_prio_formal.sv

[file files.f]
hce_pkg.sv
hce_arb_prio.sv
hce_arb_prio_formal.sv
