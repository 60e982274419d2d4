# Elaboration check of the whole design, run by `make elab` after read_slang.
# Fails on a latch (other than the clock-gate cell's, which is intended), a combinational
# loop, an undriven net or a multiply driven net.
hierarchy -check
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u hce_clk_gate/* %d
flatten
opt_clean
check -assert
