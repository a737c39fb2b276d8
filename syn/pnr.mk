# Place and route of each unit in the OpenROAD flow, from the synthesis config and SDC
SHELL         := /bin/bash
BUILD         ?= build
NUM_CORES     ?= 2
PNR_VARIANT   ?= sf
PNR_TOP       ?= wf_fab_egress
PNR_MAX_CELLS ?= 40000
WF_CONFIG     ?= full
PNR_UNITS     ?= wf_fab_egress wf_io_order wf_evict wf_data_buf wf_regs wf_atomic wf_fab_ingress \
                 wf_snoop wf_dir_pipe wf_mem_if wf_tracker
PNR_GATE_UNIT ?= wf_fab_egress
PNR_GATE_TB   ?= fabric
PNR_GATE_TESTS ?= random_small

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/config.mk) \
           WORK_HOME=$(abspath $(BUILD))/pnr \
           DESIGN_NAME=$(PNR_TOP) \
           WF_VARIANT=$(PNR_VARIANT) \
           WF_CONFIG=$(WF_CONFIG) \
           NUM_CORES=$(NUM_CORES)
PNR_NICK    = $(PNR_TOP)_$(PNR_VARIANT)$(if $(filter-out full,$(WF_CONFIG)),_$(WF_CONFIG))
PNR_REPORTS = $(abspath $(BUILD))/pnr/reports/asap7/$(PNR_NICK)/base
# Configuration the size check took for a unit, read by the layout and the summary
PNR_TAKEN   = $(abspath $(BUILD))/pnr/taken/$(PNR_TOP)_$(PNR_VARIANT)
PNR_GATE_NETLIST = $(BUILD)/pnr/results/asap7/$(PNR_GATE_UNIT)_$(PNR_VARIANT)/base/1_2_yosys.v

.PHONY: pnr pnr-one pnr-size pnr-layout pnr-gate pnr-synth

# Every unit runs in turn, then the netlist checks, and the summary names what failed
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f syn/pnr.mk pnr-one PNR_TOP=$$unit PNR_VARIANT=$(PNR_VARIANT) \
	    BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_UNITS); do \
	  echo; echo "== $$unit $(PNR_VARIANT)"; \
	  nick=$${unit}_$(PNR_VARIANT); \
	  taken=$$(cat $(abspath $(BUILD))/pnr/taken/$$nick 2> /dev/null); \
	  [ -n "$$taken" ] && [ "$$taken" != full ] && nick=$${nick}_$$taken; \
	  cat $(abspath $(BUILD))/pnr/reports/asap7/$$nick/base/pnr_summary.txt 2> /dev/null || \
	    echo "no layout summary"; \
	done; \
	echo; $(MAKE) --no-print-directory -f syn/pnr.mk pnr-gate PNR_VARIANT=$(PNR_VARIANT) BUILD=$(BUILD) \
	  NUM_CORES=$(NUM_CORES) || failed="$$failed gate-level"; \
	test -z "$$failed" || { echo "pnr: failed in$$failed"; exit 1; }

# One unit: synthesis, a size check, the flow to the end at the configuration the check took, and
# our sign-off check on the result
pnr-one: pnr-size
	$(MAKE) --no-print-directory -f syn/pnr.mk pnr-layout PNR_TOP=$(PNR_TOP) PNR_VARIANT=$(PNR_VARIANT) \
	  BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) WF_CONFIG=$$(cat $(PNR_TAKEN))

pnr-layout:
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=7_check

# A unit past the cell limit at full size is synthesized again at the small configuration and laid
# out at that size. A unit past the limit at the small size stops here.
pnr-size:
	$(MAKE) --no-print-directory -f syn/pnr.mk pnr-synth PNR_TOP=$(PNR_TOP) PNR_VARIANT=$(PNR_VARIANT) \
	  BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) WF_CONFIG=$(WF_CONFIG)
	@mkdir -p $(PNR_REPORTS) $(dir $(PNR_TAKEN))
	@rm -f $(PNR_TAKEN)
	@cells=$$(awk '/cells$$/ && !done { print $$1; done = 1 }' $(PNR_REPORTS)/synth_stat.txt); \
	echo "$(PNR_TOP): $$cells cells after synthesis at the $(WF_CONFIG) configuration"; \
	if [ -n "$$cells" ] && [ "$$cells" -le $(PNR_MAX_CELLS) ]; then \
	  echo "Configuration $(WF_CONFIG), $$cells cells after synthesis" > $(PNR_REPORTS)/pnr_size.txt; \
	  echo $(WF_CONFIG) > $(PNR_TAKEN); \
	elif [ -n "$$cells" ] && [ "$(WF_CONFIG)" = full ]; then \
	  echo "Cells after synthesis: $$cells, above the $(PNR_MAX_CELLS) that route here, so the small" \
	    "configuration is laid out" > $(PNR_REPORTS)/pnr_summary.txt; \
	  cat $(PNR_REPORTS)/pnr_summary.txt; \
	  $(MAKE) --no-print-directory -f syn/pnr.mk pnr-size PNR_TOP=$(PNR_TOP) PNR_VARIANT=$(PNR_VARIANT) \
	    BUILD=$(BUILD) NUM_CORES=$(NUM_CORES) WF_CONFIG=small; \
	else \
	  echo "Cells after synthesis at the $(WF_CONFIG) configuration: $$cells, above the" \
	    "$(PNR_MAX_CELLS) that route here" > $(PNR_REPORTS)/pnr_summary.txt; \
	  cat $(PNR_REPORTS)/pnr_summary.txt; exit 1; \
	fi

# The synthesized netlist of one unit: reset from X in Icarus, then its unit testbench and top-level
# tests in Verilator with the netlist in place of the unit's RTL
pnr-gate:
	$(MAKE) --no-print-directory -f syn/pnr.mk pnr-synth PNR_TOP=$(PNR_GATE_UNIT) PNR_VARIANT=$(PNR_VARIANT) \
	  BUILD=$(BUILD) NUM_CORES=$(NUM_CORES)
	dv/gate/xreset.sh $(PNR_GATE_UNIT) $(PNR_GATE_NETLIST) $(BUILD)/gate
	JOBS=$(NUM_CORES) dv/gate/unit_tb.sh $(PNR_GATE_TB) $(PNR_GATE_UNIT) $(PNR_GATE_NETLIST) $(BUILD)/gate/$(PNR_GATE_TB)
	JOBS=$(NUM_CORES) dv/gate/top_test.sh $(PNR_GATE_UNIT) $(PNR_GATE_NETLIST) $(BUILD)/gate/top $(PNR_GATE_TESTS)

pnr-synth:
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	$(PNR_FLOW) synth
