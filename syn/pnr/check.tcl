# Sign-off reading of one routed unit for `make pnr` (OpenROAD, run by syn/pnr/run.sh through
# the flow's `run` target, which sets the flow's environment). Loads the flow's final database,
# constraints and extracted parasitics (6_final.odb, 6_final.sdc, 6_final.spef) and prints
#   PNR <unit> <corner> setup WNS <ps> TNS <ps> paths <n>   (max: setup and recovery checks)
#   PNR <unit> <corner> hold WNS <ps> TNS <ps> paths <n>    (min: hold and removal checks)
#   PNR <unit> nets <signal nets> unrouted <signal nets of two or more pins without a wire>
# for each corner of CORNERS (WC slow, BC fast), with the propagated clock tree.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "check.tcl: no extracted parasitics ($spef)"
}
read_spef $spef
set_propagated_clock [all_clocks]
set unit $::env(DESIGN_NICKNAME)

proc fmt {v} {
  if {$v eq ""} {
    return "none"
  }
  return [format "%.1f" $v]
}

foreach corner $::env(CORNERS) {
  foreach {what delay} {setup max hold min} {
    set worst [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                 -endpoint_path_count 1 -sort_by_slack -slack_max 1e9]
    set wns ""
    if {[llength $worst] > 0} {
      set wns [get_property [lindex $worst 0] slack]
    }
    set tns 0.0
    set failing [find_timing_paths -corner $corner -path_delay $delay \
                   -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    foreach path $failing {
      set tns [expr {$tns + [get_property $path slack]}]
    }
    puts "PNR $unit $corner $what WNS [fmt $wns] TNS [fmt $tns] paths [llength $failing]"
  }
}

# Every signal net that joins two or more pins has a routed wire.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "PNR $unit nets $nets unrouted $unrouted"

foreach corner $::env(CORNERS) {
  puts "==== worst setup and hold paths, $corner"
  report_checks -corner $corner -path_delay max -digits 1
  report_checks -corner $corner -path_delay min -digits 1
}
