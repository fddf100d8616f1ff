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

# Without a clock port (a combinational primitive) the delays use a virtual clock.
set clock_period 15.625
set io_fraction 0.3
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clock_period [get_ports clk]
  set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
} else {
  create_clock -name clk -period $clock_period
  set data_inputs [all_inputs]
}
set_input_delay [expr {$clock_period * $io_fraction}] -clock clk $data_inputs
set_output_delay [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
set_load 0.01 [all_outputs]

report_checks -path_delay max -digits 3
report_worst_slack -max -digits 3
report_tns -digits 3
