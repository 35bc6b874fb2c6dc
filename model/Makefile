# Murphi models of the coherence messages and the snoop-filter pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODELS := protocol sf_pipe

.PHONY: all clean rumur $(MODELS:%=run-%)
.SECONDARY: $(MODELS:%=$(BUILD)/%.c)

all: $(MODELS:%=run-%)

rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | rumur $(BUILD)
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model passes only when the checker exits cleanly and says so; rumur
# reports a deadlock as an error.
$(MODELS:%=run-%): run-%: $(BUILD)/%
	@echo "checking $*"
	@start=$$(date +%s); \
	$(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E "^\s+[0-9]+ states" $(BUILD)/$*.log | tail -n 1; \
	echo "$*: $$((end - start)) s"; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -A 2 "error trace for" $(BUILD)/$*.log; \
	  echo "$*: FAILED, trace in $(BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "$*: passed"

clean:
	rm -f $(MODELS:%=$(BUILD)/%) $(MODELS:%=$(BUILD)/%.c) $(MODELS:%=$(BUILD)/%.log)
