dv/assert/hce_hs_chk.sv
dv/assert/hce_fifo_chk.sv
dv/assert/hce_order_chk.sv
dv/assert/hce_credit_chk.sv
dv/assert/hce_onehot_chk.sv
dv/assert/hce_arb_chk.sv
dv/assert/hce_common_bind.sv
dv/assert/hce_cdc_hold_chk.sv
dv/assert/hce_cdc_hold_bind.sv
