# RAS unit (aclk): injection registers, error log, counters, scrub sequencer, top of the unit,
# engine-side crossing.
rtl/ras/hce_ras_inj.sv
rtl/ras/hce_ras_log.sv
rtl/ras/hce_ras_cnt.sv
rtl/ras/hce_ras_scrub.sv
rtl/ras/hce_ras_escrub.sv
rtl/ras/hce_ras_to_pick.sv
rtl/ras/hce_ras_cdc_ev.sv
rtl/ras/hce_ras_cmd_cdc.sv
rtl/ras/hce_ras_drop_cdc.sv
rtl/ras/hce_ras_cdc.sv
rtl/ras/hce_ras_ram_cdc.sv
rtl/ras/hce_ras.sv
