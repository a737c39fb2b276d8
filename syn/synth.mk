# Synthesis in the OpenROAD flow, then timing at both corners before placement.
# SYNTH_TOP selects one unit instead of wf_home, SYNTH_VARIANT the build (sf or md).
BUILD         ?= build
JOBS          ?= $(shell nproc)
NUM_CORES     ?= $(JOBS)
SYNTH_TOP     ?= wf_home
SYNTH_VARIANT ?= sf
SYNTH_UNITS   := wf_fab_ingress wf_tracker wf_dir_pipe wf_snoop wf_mem_if wf_data_buf \
                 wf_fab_egress wf_regs

SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) \
             WORK_HOME=$(abspath $(BUILD))/synth \
             DESIGN_NAME=$(SYNTH_TOP) \
             WF_VARIANT=$(SYNTH_VARIANT) \
             NUM_CORES=$(NUM_CORES)

.PHONY: synth synth-units

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_4_sta

# Every unit alone, from the same config, and a summary of the failures at the end
synth-units:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth SYNTH_TOP=$$unit \
	    BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) SYNTH_VARIANT=$(SYNTH_VARIANT) || \
	    failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: negative setup slack or error in$$failed"; exit 1; }
