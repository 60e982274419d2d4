# Row c10 of the mutant table: the read DMA taking R beats on RVALID alone is equivalent to the
# read DMA under the AXI4 rule that RVALID follows the read's address handshake
# (hce_rdma_miter.sv). The mutants script writes the mutant module
# (build/mutant/hce_rdma_mutant.sv) and runs this job: `make mutants MUTANTS=c10`.
# k-induction (smtbmc) of the miter's claim and its two helpers.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top hce_rdma_miter -f files.f
prep -top hce_rdma_miter

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_secded_pkg.sv
../../rtl/common/hce_sync_2ff.sv
../../rtl/common/hce_pulse_sync.sv
../../rtl/common/hce_cdc_hold.sv
../../rtl/common/hce_rst_sync.sv
../../rtl/common/hce_clk_gate.sv
../../rtl/common/hce_ram_1p_macro.sv
../../rtl/common/hce_ram_1p_tiles.sv
../../rtl/common/hce_ram_1p.sv
../../rtl/common/hce_ram_2p_macro.sv
../../rtl/common/hce_ram_2p_tiles.sv
../../rtl/common/hce_ram_2p.sv
../../rtl/common/hce_fifo_sync.sv
../../rtl/common/hce_fifo_async.sv
../../rtl/common/hce_secded_enc.sv
../../rtl/common/hce_secded_dec.sv
../../rtl/common/hce_secded_ram.sv
../../rtl/common/hce_arb_prio.sv
../../rtl/common/hce_arb_rr.sv
../../rtl/common/hce_arb_wrr.sv
../../rtl/common/hce_credit_cnt.sv
../../rtl/common/hce_reg_slice.sv
../../rtl/common/hce_inc_prefix.sv
../../rtl/ras/hce_ras_to_pick.sv
../../rtl/rdma/hce_rdma_split.sv
../../rtl/rdma/hce_rdma_timeout.sv
../../rtl/rdma/hce_rdma_slots.sv
../../rtl/rdma/hce_rdma_resv.sv
../../rtl/rdma/hce_rdma_jobs.sv
../../rtl/rdma/hce_rdma_drain.sv
../../rtl/rdma/hce_rdma_pack.sv
../../rtl/rdma/hce_rdma.sv
../../build/mutant/hce_rdma_mutant.sv
hce_rdma_miter.sv

[file files.f]
hce_pkg.sv
hce_secded_pkg.sv
hce_sync_2ff.sv
hce_pulse_sync.sv
hce_cdc_hold.sv
hce_rst_sync.sv
hce_clk_gate.sv
hce_ram_1p_macro.sv
hce_ram_1p_tiles.sv
hce_ram_1p.sv
hce_ram_2p_macro.sv
hce_ram_2p_tiles.sv
hce_ram_2p.sv
hce_fifo_sync.sv
hce_fifo_async.sv
hce_secded_enc.sv
hce_secded_dec.sv
hce_secded_ram.sv
hce_arb_prio.sv
hce_arb_rr.sv
hce_arb_wrr.sv
hce_credit_cnt.sv
hce_reg_slice.sv
hce_inc_prefix.sv
hce_ras_to_pick.sv
hce_rdma_split.sv
hce_rdma_timeout.sv
hce_rdma_slots.sv
hce_rdma_resv.sv
hce_rdma_jobs.sv
hce_rdma_drain.sv
hce_rdma_pack.sv
hce_rdma.sv
hce_rdma_mutant.sv
hce_rdma_miter.sv
