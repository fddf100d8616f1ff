# OpenROAD timing of the Yosys netlist at the slow corner after fanout repair
set top rsf_top
if {[info exists ::env(RSF_TOP)]} { set top $::env(RSF_TOP) }
set out build/synth

set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
source syn/macros.tcl

# libraries and netlist
read_lef $ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_liberty $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $rsf_macros {
  read_lef $ref/sg13g2_sram/lef/${macro}.lef
  read_liberty $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_verilog $out/${top}.v
link_design $top

# A combinational primitive has no clock port, so it gets a virtual clock
# with the same port delays.
set clock_period 15.625
if {[llength [get_ports -quiet clk]]} {
  read_sdc syn/constraint.sdc
} else {
  set io_delay [expr {$clock_period * 0.3}]
  create_clock -name clk -period $clock_period
  set_input_delay $io_delay -clock clk [all_inputs]
  set_output_delay $io_delay -clock clk [all_outputs]
}
set_load 0.01 [all_outputs]
source $platform/setRC.tcl

# The synchronized reset is buffered here but not yet balanced, so only
# data pins are timed. Recovery and removal are checked in each unit's
# layout, in its sign-off report.
set sta_recovery_removal_checks_enabled 0

# floorplan and rough placement
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 20 -site CoreSite
source $platform/make_tracks.tcl

# SRAM macros in rows from the lower left corner of the core, 20 um apart
set block [ord::get_db_block]
set core [$block getCoreArea]
set gap [expr {20 * [$block getDbUnitsPerMicron]}]
set x [expr {[$core xMin] + $gap}]
set y [expr {[$core yMin] + $gap}]
set row_height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} { continue }
  if {$x + [$master getWidth] + $gap > [$core xMax]} {
    set x [expr {[$core xMin] + $gap}]
    set y [expr {$y + $row_height + $gap}]
    set row_height 0
  }
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  set x [expr {$x + [$master getWidth] + $gap}]
  set row_height [expr {max($row_height, [$master getHeight])}]
}

place_pins -hor_layers Metal3 -ver_layers Metal2
global_placement -density 0.6
foreach {cell port} {sg13g2_tielo L_LO sg13g2_tiehi L_HI} {
  set lib [get_name [get_property [lindex [get_lib_cells */$cell] 0] library]]
  repair_tie_fanout $lib/$cell/$port
}

estimate_parasitics -placement
puts "before repair: worst setup slack [sta::format_time [sta::worst_slack_cmd max] 3] ns"
buffer_ports
repair_design
estimate_parasitics -placement

# reports
set rpt $out/${top}_timing.rpt
set report [open $rpt w]
puts $report "worst setup slack [sta::format_time [sta::worst_slack_cmd max] 3] ns"
puts $report "total negative slack [sta::format_time [sta::total_negative_slack_cmd max] 3] ns"
close $report
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $rpt
set fields {fanout cap slew}
if {[llength [all_registers]]} {
  puts "register to register"
  report_checks -path_delay max -digits 3 -fields $fields \
    -from [all_registers -clock_pins] -to [all_registers -data_pins] >> $rpt
  puts "input to register"
  report_checks -path_delay max -digits 3 -fields $fields \
    -from [all_inputs] -to [all_registers -data_pins] >> $rpt
  puts "register to output"
  report_checks -path_delay max -digits 3 -fields $fields \
    -from [all_registers -clock_pins] -to [all_outputs] >> $rpt
} else {
  report_checks -path_delay max -digits 3 -fields $fields >> $rpt
}
report_checks -path_delay max -digits 3 -format end -group_path_count 200 \
  -endpoint_path_count 1 -slack_max 2.0 >> $rpt

# Per unit table. A unit is an instance of the top, and the top's own
# cells are listed under the top's name.
array set cells {}
array set flops {}
array set macro_count {}
array set slack {}
array set worst_pin {}
foreach inst [[ord::get_db_block] getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  set unit $top
  if {[regexp {^([^/]+)/} $name -> first]} { set unit $first }
  set master [[$inst getMaster] getName]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set flops($unit) 0
    set macro_count($unit) 0
  }
  incr cells($unit)
  if {[string match sg13g2_*df* $master]} { incr flops($unit) }
  if {[string match RM_IHPSG13_* $master]} { incr macro_count($unit) }
}

foreach pin [sta::endpoints] {
  set name [string map {\\ ""} [get_full_name $pin]]
  set unit $top
  if {[regexp {^([^/]+)/.*/} $name -> first]} { set unit $first }
  set pin_slack [get_property $pin slack_max]
  if {![string is double -strict $pin_slack]} { continue }
  if {![info exists slack($unit)] || $pin_slack < $slack($unit)} {
    set slack($unit) $pin_slack
    set worst_pin($unit) $pin
  }
}

set table [open $out/${top}_units.rpt w]
set paths $out/${top}_paths.rpt
close [open $paths w]
set row "%-24s %9s %9s %7s %11s  %s"
puts $table [format $row unit cells flops macros "slack (ns)" "worst endpoint"]
set total_cells 0
set total_flops 0
set total_macros 0
foreach unit [lsort [array names cells]] {
  set shown "-"
  set endpoint "-"
  if {[info exists slack($unit)]} {
    set shown [format %.3f $slack($unit)]
    set endpoint [get_full_name $worst_pin($unit)]
    puts "worst path of $unit"
    report_checks -path_delay max -digits 3 -fields $fields -to $worst_pin($unit) >> $paths
  }
  puts $table [format $row $unit $cells($unit) $flops($unit) $macro_count($unit) $shown $endpoint]
  incr total_cells $cells($unit)
  incr total_flops $flops($unit)
  incr total_macros $macro_count($unit)
}
puts $table [format $row total $total_cells $total_flops $total_macros \
  [sta::format_time [sta::worst_slack_cmd max] 3] ""]
close $table
