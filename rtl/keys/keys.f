# Key store (after rtl/pkg/pkg.f and rtl/common/common.f).
rtl/keys/hce_keys_intake.sv
rtl/keys/hce_keys_op.sv
rtl/keys/hce_keys_use.sv
rtl/keys/hce_keys.sv
