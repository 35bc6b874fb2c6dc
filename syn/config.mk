# Layout of the small build of sph_top on ASAP7

export SPH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = asap7
export DESIGN_NAME = sph_top
export DESIGN_NICKNAME = sph_small

# Gate netlist from synthesis of the small build
export SYNTH_NETLIST_FILES ?= $(SPH_ROOT)/build/pnr/syn/sph_top.v
export SDC_FILE = $(SPH_ROOT)/syn/sph_top.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
SPH_MACROS = fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SPH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SPH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION = 65
export PLACE_DENSITY = 0.58
export TNS_END_PERCENT = 100

# Hold is repaired to 20 ps above zero, because the first layout lost up to
# 20 ps of hold at the slow corner between repair and the routed extraction
export HOLD_SLACK_MARGIN = 20

# The input ports' capture flops sit up to 60 ps behind the port reference at
# the slow corner, so their hold is the slow corner's lowest, and routing took
# up to 5 ps from it. After the repair on global routes we repair them, and any
# other path, to 38 ps at that corner alone. A margin that large at both
# corners pads most fast-corner paths and slows the input paths there.
export SLOW_CORNER = WC
export SLOW_CORNER_HOLD_MARGIN = 38
export POST_GLOBAL_ROUTE_TCL = $(SPH_ROOT)/syn/slow_corner_hold.tcl

export NUM_CORES = 4

# Slack per corner and unrouted nets for the layout report check
export POST_FINAL_REPORT_TCL = $(SPH_ROOT)/syn/signoff_report.tcl
