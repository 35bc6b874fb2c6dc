# Commands of the team's own tools, included by the top Makefile

# Synthesis read of the whole design: refuses latches, combinational loops,
# undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --top sph_top --rules chip --no-latches

# Simulator used for cross-checks of the Verilator runs
SIM_RUN = poppy sim
