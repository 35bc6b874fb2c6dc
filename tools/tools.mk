# Commands of the team's own tools, included by the top Makefile

# Synthesis read of the whole design: refuses latches, combinational loops,
# undriven and multiply driven nets
MACROS = fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_MODELS = --ours dv/models/sph_regfile_model.sv \
  $(foreach m,$(MACROS),--ours dv/models/$(m).sv --blackbox $(m))
ELAB_CHECK = gatesyn lint --top sph_top --rules chip --no-latches $(MACRO_MODELS)

# Simulator used for cross-checks of the Verilator runs
SIM_RUN = poppy sim

# Synthesis of one build at the slow corner, with reports in OUTDIR:
# $(SYNTH_RUN) BUILD OUTDIR (exits 1 where setup is not met, nothing was
# timed, a register has no clock or a constraint matched nothing)
SYNTH_THREADS ?= $(shell nproc)
SYNTH_RUN = tools/synth.sh $(SYNTH_THREADS)

# Property testbench in the simulator, which exits nonzero on a failed assertion:
# $(call FORMAL_SIM,FILE_LIST,TOP,SEED)
FORMAL_SIM = poppy sim -f $(1) --top $(2) --seed $(3) +SEED=$(3)

# Layout, equivalence and gate-level simulation for make pnr
include tools/pnr.mk
