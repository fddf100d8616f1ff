# OpenSTA at the slow corner on the Yosys netlist, 64 MHz
set top rsf_top
if {[info exists ::env(RSF_TOP)]} { set top $::env(RSF_TOP) }

set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
source syn/macros.tcl

read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $rsf_macros {
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_verilog build/synth/${top}.v
link_design $top

# The design constraints apply wherever there is a clock port. A combinational
# primitive gets a virtual clock with the same port delays.
set clock_period 15.625
if {[llength [get_ports -quiet clk]]} {
  source syn/constraint.sdc
} else {
  set io_fraction 0.3
  create_clock -name clk -period $clock_period
  set_input_delay [expr {$clock_period * $io_fraction}] -clock clk [all_inputs]
  set_output_delay [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
}
set_load 0.01 [all_outputs]

# The synchronized reset is not buffered before placement, so only data pins
# are timed here. Recovery and removal are checked after layout.
set sta_recovery_removal_checks_enabled 0

report_worst_slack -max -digits 3
report_tns -digits 3

set path_fields {fanout cap net}

puts "\n==== register to register, worst endpoints"
report_checks -path_delay max -digits 3 -fields $path_fields \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1

puts "\n==== input to register"
report_checks -path_delay max -digits 3 -fields $path_fields \
  -from [all_inputs] -to [all_registers -data_pins]

puts "\n==== register to output"
report_checks -path_delay max -digits 3 -fields $path_fields \
  -from [all_registers -clock_pins] -to [all_outputs]

puts "\n==== every endpoint below 2 ns of slack"
report_checks -path_delay max -digits 3 -format end -group_path_count 200 \
  -endpoint_path_count 1 -slack_max 2.0
