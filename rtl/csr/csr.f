# CSR block (hce_csr). Needs rtl/pkg/hce_pkg.sv first.
rtl/csr/hce_csr_pkg.sv
rtl/csr/hce_csr_map_pkg.sv
rtl/csr/hce_csr_rule.sv
rtl/csr/hce_csr_axil.sv
rtl/csr/hce_csr_wdec.sv
rtl/csr/hce_csr_glb.sv
rtl/csr/hce_csr_queue.sv
rtl/csr/hce_csr_rdata.sv
rtl/csr/hce_csr_key.sv
rtl/csr/hce_csr_err.sv
rtl/csr/hce_csr_coal.sv
rtl/csr/hce_csr_qerr.sv
rtl/csr/hce_csr_perf_cnt.sv
rtl/csr/hce_csr_perf.sv
rtl/csr/hce_csr.sv
