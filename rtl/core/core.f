# Unified hash core (hce_core) and its submodules; needs rtl/pkg/pkg.f first.
rtl/core/hce_core_pkg.sv
rtl/core/hce_core_const_pkg.sv
rtl/core/hce_add_prefix.sv
rtl/core/hce_csa.sv
rtl/core/hce_sha2_round.sv
rtl/core/hce_sha2_sched.sv
rtl/core/hce_keccak_round.sv
rtl/core/hce_core_bank.sv
rtl/core/hce_core_chain.sv
rtl/core/hce_core_set.sv
rtl/core/hce_core_par_inj.sv
rtl/core/hce_core_par_chk.sv
rtl/core/hce_core_buf.sv
rtl/core/hce_core_dp.sv
rtl/core/hce_core_const.sv
rtl/core/hce_core_pass.sv
rtl/core/hce_core_seq.sv
rtl/core/hce_core_join.sv
rtl/core/hce_core.sv
