# Murphi models of the coherence messages and the snoop-filter pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
# Two checker threads; unpacked states run about twice as fast in 0.5 GB
RUMUR_FLAGS ?= --threads 2 --pack-state off
CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODELS := protocol protocol_table_full sf_pipe sf_pipe_done_ack sf_pipe_memory
# A checker that runs longer than this fails, and its model must be cut down
MODEL_LIMIT ?= 300

.PHONY: all clean rumur $(MODELS:%=run-%)
.SECONDARY: $(MODELS:%=$(BUILD)/%.c)

all: $(MODELS:%=run-%)

rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | rumur $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# The message model again, with the other line holding the done-ack table
$(BUILD)/protocol_table_full.m: protocol.m | $(BUILD)
	sed 's/^  OTHER_LINE_HOLDS_ENTRIES: false;/  OTHER_LINE_HOLDS_ENTRIES: true;/' $< > $@
	grep -q '^  OTHER_LINE_HOLDS_ENTRIES: true;' $@

# The pipeline model again, once with completions held for their done-ack
# and once with write-backs and speculative reads, both without errors
$(BUILD)/sf_pipe_done_ack.m: sf_pipe.m | $(BUILD)
	sed 's/^  ERRORS: true;/  ERRORS: false;/; s/^  DONE_ACK_HOLD: false;/  DONE_ACK_HOLD: true;/' $< > $@
	grep -q '^  DONE_ACK_HOLD: true;' $@ && grep -q '^  ERRORS: false;' $@

$(BUILD)/sf_pipe_memory.m: sf_pipe.m | $(BUILD)
	sed 's/^  ERRORS: true;/  ERRORS: false;/; s/^  MEMORY_SIDE: 0;/  MEMORY_SIDE: 1;/' $< > $@
	grep -q '^  MEMORY_SIDE: 1;' $@ && grep -q '^  ERRORS: false;' $@

$(BUILD)/%.c: $(BUILD)/%.m | rumur
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model passes only when the checker exits cleanly and says so; rumur
# reports a deadlock as an error.
$(MODELS:%=run-%): run-%: $(BUILD)/%
	@echo "checking $*"
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E "^\s+[0-9]+ states" $(BUILD)/$*.log | tail -n 1; \
	echo "$*: $$((end - start)) s"; \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAILED, past $(MODEL_LIMIT) s"; \
	  exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -A 2 "error trace for" $(BUILD)/$*.log; \
	  echo "$*: FAILED, trace in $(BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "$*: passed"

clean:
	rm -f $(MODELS:%=$(BUILD)/%) $(MODELS:%=$(BUILD)/%.c) $(MODELS:%=$(BUILD)/%.log) \
	  $(BUILD)/protocol_table_full.m $(BUILD)/sf_pipe_done_ack.m $(BUILD)/sf_pipe_memory.m
