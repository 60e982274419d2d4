# One engine-side unit alone (syn/eng/config.mk): eclk 400 MHz (2500 ps, ASAP7 units are ps).
# Inputs arrive and outputs leave 20 % of the period into the cycle, as for the core alone:
# the ports face the core's registered ports, the engine's crossing FIFOs and each other's
# registers.
set clk_name     eclk
set clk_port     [get_ports clk_i]
set clk_period   2500
set clk_io_pct   0.2

create_clock -name $clk_name -period $clk_period $clk_port

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay  [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]
