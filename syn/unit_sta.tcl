# Slow-corner static timing of one unit's synthesized netlist (OpenSTA, sta), run by
# syn/disp/run.sh after the flow's synthesis step. DESIGN_NAME: the unit's
# module; LIB_FILES: the platform's slow-corner (SS) NLDM libraries and any RAM macros';
# RESULTS_DIR: the flow's results folder.
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
# Register to register (the port delays of the SDC do not enter): the unit's own paths.
puts "REG2REG"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 3 -digits 1
report_wns
report_tns
