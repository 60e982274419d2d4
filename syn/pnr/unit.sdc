# One unit of Secure-boot for `make pnr` (syn/pnr/config.mk), from synthesis to the routed
# layout. ASAP7 units: ps. HCE_PNR_CLOCK: aclk (500 MHz, the bus side, clock port clk_i), eclk
# (400 MHz, the engines, clk_i) or both (a unit that holds a crossing: aclk_i and eclk_i, its
# ports named a_* or e_* after their domain, or as HCE_PNR_APORTS and HCE_PNR_EPORTS list them;
# a port in neither list or in both is an error). The clocks, uncertainties and crossing bounds
# are the whole block's (syn/top/hce_top.sdc; integration guide, "Timing constraints").
set aclk_period 2000
set eclk_period 2500
# Uncertainty before clock tree synthesis: source jitter plus an allowance for skew; after it,
# the propagated clock tree gives the skew and the figures stay as margin. Hold: the skew only.
set setup_uncertainty 50
set hold_uncertainty 20
# Port delays: a unit's ports face another unit's registers, register slices or FIFOs inside
# the block, or the SoC's logic at the block's edge, which are taken to use 20 % of the period
# on either side, as in the block's constraints and every unit synthesis. A path through the
# port logic of two units is timed whole only in the whole-block synthesis (make synth).
set io_pct 0.2

set mode $::env(HCE_PNR_CLOCK)
if {$mode eq "aclk" || $mode eq "eclk"} {
  set period [set ${mode}_period]
  create_clock -name $mode -period $period [get_ports clk_i]
  set clocks [list $mode]
} elseif {$mode eq "both"} {
  create_clock -name aclk -period $aclk_period [get_ports aclk_i]
  create_clock -name eclk -period $eclk_period [get_ports eclk_i]
  set clocks {aclk eclk}
} else {
  error "unit.sdc: HCE_PNR_CLOCK must be aclk, eclk or both, not $mode"
}
set_clock_uncertainty -setup $setup_uncertainty [get_clocks $clocks]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks $clocks]

# Every port but the clocks gets a delay, the resets included: in the block a unit's reset
# comes from a reset synchronizer's flop, so its release is timed (recovery and removal) like
# data; the layout buffers the reset tree.
proc port_clock {name mode} {
  if {$mode ne "both"} {
    return $mode
  }
  if {$name eq "arst_ni"} {
    return aclk
  }
  if {$name eq "erst_ni"} {
    return eclk
  }
  # A bus port's bits match by the bus name.
  set base [regsub {\[[0-9]+\]$} $name ""]
  set found {}
  foreach {clk patterns} [list aclk $::env(HCE_PNR_APORTS) eclk $::env(HCE_PNR_EPORTS)] {
    foreach pattern $patterns {
      if {[string match $pattern $base]} {
        lappend found $clk
        break
      }
    }
  }
  if {[llength $found] != 1} {
    error "unit.sdc: port $name of a two-clock unit is in [llength $found] domain port lists"
  }
  return [lindex $found 0]
}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {clk_i aclk_i eclk_i} $name] >= 0} {
    continue
  }
  set clk [port_clock $name $mode]
  set_input_delay [expr {[set ${clk}_period] * $io_pct}] -clock $clk $port
}
foreach port [all_outputs] {
  set clk [port_clock [get_full_name $port] $mode]
  set_output_delay [expr {[set ${clk}_period] * $io_pct}] -clock $clk $port
}

# Crossings, in a two-clock unit only: the two clocks are asynchronous and, as in the whole
# block, every crossing path stays timed (-allow_paths) and is bounded by one aclk period
# without clock latency: into the first flop of every synchronizer (hce_sync_2ff, which every
# crossing has), out of every asynchronous FIFO's storage and out of every word crossing's
# hold register (the latter two where the unit has them).
if {$mode eq "both"} {
  set_clock_groups -asynchronous -allow_paths -name hce_async -group {aclk} -group {eclk}
  set sync_in [get_cells -quiet {*sync_meta_q*}]
  if {[llength $sync_in] == 0} {
    error "unit.sdc: no synchronizer flop (sync_meta_q) found in a two-clock unit"
  }
  set_max_delay -ignore_clock_latency $aclk_period -to $sync_in
  set fifo_mem [get_cells -quiet {*cdc_mem_q*}]
  if {[llength $fifo_mem] > 0} {
    set_max_delay -ignore_clock_latency $aclk_period -from $fifo_mem
  }
  set hold_q [get_cells -quiet {*_hold.cdc_hold_q* *_hold.src_pend_q*}]
  if {[llength $hold_q] > 0} {
    set_max_delay -ignore_clock_latency $aclk_period -from $hold_q
  }
}
