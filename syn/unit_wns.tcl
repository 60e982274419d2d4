# Slow-corner static timing of one synthesized unit (OpenSTA, sta), run by syn/bus/run.sh and
# syn/eng/run.sh after the flow's synthesis step. LIB_FILES: the platform's slow-corner (SS)
# libraries and any RAM macros'; RESULTS_DIR: the flow's results folder; HCE_UNIT and HCE_TAG:
# the module and the report lines' name; HCE_PREFIX: the report lines' first word (BUS or
# ENG). Prints <prefix> <tag> setup, hold and reg2reg WNS and flops / macros lines, then the
# worst paths.
set unit $::env(HCE_UNIT)
set tag $::env(HCE_TAG)
set prefix $::env(HCE_PREFIX)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $unit
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

proc worst {delay args} {
  set paths [find_timing_paths -path_delay $delay -sort_by_slack -group_path_count 1 \
               -endpoint_path_count 1 -slack_max 1e9 {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

puts "$prefix $tag setup WNS [worst max]"
puts "$prefix $tag hold WNS [worst min]"
# Register to register (the port delays of the SDC do not enter): the unit's own paths.
puts "$prefix $tag reg2reg WNS [worst max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins]]"
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
puts "$prefix $tag flops [llength [all_registers -cells -edge_triggered]] macros [llength $macros]"
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
