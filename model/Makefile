# Murphi models of the coherence messages and the snoop-filter pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
# Two checker threads; unpacked states run about twice as fast
RUMUR_FLAGS ?= --threads 2 --pack-state off
CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODELS := protocol_one_line protocol protocol_stash protocol_stash_park sf_pipe sf_pipe_done_ack sf_pipe_memory

# The specification's wall-clock limit, in seconds, for every run. A checker
# that reaches it fails.
MODEL_LIMIT ?= 300
# rumur has no hard memory cap of its own, so the shell caps every checker
# (in KiB, 6 GiB)
MODEL_MEMORY ?= 6291456

# What an unfinished run leaves out, printed with its result
LEFT_OUT := every state past those explored, and the liveness check and \
  cover points, which are judged only once every state is known

.PHONY: all clean rumur $(MODELS:%=run-%)
.SECONDARY: $(MODELS:%=$(BUILD)/%.c)

all: $(MODELS:%=run-%)

rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | rumur $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# protocol.m holds the two-line run. The one-line run adds atomics, count
# mode, the free choice of done-ack name and the progress check, and lets two
# agent transactions meet on its line.
$(BUILD)/protocol_one_line.m: protocol.m | $(BUILD)
	sed 's/^  NUM_LINES: 2;/  NUM_LINES: 1;/; s/^  MAX_POINTERS: 3;/  MAX_POINTERS: 1;/; s/^  MAX_IN_FLIGHT: 0;/  MAX_IN_FLIGHT: 2;/; s/^  ONE_PER_LINE: true;/  ONE_PER_LINE: false;/; s/^  NAME_CHOICE: false;/  NAME_CHOICE: true;/; s/^  ATOMICS: false;/  ATOMICS: true;/; s/^  CHECK_PROGRESS: false;/  CHECK_PROGRESS: true;/' $< > $@
	for setting in 'NUM_LINES: 1' 'MAX_POINTERS: 1' 'MAX_IN_FLIGHT: 2' 'ONE_PER_LINE: false' 'NAME_CHOICE: true' 'ATOMICS: true' 'CHECK_PROGRESS: true'; do \
	  grep -q "^  $$setting;" $@ || exit 1; \
	done

# Two one-line runs add stashed I/O writes. protocol_stash has two trackers,
# count mode, atomics and one agent transaction at a time, so that requests
# wait behind a stash. protocol_stash_park has one tracker, three pointers
# and two agent transactions, so that a target's request is parked or
# refused.
STASH_SETTINGS := s/^  NUM_LINES: 2;/  NUM_LINES: 1;/; s/^  ONE_PER_LINE: true;/  ONE_PER_LINE: false;/; s/^  NAME_CHOICE: false;/  NAME_CHOICE: true;/; s/^  CHECK_PROGRESS: false;/  CHECK_PROGRESS: true;/; s/^  STASH: false;/  STASH: true;/
STASH_CHECKS := 'NUM_LINES: 1' 'ONE_PER_LINE: false' 'NAME_CHOICE: true' 'CHECK_PROGRESS: true' 'STASH: true'

$(BUILD)/protocol_stash.m: protocol.m | $(BUILD)
	sed '$(STASH_SETTINGS); s/^  MAX_POINTERS: 3;/  MAX_POINTERS: 1;/; s/^  MAX_IN_FLIGHT: 0;/  MAX_IN_FLIGHT: 1;/; s/^  ATOMICS: false;/  ATOMICS: true;/' $< > $@
	for setting in $(STASH_CHECKS) 'MAX_POINTERS: 1' 'NUM_TRACKERS: 2' 'MAX_IN_FLIGHT: 1' 'ATOMICS: true'; do \
	  grep -q "^  $$setting;" $@ || exit 1; \
	done

$(BUILD)/protocol_stash_park.m: protocol.m | $(BUILD)
	sed '$(STASH_SETTINGS); s/^  NUM_TRACKERS: 2;/  NUM_TRACKERS: 1;/; s/^  MAX_IN_FLIGHT: 0;/  MAX_IN_FLIGHT: 2;/' $< > $@
	for setting in $(STASH_CHECKS) 'MAX_POINTERS: 3' 'NUM_TRACKERS: 1' 'MAX_IN_FLIGHT: 2' 'ATOMICS: false'; do \
	  grep -q "^  $$setting;" $@ || exit 1; \
	done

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
# reports a deadlock as an error. A checker stopped by its time or memory
# limit fails and says how far it got. The checker is kept in make's process
# group, so that stopping make stops the checker as well.
$(MODELS:%=run-%): run-%: $(BUILD)/%
	@echo "checking $*"
	@start=$$(date +%s); \
	( ulimit -v $(MODEL_MEMORY); \
	  /usr/bin/time -f '%M' -o $(BUILD)/$*.mem \
	    timeout --foreground $(MODEL_LIMIT) stdbuf -oL $(BUILD)/$* > $(BUILD)/$*.log 2>&1 ); status=$$?; \
	end=$$(date +%s); \
	memory=$$(tail -n 1 $(BUILD)/$*.mem); \
	echo "$*: $$((end - start)) s, peak memory $$((memory / 1024)) MiB"; \
	if grep -q "No error found" $(BUILD)/$*.log && [ $$status -eq 0 ]; then \
	  grep -E "^\s+[0-9]+ states" $(BUILD)/$*.log | tail -n 1; \
	  echo "$*: passed"; \
	  exit 0; \
	fi; \
	explored=$$(grep -oE "[0-9]+ states explored" $(BUILD)/$*.log | tail -n 1); \
	if grep -q "out of memory" $(BUILD)/$*.log; then \
	  echo "$*: FAILED, not finished: out of memory at $(MODEL_MEMORY) KiB after $$explored"; \
	elif [ $$status -eq 124 ]; then \
	  echo "$*: FAILED, not finished: past $(MODEL_LIMIT) s after $$explored"; \
	else \
	  grep -A 2 "error trace for" $(BUILD)/$*.log; \
	  echo "$*: FAILED, trace in $(BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	echo "$*: left out: $(LEFT_OUT)"; \
	exit 1

clean:
	rm -f $(MODELS:%=$(BUILD)/%) $(MODELS:%=$(BUILD)/%.c) $(MODELS:%=$(BUILD)/%.log) \
	  $(MODELS:%=$(BUILD)/%.mem) $(BUILD)/protocol_one_line.m $(BUILD)/protocol_stash.m \
	  $(BUILD)/protocol_stash_park.m \
	  $(BUILD)/sf_pipe_done_ack.m $(BUILD)/sf_pipe_memory.m
