# Row c05 of the mutant table: the error log with its head record reset to all ones is
# equivalent to the error log (hce_ras_log_miter.sv). The mutants script writes the mutant
# module (build/mutant/hce_ras_log_mutant.sv) and runs this job: `make mutants MUTANTS=c05`.
# k-induction (smtbmc): the miter's state relation is inductive in one step.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top hce_ras_log_miter -f files.f
prep -top hce_ras_log_miter

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_secded_pkg.sv
../../rtl/common/hce_ram_1p_macro.sv
../../rtl/common/hce_ram_1p_tiles.sv
../../rtl/common/hce_ram_1p.sv
../../rtl/common/hce_ram_2p_macro.sv
../../rtl/common/hce_ram_2p_tiles.sv
../../rtl/common/hce_ram_2p.sv
../../rtl/common/hce_secded_enc.sv
../../rtl/common/hce_secded_dec.sv
../../rtl/common/hce_secded_ram.sv
../../rtl/ras/hce_ras_log.sv
../../build/mutant/hce_ras_log_mutant.sv
hce_ras_log_miter.sv

[file files.f]
hce_pkg.sv
hce_secded_pkg.sv
hce_ram_1p_macro.sv
hce_ram_1p_tiles.sv
hce_ram_1p.sv
hce_ram_2p_macro.sv
hce_ram_2p_tiles.sv
hce_ram_2p.sv
hce_secded_enc.sv
hce_secded_dec.sv
hce_secded_ram.sv
hce_ras_log.sv
hce_ras_log_mutant.sv
hce_ras_log_miter.sv
