# Sandpoint-HN build targets. Tool-specific commands live in tools/tools.mk.

BUILDS ?= large small
OUT ?= build/ci
JOBS ?= $(shell nproc)

include tools/tools.mk

.PHONY: all lint format test test-unit test-top elab mutants test-bugs model formal formal-full synth coverage soak clean pnr

all: lint test elab

# Every source file of rtl/ must equal its formatted form
FORMAT = verible-verilog-format --flagfile=rtl/verible_format.flags
RTL_SOURCES = $(sort $(shell find rtl -name '*.sv' -o -name '*.svh'))

lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/sph_$$b.f --top-module sph_top || exit 1; \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/sph_$$b.f --top sph_top || exit 1; \
	done
	@echo "lint: format"; \
	command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }; \
	formatted=$$(mktemp); \
	status=0; \
	for f in $(RTL_SOURCES); do \
	  if ! $(FORMAT) $$f > $$formatted; then \
	    echo "lint: $$f could not be formatted"; \
	    status=1; \
	  elif ! cmp -s $$formatted $$f; then \
	    echo "lint: $$f differs from its formatted form (make format)"; \
	    status=1; \
	  fi; \
	done; \
	rm -f $$formatted; \
	exit $$status

format:
	$(FORMAT) --inplace $(RTL_SOURCES)

test:
	dv/bin/run_tests --out $(OUT) --jobs $(JOBS) --builds "$(BUILDS)"

test-unit:
	dv/bin/run_tests --out $(OUT) --jobs $(JOBS) --builds "$(BUILDS)" --only unit

test-top:
	dv/bin/run_tests --out $(OUT) --jobs $(JOBS) --builds "$(BUILDS)" --only top

# One-line RTL faults of the units whose own testbenches pass
MUTANT_UNITS ?= front sf engine data bi regs io

mutants:
	MUTANT_UNITS="$(MUTANT_UNITS)" MUTANT_JOBS=$(JOBS) dv/bin/mutants run

# Deliberate test bugs of dv/test_bugs.tsv, each caught by its test (outside CI)
test-bugs:
	MUTANT_JOBS=$(JOBS) dv/bin/mutants bugs

# The whole test list with coverage counters, then the gate. The gate also runs
# after a failed test, so the figures are printed either way.
COV_OUT ?= build/coverage

coverage:
	@status=0; \
	dv/bin/run_tests --out $(COV_OUT) --jobs $(JOBS) --builds "$(BUILDS)" --coverage || status=1; \
	dv/bin/coverage_summary $(COV_OUT) || status=1; \
	exit $$status

# Soak (outside CI): each top-level test whose stimulus is random, on both
# builds, from its first run in dv/tests.txt with eight more stimulus seeds and
# eight more initial-state seeds
SOAK_OUT ?= build/soak
SOAK_TESTS ?= random_mix hammer_one_line hammer_fetch_owned credit_exhaustion_snoop retry_resend \
  resend_before_retry reset_mid_traffic throughput_uniform victim_under_load fills_stalled_on_credits \
  atomic_counter io_random_mix io_hammer_one_line io_backpressure io_reset_mid_traffic \
  sf_error_recovery axi_error_responses protocol_errors reset_mid_traffic_apb

soak:
	dv/bin/run_tests --out $(SOAK_OUT) --jobs $(JOBS) --builds "$(BUILDS)" --soak "$(SOAK_TESTS)"

elab:
	@for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB_CHECK) -f rtl/sph_$$b.f || exit 1; \
	done

model:
	$(MAKE) -k -C model

# Proofs of the ingress and its park, the hazard unit, the done-ack table, the
# release stage, the write-back buffer's stash hold and the tracker (its bound
# to a reduced depth), each followed by the same properties as assertions in
# the simulator. Every proof step runs
# at most three sets at once.
FORMAL_OUT ?= build/formal

formal:
	@status=0; \
	formal/run prove formal/ingress/ingress.sby $(FORMAL_OUT) credits fair resend || status=1; \
	formal/run prove formal/ingress/ingress.sby $(FORMAL_OUT) resend_ram park park_ram || status=1; \
	formal/run sim ingress.sim $(FORMAL_OUT)/ingress.sim.log \
	  $(call FORMAL_SIM,formal/ingress/sim.f,sph_ingress_sim_tb,1) || status=1; \
	formal/run sim resend.sim $(FORMAL_OUT)/resend.sim.log \
	  $(call FORMAL_SIM,formal/ingress/sim_resend.f,sph_resend_sim_tb,1) || status=1; \
	formal/run sim resend_ram.sim $(FORMAL_OUT)/resend_ram.sim.log \
	  $(call FORMAL_SIM,formal/ingress/sim_resend_ram.f,sph_resend_sim_tb,1) || status=1; \
	formal/run sim park.sim $(FORMAL_OUT)/park.sim.log \
	  $(call FORMAL_SIM,formal/ingress/sim_park.f,sph_park_sim_tb,1) || status=1; \
	formal/run sim park_ram.sim $(FORMAL_OUT)/park_ram.sim.log \
	  $(call FORMAL_SIM,formal/ingress/sim_park_ram.f,sph_park_sim_tb,1) || status=1; \
	formal/run prove formal/hazard/hazard.sby $(FORMAL_OUT) prove prove4 reach4 || status=1; \
	formal/run prove formal/hazard/hazard.sby $(FORMAL_OUT) reach || status=1; \
	formal/run sim hazard.sim $(FORMAL_OUT)/hazard.sim.log \
	  $(call FORMAL_SIM,formal/hazard/sim.f,sph_hazard_sim_tb,1) || status=1; \
	formal/run sim hazard4.sim $(FORMAL_OUT)/hazard4.sim.log \
	  $(call FORMAL_SIM,formal/hazard/sim4.f,sph_hazard_sim_tb,1) || status=1; \
	formal/run prove formal/done_ack/done_ack.sby $(FORMAL_OUT) prove reach || status=1; \
	formal/run sim done_ack.sim $(FORMAL_OUT)/done_ack.sim.log \
	  $(call FORMAL_SIM,formal/done_ack/sim.f,sph_done_ack_sim_tb,1) || status=1; \
	formal/run prove formal/release/release.sby $(FORMAL_OUT) prove || status=1; \
	formal/run sim release.sim $(FORMAL_OUT)/release.sim.log \
	  $(call FORMAL_SIM,formal/release/sim.f,sph_release_sim_tb,1) || status=1; \
	formal/run prove formal/wb_stash/wb_stash.sby $(FORMAL_OUT) prove || status=1; \
	formal/run sim wb_stash.sim $(FORMAL_OUT)/wb_stash.sim.log \
	  $(call FORMAL_SIM,formal/wb_stash/sim.f,sph_wb_stash_sim_tb,1) || status=1; \
	formal/run prove formal/tracker/tracker.sby $(FORMAL_OUT) invariant bounded || status=1; \
	formal/run sim tracker.sim $(FORMAL_OUT)/tracker.sim.log \
	  $(call FORMAL_SIM,formal/tracker/sim.f,sph_tracker_sim_tb,1) || status=1; \
	exit $$status

# The tracker's hold-time bound at the full depth, which takes longer than CI
# allows, with the invariants it rests on and its covers (outside CI). A last
# segment at the proof's terms is 47 cycles, so the bounded run needs 48 steps.
TRACKER_DEPTH_NEEDED = 48

formal-full:
	@status=0; \
	formal/run prove formal/tracker/tracker.sby $(FORMAL_OUT) invariant reach || status=1; \
	formal/run prove formal/tracker/tracker.sby $(FORMAL_OUT) bound || status=1; \
	formal/run complete formal/tracker/tracker.sby $(FORMAL_OUT) invariant bound \
	  $(TRACKER_DEPTH_NEEDED) || status=1; \
	exit $$status

SYNTH_OUT ?= build/syn

synth:
	@status=0; for b in $(BUILDS); do \
	  echo "synth $$b"; \
	  rm -rf $(SYNTH_OUT)/$$b; mkdir -p $(SYNTH_OUT)/$$b; \
	  $(SYNTH_RUN) $$b $(SYNTH_OUT)/$$b > $(SYNTH_OUT)/$$b/synth.log 2>&1 || status=1; \
	  cat $(SYNTH_OUT)/$$b/summary.txt 2>/dev/null || tail -n 5 $(SYNTH_OUT)/$$b/synth.log; \
	done; exit $$status

# The small build through synthesis, layout, the checks of the layout reports
# and of the router's reads of the constraints, equivalence of the routed
# netlist, and two top-level tests of the synthesized netlist from unknown
# state (outside CI). Every step runs, and the target fails if any of them
# fails.
PNR_OUT ?= build/pnr
PNR_RESULTS = $(PNR_OUT)/flow/results/asap7/sph_small/base
PNR_LOGS = $(PNR_OUT)/flow/logs/asap7/sph_small/base
PNR_TESTS ?= smoke:1 random_mix:7:+CYCLES=3000

pnr:
	@status=0; rm -rf $(PNR_OUT); mkdir -p $(PNR_OUT)/syn $(PNR_OUT)/sim; \
	echo "pnr: synthesis"; \
	$(call PNR_SYNTH,small,$(PNR_OUT)/syn) > $(PNR_OUT)/syn/synth.log 2>&1 || status=1; \
	cat $(PNR_OUT)/syn/summary.txt 2>/dev/null || tail -n 5 $(PNR_OUT)/syn/synth.log; \
	echo "pnr: layout"; \
	$(call LAYOUT_RUN,$(PNR_OUT)/syn/sph_top.v,$(PNR_OUT)/flow) > $(PNR_OUT)/layout.log 2>&1 || \
	  { status=1; tail -n 20 $(PNR_OUT)/layout.log; }; \
	syn/layout_report $(PNR_OUT)/flow > $(PNR_OUT)/layout_summary.txt 2>&1 || status=1; \
	$(call LAYOUT_SDC_CHECK,$(PNR_LOGS)) >> $(PNR_OUT)/layout_summary.txt 2>&1 || status=1; \
	cat $(PNR_OUT)/layout_summary.txt; \
	echo "pnr: equivalence"; \
	$(call EQUIV_RUN,small,$(PNR_RESULTS)/6_final.v,$(PNR_OUT)/syn/stages,$(PNR_OUT)/equiv) || status=1; \
	for run in $(PNR_TESTS); do \
	  test=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; args=$${rest#$$seed}; args=$${args#:}; \
	  log=$(PNR_OUT)/sim/$$test.$$seed.log; \
	  $(call GATE_SIM,$(PNR_OUT)/syn/sph_top.v,$$test,$$seed,$$args) > $$log 2>&1; sim_status=$$?; \
	  if [ $$sim_status -eq 0 ] && grep -q "TEST PASSED" $$log && \
	     grep -q "control outputs known on [1-9][0-9]* cycles" $$log; then \
	    echo "PASS gate-level $$test seed $$seed: $$(grep 'control outputs known' $$log)"; \
	  else \
	    echo "FAIL gate-level $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status

clean:
	rm -rf build
