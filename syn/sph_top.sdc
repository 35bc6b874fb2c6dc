# Sandpoint-HN home slice, one clock near 480 MHz (times in ps, loads in fF)

# Clock
# 480 MHz is the target clock of the slice.
set clk_period 2083.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Jitter and the skew that the clock tree leaves between launch and capture
set_clock_uncertainty -setup 50.0 [get_clocks clk]

# Skew between neighbouring flops after the tree, and no jitter within one edge
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# Port clock
# The neighbouring blocks run on the same clock tree, so their flops see the
# same clock as ours at every corner. Synthesis times port delays against a
# virtual copy of clk, from the edge at the registers. The layout times them
# against clk as it arrives at the reset synchronizer's flops, so each corner
# uses its own tree latency at both ends of a port path. A virtual clock that
# follows the tree has one latency for all corners (the fast corner's earliest
# arrival and the slow corner's latest), and that cost every input at the slow
# corner and every output at the fast corner over 250 ps of hold.
if {[info exists sph_pre_layout] && $sph_pre_layout} {
  create_clock -name clk_ports -period $clk_period
  set_clock_uncertainty -setup 50.0 [get_clocks clk_ports]
  set_clock_uncertainty -hold 20.0 [get_clocks clk_ports]
  set port_clock [list -clock clk_ports]
} else {
  set port_reference [lindex [get_pins u_rst_sync/*/CLK] 0]
  if {$port_reference eq ""} {
    error "sph_top.sdc: no clock pin of the reset synchronizer's flops"
  }
  set port_clock [list -clock clk -reference_pin $port_reference]
}

set data_inputs [all_inputs -no_clocks]

# Port budgets
# The neighbour takes 30 % of the period on its side of the wire at the slow
# corner, so we keep 70 % (1458 ps) from our own flops to the port.
set io_max [expr {0.30 * $clk_period}]

# The neighbour's fastest clock-to-output and wire at the fast corner
set in_min 40.0

# The neighbour's capture flop needs 20 ps of hold
set out_min -20.0

set_input_delay -max $io_max {*}$port_clock $data_inputs
set_input_delay -min $in_min {*}$port_clock $data_inputs
set_output_delay -max $io_max {*}$port_clock [all_outputs]
set_output_delay -min $out_min {*}$port_clock [all_outputs]

# A small buffer drives every input, as a neighbour's output flop would
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# About ten gate inputs and a short wire on every output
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
