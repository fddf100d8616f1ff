# 64 MHz, separate minimum and maximum delays on every data port
set clock_port clk
set clk_period 15.625
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty 0.25 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is asynchronous only at the input of the reset synchronizer, so the
# exception covers those two flops alone. A unit laid out on its own has no
# synchronizer, and its rst_n is the synchronized reset, released on a clock
# edge and timed like any other input, recovery and removal included.
# The pattern finds the flops by their flattened names. With the hierarchy
# kept it finds only the instance, which the exception does not reach
# through, so its cells are added by path.
set reset_sync [concat [get_cells -quiet -hierarchical *u_rst_sync*] \
  [get_cells -quiet u_rst_sync/*]]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync
}
