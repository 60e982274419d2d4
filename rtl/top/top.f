# The whole block, hce_top, in dependency order: packages, common cells, units, top level.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/csr/hce_csr_pkg.sv
-f rtl/csr/csr.f
-f rtl/qmgr/qmgr.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
-f rtl/disp/disp.f
-f rtl/core/engine.f
-f rtl/keys/keys.f
-f rtl/ras/ras.f
-f rtl/ctx/ctx.f
rtl/top/hce_top.sv
