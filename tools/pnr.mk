# Layout, equivalence and gate-level commands for make pnr, included by the top Makefile

FLOW_HOME ?= /opt/orfs/flow
PNR_THREADS ?= 4

# Synthesis of a build for the layout, keeping the stages that the
# equivalence proof takes as hints: $(call PNR_SYNTH,BUILD,OUTDIR)
PNR_SYNTH = SPH_SYNTH_STAGES=$(abspath $(2))/stages tools/synth.sh $(PNR_THREADS) $(1) $(2)

# The stock flow from a gate netlist, with laypnr in place of openroad:
# $(call LAYOUT_RUN,NETLIST,WORKDIR)
LAYOUT_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(2)) \
  SYNTH_NETLIST_FILES=$(abspath $(1)) OPENROAD_EXE=$(shell command -v laypnr) \
  NUM_CORES=$(PNR_THREADS) CTS_ARGS="$(LAYOUT_CTS_ARGS)"

# Clock tree options. Without a skew limit laypnr skews the tree on purpose
# (about 310 ps here, with the macros early), which costs that much on every
# path into a macro and gives every input a hold violation of the same size.
# 60 ps balanced it to about 11 ps.
LAYOUT_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60

# Warnings of laypnr while the flow reads the constraints, such as an SDC
# query that finds nothing: $(call LAYOUT_SDC_CHECK,LOG_DIR)
LAYOUT_SDC_CHECK = tools/layout_sdc_check.py $(1)

# Routed netlist against RTL: $(call EQUIV_RUN,BUILD,NETLIST,STAGES,OUTDIR)
EQUIV_RUN = EQUIV_THREADS=$(PNR_THREADS) tools/equiv.sh $(1) $(2) $(3) $(4)

# Gate netlist in Poppy, four-state from X, with the platform's cell models
# and no timing: $(call GATE_SIM,NETLIST,TEST,SEED,PLUSARGS)
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = poppy sim -f dv/tb/tb_small_netlist.f $(1) $(ASAP7_CELL_MODELS) --top sph_tb_top \
  --seed $(3) -nospecify --threads 2 +SEED=$(3) +TEST=$(2) $(4)
