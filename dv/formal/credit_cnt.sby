# hce_credit_cnt: count against the contract's model (reset value, take, give, both,
# saturation), within 0 .. MaxCredits, avail (hce_credit_cnt_formal.sv). Proved by abc pdr.
[tasks]
m2
m5
m32

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
m2: read_slang -G MaxCredits=2 --top hce_credit_cnt_formal -f files.f
m5: read_slang -G MaxCredits=5 --top hce_credit_cnt_formal -f files.f
m32: read_slang -G MaxCredits=32 --top hce_credit_cnt_formal -f files.f
prep -top hce_credit_cnt_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_credit_cnt.sv
hce_formal_init.sv
hce_credit_cnt_formal.sv

[file files.f]
hce_pkg.sv
hce_credit_cnt.sv
hce_formal_init.sv
hce_credit_cnt_formal.sv
