# Hold repair at the slow corner alone, after the repair on global routes

set corner $::env(SLOW_CORNER)
set target $::env(SLOW_CORNER_HOLD_MARGIN)
set margin $::env(HOLD_SLACK_MARGIN)

estimate_parasitics -global_routing

# Worst slack below the target per capture clock pin
set short_pins [dict create]
foreach path_end [find_timing_paths -path_delay min -corner $corner -slack_max $target \
                    -group_path_count 100000 -endpoint_path_count 1] {
  set clock_pin [get_property $path_end endpoint_clock_pin]
  set data_pin [get_property $path_end endpoint]
  set slack [get_property $path_end slack]
  if {$clock_pin eq "" || $clock_pin eq "NULL"} {
    puts "slow-corner hold: [get_full_name $data_pin] has no clock pin and is left as it is"
    continue
  }
  set name [get_full_name $clock_pin]
  if {![dict exists $short_pins $name] || $slack < [lindex [dict get $short_pins $name] 2]} {
    dict set short_pins $name [list $clock_pin $data_pin $slack]
  }
}
puts "slow-corner hold: [dict size $short_pins] clock pins below $target ps at $corner"

# Raise the hold uncertainty of these pins by the gap between the two margins.
# A pin's own uncertainty replaces that of its clock, so we first read the
# clock's from the slack with the pin's set to zero.
dict for {name entry} $short_pins {
  lassign $entry clock_pin data_pin slack
  set_clock_uncertainty -hold 0 $clock_pin
  set bare_slack [get_property [find_timing_paths -path_delay min -corner $corner -to $data_pin] slack]
  set_clock_uncertainty -hold [expr {$bare_slack - $slack + $target - $margin}] $clock_pin
}

# Repair, give the pins their clock's uncertainty back and route the new cells
if {[dict size $short_pins] > 0} {
  repair_timing_helper -hold
  dict for {name entry} $short_pins {
    unset_clock_uncertainty -hold [lindex $entry 0]
  }
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
}
puts "slow-corner hold: worst [format %.1f [worst_slack -min -corner $corner]] ps at $corner"
