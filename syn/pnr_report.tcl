# Sign-off figures of one laid-out unit, run by the flow after its final
# report with the extracted parasitics loaded. scripts/pnr_check.py reads
# the file this writes.
set rpt [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst setup and hold slack at each corner
foreach corner [sta::scenes] {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $min_max]
    puts $rpt [format "slack %-6s %-8s %.3f" $corner $check [expr {$slack * 1e9}]]
  }
}

# worst recovery and removal slack at each corner, over every reset pin
foreach corner [sta::scenes] {
  foreach {check min_max} {recovery max removal min} {
    set paths [find_timing_paths -corner $corner -path_group asynchronous \
      -path_delay $min_max -group_path_count 1000000 -endpoint_path_count 1 \
      -unique_paths_to_endpoint]
    if {[llength $paths] == 0} { continue }
    set slack [[lindex $paths 0] slack]
    puts $rpt [format "slack %-6s %-8s %.3f pins %d" $corner $check \
      [expr {$slack * 1e9}] [llength $paths]]
  }
}

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $rpt "unrouted $unrouted"
close $rpt
