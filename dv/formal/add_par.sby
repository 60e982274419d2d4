# hce_add_par_formal: every predicted adder-sum half parity (operand term XOR carry term) of
# hce_add_prefix, hce_sha2_round, hce_sha2_sched and hce_core_chain equals the parity of that
# half of the sum for any operands, in 64-bit and split modes, and the adder's sum is a + b
# (task adders: combinational properties, so one cycle of bounded model checking decides them
# for every input value); the chaining registers' stored parity agrees with their data from a
# zeroization on, and an injected flip makes its word half disagree (task chain: k-induction).
[tasks]
adders
chain

[options]
adders: mode bmc
adders: depth 2
chain: mode prove
chain: depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
adders: read_slang -G CheckChain=0 -D FORMAL --top hce_add_par_formal -f files.f
chain: read_slang -G CheckChain=1 -D FORMAL --top hce_add_par_formal -f files.f
prep -top hce_add_par_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/core/hce_core_pkg.sv
../../rtl/core/hce_add_prefix.sv
../../rtl/core/hce_csa.sv
../../rtl/core/hce_sha2_round.sv
../../rtl/core/hce_sha2_sched.sv
../../rtl/core/hce_core_chain.sv
hce_formal_init.sv
hce_add_par_formal.sv

[file files.f]
hce_pkg.sv
hce_core_pkg.sv
hce_add_prefix.sv
hce_csa.sv
hce_sha2_round.sv
hce_sha2_sched.sv
hce_core_chain.sv
hce_formal_init.sv
hce_add_par_formal.sv
