# Slow-corner static timing of the synthesized hce_core netlist (OpenSTA in openroad).
# Run by syn/core/run.sh after the flow's synthesis step.
foreach lib [glob $::env(OBJECTS_DIR)/lib/*.lib] {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_synth.v
link_design hce_core
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
report_wns
report_tns
report_design_area
