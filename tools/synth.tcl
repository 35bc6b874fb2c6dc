# Synthesis of one build at the ASAP7 slow corner
# Usage, from the repository root: gatesyn tools/synth.tcl THREADS BUILD OUTDIR

if {[llength $argv] != 3} {
  puts stderr "usage: gatesyn tools/synth.tcl THREADS BUILD OUTDIR"
  exit 2
}
lassign $argv threads build out_dir
file mkdir $out_dir

set platform /opt/orfs/flow/platforms/asap7
if {[info exists ::env(PLATFORM_DIR)] && $::env(PLATFORM_DIR) ne ""} {
  set platform $::env(PLATFORM_DIR)
} elseif {[info exists ::env(FLOW_HOME)] && $::env(FLOW_HOME) ne ""} {
  set platform $::env(FLOW_HOME)/platforms/asap7
}
set lib_dir $platform/lib/NLDM

# Cell libraries
# The standard cells go first because the first library sets the time unit
# (ps), and the macro libraries are written in ns.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
set macros {fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Cells the layout will not place
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Wires
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Buffer trees to register and macro data pins are built here rather than
# left to the layout, so the path reports see realistic slews on the RAM
# address and write-data nets.
set_layout_estimate -figures {pin_trees 4}

# Sources from the build's file list
proc read_file_list {path} {
  set handle [open $path]
  set words [regsub -all {(#|//)[^\n]*} [read $handle] {}]
  close $handle
  foreach word $words {
    if {$word eq "-f"} {
      set nested 1
      continue
    }
    if {[info exists nested]} {
      unset nested
      read_file_list $word
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          read_rtl -include $dir
        }
      }
    } else {
      read_rtl $word
    }
  }
}
# Logic is optimised over module borders as in a flat build, and its cells
# are then grouped into the modules, so that cells can be counted by instance
set_keep_hierarchy -all -across
read_rtl -top sph_top -ignore_assertions
read_file_list rtl/sph_$build.f

set_design_rules -same_polarity
set_reset_inputs rst_ni
set_thread_count $threads

# Constraints, with the reset tree left to the layout
set sdc_file syn/sph_top.sdc
if {[info exists ::env(SPH_SYNTH_SDC)] && $::env(SPH_SYNTH_SDC) ne ""} {
  set sdc_file $::env(SPH_SYNTH_SDC)
}
set sph_pre_layout 1
read_sdc $sdc_file

# Stages for the equivalence proof of the layout
set stage_args {}
if {[info exists ::env(SPH_SYNTH_STAGES)] && $::env(SPH_SYNTH_STAGES) ne ""} {
  set stage_args [list -stages $::env(SPH_SYNTH_STAGES)]
}
synthesize -effort medium {*}$stage_args

# Netlist and reports
write_netlist $out_dir/sph_top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -violators > $out_dir/design_rules.txt

# Endpoints by unit and by RTL signal
# Bit and generate indices are folded, so each group is one signal of the
# source, such as u_tracker_array.g_tracker[*].u_tracker.state_q[*].
proc signal_of {name} {
  set name [string map {/ .} $name]
  regsub {\$[^/]*} $name {} name
  regsub {/[A-Za-z_0-9]+(\[[0-9]+\])?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set macro_cells [get_cells -quiet -filter "is_macro == true" *]
set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
set endpoints [concat [all_registers -data_pins] $macro_inputs [all_outputs]]
array set unit_slack {}
array set unit_failing {}
array set signal_slack {}
set timed_endpoints 0
foreach pin $endpoints {
  set pin_slack [get_property $pin slack_max]
  if {$pin_slack > 1e29} {
    continue
  }
  incr timed_endpoints
  set name [string map {/ .} [get_full_name $pin]]
  set unit [lindex [split $name .] 0]
  if {[string first . $name] < 0} {
    set unit ports
  }
  if {![info exists unit_slack($unit)] || $pin_slack < $unit_slack($unit)} {
    set unit_slack($unit) $pin_slack
  }
  if {$pin_slack < 0} {
    incr unit_failing($unit)
  }
  set signal [signal_of $name]
  if {![info exists signal_slack($signal)] || $pin_slack < [lindex $signal_slack($signal) 0]} {
    set signal_slack($signal) [list $pin_slack $pin]
  }
}

set units [open $out_dir/units.txt w]
puts $units [format "%-24s %12s %10s" unit worst_slack failing]
foreach unit [lsort [array names unit_slack]] {
  set failing 0
  if {[info exists unit_failing($unit)]} {
    set failing $unit_failing($unit)
  }
  puts $units [format "%-24s %12.1f %10d" $unit $unit_slack($unit) $failing]
}
close $units

# Summary
set cell_count [llength [get_cells *]]
set slack [worst_slack -max]
set handle [open $out_dir/estimate.txt]
set estimate_lines [regexp -all -inline -line {^Path from .*$} [read $handle]]
close $handle
set estimate_slack 1e30
set unparsed_paths 0
foreach line $estimate_lines {
  if {[regexp {slack (-?[0-9.]+)$} $line -> path_slack]} {
    set estimate_slack [expr {min($estimate_slack, $path_slack)}]
  } else {
    incr unparsed_paths
  }
}
set handle [open $out_dir/results.txt]
regexp {\narea ([0-9.]+)} [read $handle] -> area
close $handle

# Registers and macros that a clock reaches
set sourced_clocks 0
foreach clock [all_clocks] {
  if {![get_property $clock is_virtual] && [llength [get_property $clock sources]] > 0} {
    incr sourced_clocks
  }
}
set register_count [llength [all_registers -cells]]
set clocked_count 0
if {[llength [all_clocks]] > 0} {
  set clocked_count [llength [lsort -unique [lmap cell [all_registers -cells -clock [all_clocks]] {get_full_name $cell}]]]
}
set unclocked_count [expr {$register_count - $clocked_count}]

set summary [open $out_dir/summary.txt w]
puts $summary "build $build"
puts $summary "cells [expr {$cell_count - [llength $macro_cells]}]"
puts $summary "macros [llength $macro_cells]"
puts $summary "area_um2 $area"
puts $summary "worst_setup_slack_ps [format %.1f $estimate_slack]"
puts $summary "worst_setup_slack_before_repair_ps [format %.1f $slack]"
puts $summary "total_negative_slack_before_repair_ps [format %.1f [total_negative_slack -max]]"
puts $summary "registers_and_macros $register_count"
puts $summary "registers_without_clock $unclocked_count"
puts $summary "timed_endpoints $timed_endpoints"
close $summary

# Start points by RTL signal
set macro_outputs [get_pins -quiet -of_objects $macro_cells -filter "direction == output"]
array set source_slack {}
foreach pin [concat [all_registers -output_pins] $macro_outputs [all_inputs -no_clocks]] {
  set pin_slack [get_property $pin slack_max]
  if {$pin_slack > 1e29} {
    continue
  }
  set signal [signal_of [get_full_name $pin]]
  if {![info exists source_slack($signal)] || $pin_slack < [lindex $source_slack($signal) 0]} {
    set source_slack($signal) [list $pin_slack $pin]
  }
}

# Worst paths by end signal and by start signal
proc rank {table_name} {
  upvar $table_name table
  set ranked {}
  foreach signal [array names table] {
    lappend ranked [list $signal {*}$table($signal)]
  }
  return [lsort -real -index 1 $ranked]
}

set ends [rank signal_slack]
set starts [rank source_slack]
set signals [open $out_dir/signals.txt w]
puts $signals "Worst endpoints by signal"
foreach entry [lrange $ends 0 49] {
  puts $signals [format "%10.1f  %s" [lindex $entry 1] [lindex $entry 0]]
}
puts $signals "\nWorst start points by signal"
foreach entry [lrange $starts 0 49] {
  puts $signals [format "%10.1f  %s" [lindex $entry 1] [lindex $entry 0]]
}
close $signals

close [open $out_dir/paths_to.txt w]
close [open $out_dir/paths_from.txt w]
foreach entry [lrange $ends 0 19] {
  report_checks -to [lindex $entry 2] >> $out_dir/paths_to.txt
}
foreach entry [lrange $starts 0 9] {
  set pin [lindex $entry 2]
  if {[get_property $pin direction] eq "output" && [get_property $pin is_port] == 0} {
    report_checks -through $pin >> $out_dir/paths_from.txt
  } else {
    report_checks -from $pin >> $out_dir/paths_from.txt
  }
}

# One line per path of paths_to.txt: slack, cells on the path, start and end
# signal. The launching register or macro is not counted as a level.
set handle [open $out_dir/paths_to.txt]
set reports [read $handle]
close $handle
set table [open $out_dir/worst_paths.txt w]
puts $table [format "%10s %7s  %-60s %s" slack levels start end]
foreach block [lrange [split [string map [list "\nEndpoint " "\x01Endpoint "] "\n$reports"] "\x01"] 1 end] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)\nStartpoint (\S+),} $block -> end_pin path_slack start_pin]} {
    continue
  }
  set levels [expr {[regexp -all -line { -> } $block] - 1}]
  puts $table [format "%10.1f %7d  %-60s %s" $path_slack $levels [signal_of $start_pin] [signal_of $end_pin]]
}
close $table

# Worst ten paths before repair, one per end signal, and cells, flops and
# macros by top-level instance of sph_top. Both go at the end of the summary,
# which make synth prints.
proc instance_of {name} {
  set name [string map {/ .} $name]
  if {[string first . $name] < 0} {
    return (sph_top)
  }
  return [lindex [split $name .] 0]
}

array set inst_cells {}
array set inst_flops {}
array set inst_macros {}
foreach cell [get_cells *] {
  set instance [instance_of [get_full_name $cell]]
  if {[get_property $cell is_macro]} {
    incr inst_macros($instance)
  } else {
    incr inst_cells($instance)
  }
}
foreach cell [all_registers -cells -edge_triggered] {
  if {![get_property $cell is_macro]} {
    incr inst_flops([instance_of [get_full_name $cell]])
  }
}

set summary [open $out_dir/summary.txt a]
puts $summary "\nWorst ten paths before repair, by end signal"
puts $summary [format "%10s %7s  %-60s %s" slack levels start end]
set handle [open $out_dir/worst_paths.txt]
foreach row [lrange [split [string trim [read $handle]] \n] 1 10] {
  puts $summary $row
}
close $handle

puts $summary "\nCells, flops and macros by top-level instance"
puts $summary [format "%-20s %10s %10s %7s" instance cells flops macros]
set total_cells 0
set total_flops 0
set total_macros 0
foreach instance [lsort -unique [concat [array names inst_cells] [array names inst_macros]]] {
  set cell_count 0
  set flop_count 0
  set macro_count 0
  if {[info exists inst_cells($instance)]} {
    set cell_count $inst_cells($instance)
  }
  if {[info exists inst_flops($instance)]} {
    set flop_count $inst_flops($instance)
  }
  if {[info exists inst_macros($instance)]} {
    set macro_count $inst_macros($instance)
  }
  puts $summary [format "%-20s %10d %10d %7d" $instance $cell_count $flop_count $macro_count]
  incr total_cells $cell_count
  incr total_flops $flop_count
  incr total_macros $macro_count
}
puts $summary [format "%-20s %10d %10d %7d" total $total_cells $total_flops $total_macros]
close $summary

# Timing checks
# The slacks stay at the timer's 1e30 where nothing is timed, for example
# when the clock constraint finds no port, so the run must also show that
# paths were timed and that the clock reaches every register and macro.
set problems {}
if {$sourced_clocks == 0} {
  lappend problems "no clock of the constraints has a source in the design"
}
if {$unclocked_count != 0} {
  lappend problems "$unclocked_count of $register_count registers and macros are reached by no clock"
}
if {$timed_endpoints == 0} {
  lappend problems "no endpoint was timed"
}
if {[llength $estimate_lines] == 0} {
  lappend problems "the layout estimate lists no path"
}
if {$unparsed_paths != 0} {
  lappend problems "$unparsed_paths paths of the layout estimate have no slack"
}
if {$estimate_slack > 1e29 || $slack > 1e29} {
  lappend problems "no setup path was timed"
}
if {$estimate_slack < 0} {
  lappend problems "setup not met at the slow corner (worst slack $estimate_slack ps)"
}
if {[llength $problems] != 0} {
  set summary [open $out_dir/summary.txt a]
  foreach problem $problems {
    puts $summary "FAILED: $problem"
    puts stderr "sph_top $build: $problem"
  }
  close $summary
  exit 1
}
