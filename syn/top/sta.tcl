# Slow-corner static timing of the synthesized hce_top netlist (OpenSTA, sta), run by
# syn/top/run.sh after the flow's synthesis step. LIB_FILES: the platform's slow-corner (SS)
# libraries and the RAM macros'; RESULTS_DIR: the flow's results folder; HCE_CONFIG: the
# configuration's name for the report lines.
# Prints TIMING <config> <clock> WNS <ps> TNS <ps> (setup), HOLD, RECOVERY, CDC and UNIT lines,
# then the worst paths of each clock.
set cfg $::env(HCE_CONFIG)
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design hce_top
read_sdc [file join [file dirname [info script]] hce_top.sdc]

# Worst slack and total negative slack of one path group (the capture clock), in ps.
proc group_slack {group delay} {
  set wns ""
  set worst [find_timing_paths -path_group $group -path_delay $delay -group_path_count 1 \
               -endpoint_path_count 1 -slack_max 1e9]
  if {[llength $worst] > 0} {
    set wns [get_property [lindex $worst 0] slack]
  }
  set tns 0.0
  foreach path [find_timing_paths -path_group $group -path_delay $delay \
                  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  return [list $wns $tns]
}

proc fmt {v} {
  if {$v eq ""} {
    return "none"
  }
  return [format "%.0f" $v]
}

# Recovery and removal of the unbuffered reset tree, reported apart before placement (see
# hce_top.sdc, "Reset tree"), then taken out of the setup and hold figures.
foreach clk {aclk eclk} {
  # The second flop of hce_rst_sync (the first is rst_meta_q); the flow names it after the
  # register or after the output port it drives.
  set rst_q {}
  foreach c [get_cells -quiet "*u_[string index $clk 0]rst_sync.*"] {
    if {![string match *rst_meta_q* [get_full_name $c]]} {
      lappend rst_q $c
    }
  }
  if {[llength $rst_q] != 1} {
    error "sta.tcl: reset synchronizer flop of $clk not found"
  }
  set path [find_timing_paths -from $rst_q -path_delay max -group_path_count 1 \
              -endpoint_path_count 1]
  puts "RECOVERY $cfg $clk before placement (unbuffered, not in WNS) worst slack\
        [fmt [get_property [lindex $path 0] slack]]"
}
# Asynchronous reset and set pins of the flops, which the two synchronized resets drive.
puts "RECOVERY $cfg asynchronous reset pins [llength [get_pins -quiet {*/RESETN *RESETN}]]\
      set pins [llength [get_pins -quiet {*/SETN *SETN}]]"
set sta_recovery_removal_checks_enabled 0

foreach clk {aclk eclk} {
  lassign [group_slack $clk max] wns tns
  puts "TIMING $cfg $clk WNS [fmt $wns] TNS [fmt $tns]"
  lassign [group_slack $clk min] wns tns
  puts "HOLD $cfg $clk WNS [fmt $wns] TNS [fmt $tns]"
}

# Crossing paths (the max-delay exceptions of hce_top.sdc): the worst into a synchronizer, the
# worst out of an asynchronous FIFO's storage and the worst out of a word crossing's hold
# register.
foreach {what dir pattern} {synchronizer -to *sync_meta_q* fifo_storage -from *cdc_mem_q*
  hold_register -from {*_hold.cdc_hold_q* *_hold.src_pend_q*}} {
  set path [find_timing_paths $dir [get_cells $pattern] -path_delay max -group_path_count 1 \
              -endpoint_path_count 1 -slack_max 1e9]
  if {[llength $path] == 0} {
    error "sta.tcl: no crossing path at $pattern"
  }
  puts "CDC $cfg $what worst slack [fmt [get_property [lindex $path 0] slack]]"
}

# Cells and area per unit: the first component of each instance's hierarchical name. In the
# flat netlist only flops and macros keep their unit's name (the flow names a flop after its
# register); the mapped combinational cells have generated names and are counted together.
array set cell_area {}
array set unit_cells {}
array set unit_area {}
array set unit_flops {}
foreach inst [get_cells *] {
  set name [get_full_name $inst]
  set unit [lindex [split $name "."] 0]
  if {![string match u_* $unit] && ![string match gen_* $unit]} {
    set unit "(top and unnamed)"
  }
  set cell [get_property $inst ref_name]
  if {![info exists cell_area($cell)]} {
    set cell_area($cell) [get_property [lindex [get_lib_cells */$cell] 0] area]
  }
  set area $cell_area($cell)
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_flops($unit) 0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
  if {[string match DFF* $cell] || [string match ASYNC_DFF* $cell]} {
    incr unit_flops($unit)
  }
}
# RAM macros: one line per RAM (instance path up to the wrapper) with its macro and count.
array set ram_macros {}
foreach inst [get_cells *] {
  set cell [get_property $inst ref_name]
  if {[string match fake* $cell]} {
    set name [get_full_name $inst]
    set ram [lindex [split [regsub {\.gen_two_port\..*|\.gen_one_port\..*|\.u_ram\..*} $name ""] " "] 0]
    set key "$ram $cell"
    if {![info exists ram_macros($key)]} {
      set ram_macros($key) 0
    }
    incr ram_macros($key)
  }
}
foreach key [lsort [array names ram_macros]] {
  puts "MACROS $cfg $key x $ram_macros($key)"
}

foreach unit [lsort [array names unit_cells]] {
  puts [format "UNIT %s %-40s cells %8d flops %7d area %10.1f um2" $cfg $unit \
          $unit_cells($unit) $unit_flops($unit) $unit_area($unit)]
}

foreach clk {aclk eclk} {
  puts "==== worst setup paths, $clk"
  report_checks -path_group $clk -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout} -digits 1
}
