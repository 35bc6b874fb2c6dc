# Sandpoint-HN home slice, one clock near 480 MHz (times in ps, loads in fF)

set clk_period 2083.0

# Clock
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# Port budgets
# Every port meets a flop of the same clock in the neighbouring block. The
# neighbour takes 30% of the period at the slow corner and, at the fast
# corner, at least 40 ps of clock-to-output and wire on our inputs and a
# 20 ps hold on our outputs.
set io_max [expr {0.30 * $clk_period}]
set in_min 40.0
set out_min -20.0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# Reset input
# rst_ni only clears the two-flop reset synchronizer. Its assertion is
# asynchronous by design and its release is retimed by the synchronizer,
# so no path from the port is timed.
set_false_path -from [get_ports rst_ni]

# Reset tree before placement
# The synchronized reset is a single unbuffered net to several thousand
# clear pins until the layout builds its tree. Synthesis sets
# sph_pre_layout, and we then time data pins only. The layout leaves the
# variable unset, so recovery and removal are checked there.
if {[info exists sph_pre_layout] && $sph_pre_layout} {
  set_false_path -to [all_registers -async_pins]
}

# Design rules
# A fan-out cap makes synthesis build the wide select and enable trees
# itself, so its path reports include them. The layout rebuilds them by
# placement.
set_max_fanout 16 [current_design]
