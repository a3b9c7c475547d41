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
set async_inputs [get_ports {rst_n time_mark}]
set inputs [all_inputs]
foreach port [concat $clock_port $async_inputs] {
  set inputs [lsearch -all -inline -not -exact $inputs $port]
}

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# asynchronous inputs
# rst_n and time_mark are asynchronous to clk and each drives only the first
# flop of its two-flop synchronizer (dm_rst_sync, dm_sync2). The time-mark
# stamp and the reset timing count clock edges at that flop, so the pin's delay
# to it is held between 0 and 250 ps. The clock's latency is left out, because
# the front-end inputs that set the sample time are taken on the same tree.
set async_max 250
set async_min 0
set_input_delay -max 0 -clock clk $async_inputs
set_input_delay -min 0 -clock clk $async_inputs
set_max_delay $async_max -ignore_clock_latency -from $async_inputs
set_min_delay $async_min -ignore_clock_latency -from $async_inputs

# reset tree before placement
# The synchronized reset reaches every register unbuffered until placement
# inserts its buffer tree, so before placement only paths from data registers
# are timed. The placed netlist times the reset register like any other.
if {[info exists ::env(SDC_BEFORE_PLACEMENT)] && $::env(SDC_BEFORE_PLACEMENT)} {
  set_false_path -from [get_cells -hierarchical *rst_sync*sync_reg*]
}
