# Read DMA alone: aclk 500 MHz (2000 ps, ASAP7 units are ps), with the block's setup
# uncertainty (syn/top/hce_top.sdc). Inputs arrive and outputs leave 20 % of the period into
# the cycle: the command ports face the dispatcher's and queue manager's registers, the output
# streams face the engine bridges' FIFOs, and the AXI ports face the top level's AXI slices.
current_design hce_rdma

set clk_name     aclk
set clk_port     [get_ports clk_i]
set clk_period   2000
set clk_io_pct   0.2

create_clock -name $clk_name -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks $clk_name]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay  [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]
