# Synthesis in the OpenROAD flow, timing before placement at both corners, and counts per unit.
# SYNTH_VARIANTS selects the builds (sf, md), SYNTH_TOP one unit instead of wf_home, and
# WF_CONFIG=small the small configuration.
SHELL         := /bin/bash
BUILD         ?= build
JOBS          ?= $(shell nproc)
NUM_CORES     ?= $(JOBS)
SYNTH_TOP     ?= wf_home
SYNTH_VARIANT ?= sf
SYNTH_VARIANTS ?= sf md
WF_CONFIG     ?= full
SYNTH_UNITS_sf = wf_evict
SYNTH_UNITS   := wf_fab_ingress wf_tracker wf_dir_pipe wf_snoop wf_mem_if wf_data_buf \
                 wf_fab_egress wf_regs wf_atomic wf_io_order $(SYNTH_UNITS_$(SYNTH_VARIANT))

SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) \
             WORK_HOME=$(abspath $(BUILD))/synth \
             DESIGN_NAME=$(SYNTH_TOP) \
             WF_VARIANT=$(SYNTH_VARIANT) \
             WF_CONFIG=$(WF_CONFIG) \
             NUM_CORES=$(NUM_CORES)
SYNTH_NICK    = $(SYNTH_TOP)_$(SYNTH_VARIANT)$(if $(filter-out full,$(WF_CONFIG)),_$(WF_CONFIG))
SYNTH_LOGS    = $(abspath $(BUILD))/synth/logs/asap7/$(SYNTH_NICK)/base
SYNTH_REPORTS = $(abspath $(BUILD))/synth/reports/asap7/$(SYNTH_NICK)/base

.PHONY: synth synth-one synth-units synth-check

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "synth: no flow Makefile in $(FLOW_HOME)"; exit 1; }

# Every variant runs to the end, and the summary names those that failed
synth: synth-check
	@failed=""; \
	for variant in $(SYNTH_VARIANTS); do \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth-one SYNTH_VARIANT=$$variant \
	    SYNTH_TOP=$(SYNTH_TOP) BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) WF_CONFIG=$(WF_CONFIG) || \
	    failed="$$failed $$variant"; \
	done; \
	for variant in $(SYNTH_VARIANTS); do \
	  nick=$(SYNTH_TOP)_$$variant$(if $(filter-out full,$(WF_CONFIG)),_$(WF_CONFIG)); \
	  summary=$(abspath $(BUILD))/synth/logs/asap7/$$nick/base/1_4_sta.log; \
	  echo; echo "== $(SYNTH_TOP) $$variant"; \
	  sed -n '/^Design /,$$p' $$summary 2> /dev/null || echo "no timing summary"; \
	  cat $(abspath $(BUILD))/synth/reports/asap7/$$nick/base/synth_units.txt 2> /dev/null || \
	    echo "no unit counts"; \
	done; \
	test -z "$$failed" || { echo "synth: negative setup slack or an error in$$failed"; exit 1; }

# One variant: the flow's synthesis step, then our timing and counts in its environment
synth-one: synth-check
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_4_sta
	@test -s $(SYNTH_REPORTS)/synth_units.txt || { echo "synth: no unit counts written"; exit 1; }

# Every unit alone, from the same config, and a summary of the failures at the end
synth-units: synth-check
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth-one SYNTH_TOP=$$unit \
	    BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) SYNTH_VARIANT=$(SYNTH_VARIANT) WF_CONFIG=$(WF_CONFIG) || \
	    failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: negative setup slack or error in$$failed"; exit 1; }
