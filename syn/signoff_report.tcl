# Slack per corner, timing coverage and unrouted nets of the final layout, after extraction

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws_ps %.1f setup_tns_ps %.1f hold_ws_ps %.1f hold_tns_ps %.1f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Registers and macros that a clock reaches
set registers [llength [all_registers -cells]]
set clocked 0
if {[llength [all_clocks]] > 0} {
  set clocked [llength [all_registers -cells -clock [all_clocks]]]
}
puts $report "registers $registers clocked $clocked"

# Data pins and outputs with a setup slack. An untimed pin reads as
# infinite, 1e30 or more, and is not counted.
set timed 0
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {[string is double -strict $slack] && abs($slack) < 1e20} {
    incr timed
  }
}
puts $report "timed_endpoints $timed"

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
