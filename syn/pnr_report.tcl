# Sign-off figures of one laid-out unit, run by the flow after its final
# report with the extracted parasitics loaded. scripts/pnr_check.py reads
# the file this writes.
set rpt [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst setup and hold slack at each corner
foreach corner [sta::scenes] {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $min_max]
    puts $rpt [format "slack %-6s %-5s %.3f" $corner $check [expr {$slack * 1e9}]]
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
