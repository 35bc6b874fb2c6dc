# Slack per corner and unrouted nets of the final layout, after extraction

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws_ps %.1f setup_tns_ps %.1f hold_ws_ps %.1f hold_tns_ps %.1f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
