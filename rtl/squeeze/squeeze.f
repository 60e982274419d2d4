# Squeeze and output unit; needs rtl/pkg/pkg.f, rtl/common/common.f and rtl/core/core.f.
rtl/squeeze/hce_squeeze_cap.sv
rtl/squeeze/hce_squeeze.sv
