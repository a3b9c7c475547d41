# times in ps, the unit of the ASAP7 cell libraries

# core clock
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
set input_max [expr {0.25 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

set clock_port [get_ports clk]
set inputs [all_inputs]
set inputs [lsearch -all -inline -not -exact $inputs $clock_port]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# asynchronous inputs
# rst_n and time_mark are asynchronous to clk and enter the two-register
# synchronizers dm_rst_sync and dm_sync2, so no path from them is timed
set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports time_mark]

# reset tree before placement
# The synchronized reset reaches every register unbuffered until placement
# inserts its buffer tree, so before placement only paths from data registers
# are timed. The placed netlist times the reset register like any other.
if {[info exists ::env(SDC_BEFORE_PLACEMENT)] && $::env(SDC_BEFORE_PLACEMENT)} {
  set_false_path -from [get_cells -hierarchical *rst_sync*sync_reg*]
}
