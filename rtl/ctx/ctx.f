# Context store (hce_ctx); needs rtl/pkg/pkg.f, rtl/common/common.f and hce_core_pkg
# (rtl/core/core.f) first.
rtl/ctx/hce_ctx_sbuf.sv
rtl/ctx/hce_ctx_out.sv
rtl/ctx/hce_ctx_check.sv
rtl/ctx/hce_ctx_order.sv
rtl/ctx/hce_ctx_eng.sv
rtl/ctx/hce_ctx.sv
