# Model checking of the coherence protocol and the directory pipeline with rumur
SHELL  := /bin/bash
OUT    ?= ../build/model
RUMUR  ?= rumur
CC     ?= cc
CFLAGS ?= -O2 -mcx16
# seconds a checker may run
LIMIT  ?= 300

# A run is a model followed by the constants it overrides
protocol_line  := wf_protocol LINE_COUNT=1 IO_AGENTS=1 IO_AGENTS_CACHE=true IO_READS=true \
                  IO_PARTIAL_WRITES=true ATOMICS=true INJECT_DIRECTORY_ERROR=true \
                  MAX_REQUESTS=3 TRACK_FOUND_STATE=true
protocol_evict := wf_protocol LINE_COUNT=2 IO_AGENTS=0 ATOMICS=false \
                  INJECT_DIRECTORY_ERROR=false MAX_REQUESTS=2
protocol_io    := wf_protocol LINE_COUNT=2 IO_AGENTS=2 IO_AGENTS_CACHE=false IO_READS=false \
                  IO_PARTIAL_WRITES=false ATOMICS=false INJECT_DIRECTORY_ERROR=false \
                  MAX_REQUESTS=4
# two lines with every request type, for the coverage plan's never-rules and invariants
protocol_cover := wf_protocol LINE_COUNT=2 IO_AGENTS=1 IO_AGENTS_CACHE=true IO_READS=true \
                  IO_PARTIAL_WRITES=false ATOMICS=true INJECT_DIRECTORY_ERROR=false \
                  MAX_REQUESTS=2 TRACK_FOUND_STATE=true
# the liveness proof of this run alone takes about a quarter of an hour
$(OUT)/protocol_cover.pass: LIMIT := 2400
pipe_sets      := wf_dir_pipe SET_COUNT=2 WAY_COUNT=1 LINE_COUNT=3 SET0_LINES=2
pipe_ways      := wf_dir_pipe SET_COUNT=1 WAY_COUNT=2 LINE_COUNT=3 SET0_LINES=3
# the same with D1 copying the newest queued row instead of drained rows
pipe_sets_copy := $(pipe_sets) D1_COPIES_QUEUED_ROW=true DRAIN_VISIBLE_CYCLES=0
pipe_ways_copy := $(pipe_ways) D1_COPIES_QUEUED_ROW=true DRAIN_VISIBLE_CYCLES=0

RUNS := protocol_line protocol_evict protocol_io protocol_cover protocol_upgrade pipe_sets pipe_ways \
        pipe_sets_copy pipe_ways_copy

# Each fault run undoes one fix and must end with the error named after it
protocol_small := wf_protocol LINE_COUNT=1 IO_AGENTS=0 ATOMICS=false \
                  INJECT_DIRECTORY_ERROR=false MAX_REQUESTS=3

# chains of three caching requests on one line with the directory error, for the UpgAck to an
# Upgrade from the recorded owner (two lines with evictions check it in protocol_evict)
protocol_upgrade := wf_protocol LINE_COUNT=1 IO_AGENTS=0 ATOMICS=false \
                    INJECT_DIRECTORY_ERROR=true MAX_REQUESTS=3

fault_fwd_shared_wait  := $(protocol_small) FWD_SHARED_WAITS_OWNER=false
fault_hold_reads       := $(protocol_evict) HOLD_READS_BEHIND_EVICTION=false
fault_mark_speculative := $(protocol_evict) MARK_SPECULATIVE_ON_EVICT=false
fault_victim_clean     := $(protocol_line) VICTIM_CLEAN_AFTER_PULL=false
fault_io_link_order    := $(protocol_io) LINK_IO_IN_SEQUENCE=false
fault_drain_visible    := $(pipe_sets) DRAIN_VISIBLE_CYCLES=0
fault_copy_without_d3  := $(pipe_sets_copy) D1_COPY_TAKES_D3=false
fault_busy_forward     := $(pipe_ways) D3_FORWARD_TO_BUSY=false
fault_evict_forward    := $(pipe_ways) D3_FORWARD_TO_EVICT_COMPARE=false
fault_wake_in_flight   := $(pipe_sets) WAKE_IN_FLIGHT=false
# not a fix undone but a non-conforming owner, which shows that the UpgAck check can fire
fault_owner_upgrade    := $(protocol_small) OWNER_SENDS_UPGRADE=true

expect_fault_fwd_shared_wait  := read returns stale data
expect_fault_hold_reads       := read returns stale data
expect_fault_mark_speculative := read returns stale data
expect_fault_victim_clean     := read returns stale data
expect_fault_io_link_order    := deadlock
expect_fault_drain_visible    := D2 merged a stale row
expect_fault_copy_without_d3  := D2 merged a row older than the directory
expect_fault_busy_forward     := back-invalidation of a line in its own transaction
expect_fault_evict_forward    := lookup misses an eviction in flight
expect_fault_wake_in_flight   := a parked lookup has something left to wake it
expect_fault_owner_upgrade    := no UpgAck answers an Upgrade from the recorded owner

FAULTS := fault_fwd_shared_wait fault_hold_reads fault_mark_speculative fault_victim_clean \
          fault_io_link_order fault_drain_visible fault_copy_without_d3 fault_busy_forward \
          fault_evict_forward fault_wake_in_flight fault_owner_upgrade

.PHONY: model faults clean
.SECONDARY:
.DELETE_ON_ERROR:

model: $(RUNS:%=$(OUT)/%.pass)

faults: $(FAULTS:%=$(OUT)/%.caught)

$(OUT):
	mkdir -p $@

name = $(firstword $(subst =, ,$(1)))
setting = $(lastword $(subst =, ,$(1)))

# Model source with the run's constants set, each one checked
define variant
$(OUT)/$(1).m: $(firstword $($(1))).m Makefile | $(OUT)
	sed $(foreach kv,$(wordlist 2,99,$($(1))),-e 's/^  $(call name,$(kv)):.*;/  $(call name,$(kv)): $(call setting,$(kv));/') $$< > $$@
	@for kv in $(wordlist 2,99,$($(1))); do \
	  grep -q "^  $$$${kv%%=*}: $$$${kv#*=};" $$@ || { echo "$(1): no constant $$$${kv%%=*}"; exit 1; }; \
	done
endef
$(foreach run,$(RUNS) $(FAULTS),$(eval $(call variant,$(run))))

# One thread makes a fault run's counterexample the same every time
$(FAULTS:%=$(OUT)/%): RUMUR_FLAGS := --threads 1

$(OUT)/%: $(OUT)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

# A run passes when rumur finds no error within the limit
$(OUT)/%.pass: $(OUT)/%
	@start=$$(date +%s); timeout $(LIMIT) $< > $<.log 2>&1; rc=$$?; end=$$(date +%s); \
	grep -E 'states, .* rules fired' $<.log; \
	if [ $$rc -eq 124 ]; then echo "$*: FAILED, over $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ]; then grep -A2 'error trace for' $<.log; echo "$*: FAILED, see $<.log"; exit 1; fi; \
	echo "$*: passed in $$((end - start)) s"; touch $@

# A fault run passes when rumur reports the expected error
$(OUT)/%.caught: $(OUT)/%
	@timeout $(LIMIT) $< > $<.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] || ! grep -q '$(expect_$*)' $<.log; then \
	  echo "$*: FAILED, expected '$(expect_$*)', see $<.log"; exit 1; fi; \
	grep -A2 'error trace for' $<.log | tail -1; echo "$*: caught"; touch $@

clean:
	rm -rf $(OUT)
