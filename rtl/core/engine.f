# The whole engine of one core: framing unit, unified hash core, squeeze unit.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/pad/pad.f
-f rtl/core/core.f
-f rtl/squeeze/squeeze.f
-f rtl/seq/seq.f
rtl/core/hce_engine.sv
