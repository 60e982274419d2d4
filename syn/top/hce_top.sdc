# Abacus-HCE top level (hce_top): timing constraints for synthesis and for the layout flow.
# ASAP7 units: ps. aclk 500 MHz (bus side), eclk 400 MHz (engines), the specification's clocks.
# The crossings and the reason of every exception are listed in the integration guide,
# "Clock-domain crossings" and "Timing constraints".
current_design hce_top

# The mapper's delay target is aclk's period, the shorter one (syn/top/config.mk,
# ABC_CLOCK_PERIOD_IN_PS).
set aclk_period 2000
set eclk_period 2500
# Uncertainty before clock tree synthesis: source jitter plus an allowance for the skew the
# clock tree will add. Hold uncertainty covers the skew only.
set setup_uncertainty 50
set hold_uncertainty 20
# Port delays: the neighbouring logic of the SoC takes 20 % of the period on each side.
set io_pct 0.2

create_clock -name aclk -period $aclk_period [get_ports aclk_i]
create_clock -name eclk -period $eclk_period [get_ports eclk_i]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {aclk eclk}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {aclk eclk}]

# ------------------------------------------------------------------------------------------------
# Clock-domain crossings. The two clocks are asynchronous; -allow_paths keeps the paths between
# them timed, so that each is bounded below and any crossing outside the common cells still
# shows as a failing path instead of disappearing.
# ------------------------------------------------------------------------------------------------
set_clock_groups -asynchronous -allow_paths -name hce_async -group {aclk} -group {eclk}

# One aclk period, the shorter of the two, bounds every crossing's data path without clock
# latency (-ignore_clock_latency, OpenSTA's form of a data-path-only max delay): a Gray-coded
# pointer then changes by at most one bit within one source cycle of either clock, and every
# other synchronized signal is a level held far longer.
set cdc_max_delay $aclk_period

# First flop of every two-flop synchronizer (hce_sync_2ff): the Gray-coded pointers of every
# hce_fifo_async, its clear handshake, the four-phase handshake of every hce_pulse_sync and
# the engine idle levels.
set sync_in [get_cells -quiet {*sync_meta_q*}]
if {[llength $sync_in] == 0} {
  error "hce_top.sdc: no synchronizer flop (sync_meta_q) found"
}
set_max_delay -ignore_clock_latency $cdc_max_delay -to $sync_in

# Storage of every hce_fifo_async: written in the write domain and read in the read domain at
# least two read cycles after its pointer has crossed, so the read path is bounded like the
# pointers.
set fifo_mem [get_cells -quiet {*cdc_mem_q*}]
if {[llength $fifo_mem] == 0} {
  error "hce_top.sdc: no asynchronous FIFO storage (cdc_mem_q) found"
}
set_max_delay -ignore_clock_latency $cdc_max_delay -from $fifo_mem

# Word crossings (hce_cdc_hold: the key store's operation and done report, the RAS unit's
# injection commands): the hold register is read by the destination register of its own cell
# only after its request toggle has been seen through a synchronizer, at least two destination
# cycles after it last changed, so its data path is bounded like a synchronizer input. The flat
# netlist names a flop after the signal it drives; the hold register drives nothing outside its
# cell instance, so its flops keep the instance path and the register name (<instance>.
# cdc_hold_q), and every instance of the cell is named u_<name>_hold. The hold register's valid
# bit is the same flop as the source's pending flag (both set at the take and cleared at the
# acknowledge), and synthesis merges the two under the name src_pend_q: that flop is part of the
# hold register and takes the same bound.
set hold_q [get_cells -quiet {*_hold.cdc_hold_q* *_hold.src_pend_q*}]
if {[llength $hold_q] == 0} {
  error "hce_top.sdc: no word crossing hold register (hce_cdc_hold, *_hold.cdc_hold_q) found"
}
set_max_delay -ignore_clock_latency $cdc_max_delay -from $hold_q

# ------------------------------------------------------------------------------------------------
# Ports. Every port except the clocks belongs to one domain: the resets to their own clock, all
# the others (AXI4, AXI4-Lite, key port, interrupts) to aclk.
# ------------------------------------------------------------------------------------------------
set clock_ports [get_ports {aclk_i eclk_i}]
set reset_ports [get_ports {arst_ni erst_ni}]
set aclk_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {aclk_i eclk_i arst_ni erst_ni} $name] < 0} {
    lappend aclk_inputs $port
  }
}
set_input_delay [expr {$aclk_period * $io_pct}] -clock aclk $aclk_inputs
set_output_delay [expr {$aclk_period * $io_pct}] -clock aclk [all_outputs]
set_input_delay [expr {$aclk_period * $io_pct}] -clock aclk [get_ports arst_ni]
set_input_delay [expr {$eclk_period * $io_pct}] -clock eclk [get_ports erst_ni]

# The resets are asserted asynchronously and released through hce_rst_sync inside the block:
# the port reaches only the synchronizer's reset pins, whose release is timed by the
# synchronizer's two flops, not by the port.
set_false_path -from $reset_ports

# ------------------------------------------------------------------------------------------------
# Reset tree. Each synchronized reset (the second flop of hce_rst_sync: u_arst_sync, u_erst_sync,
# and u_eng_arst_sync, the aclk reset in eclk, whose AND with u_erst_sync's output resets the
# engines and the eclk side of their bridges) drives the asynchronous reset pin of every flop it
# resets, thousands of pins through one cell. The layout flow buffers that tree (placement and its timing repair); this
# file is used there unchanged and recovery and removal are checked on every reset pin. Before
# placement the unbuffered tree fails recovery by construction, so the synthesis timing
# (syn/top/sta.tcl) reports recovery and removal apart and reads setup and hold on data pins.
# ------------------------------------------------------------------------------------------------
