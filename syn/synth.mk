# Synthesis in the OpenROAD flow, timing before placement at both corners, and counts per unit.
# SYNTH_VARIANTS selects the builds (sf, md), SYNTH_TOP one unit instead of wf_home, SYNTH_JOBS
# the runs at a time, and WF_CONFIG=small the small configuration.
SHELL          := /bin/bash
BUILD          ?= build
JOBS           ?= $(shell nproc)
NUM_CORES      ?= $(JOBS)
SYNTH_JOBS     ?= 4
SYNTH_TOP      ?= wf_home
SYNTH_VARIANT  ?= sf
SYNTH_VARIANTS ?= sf md
WF_CONFIG      ?= full

# Units, largest first so that the long runs start first
SYNTH_UNITS_ALL = wf_tracker wf_mem_if wf_dir_pipe wf_dir_pipe_md wf_snoop wf_fab_ingress wf_atomic \
                  wf_regs wf_data_buf wf_evict wf_fab_egress wf_io_order
SYNTH_UNITS_sf  = $(filter-out wf_dir_pipe_md,$(SYNTH_UNITS_ALL))
SYNTH_UNITS_md  = $(filter-out wf_dir_pipe wf_evict,$(SYNTH_UNITS_ALL))
SYNTH_UNITS     = $(SYNTH_UNITS_$(SYNTH_VARIANT))

# Both file lists of a configuration read the same files, and the variant reaches the RTL only
# through the VARIANT parameter. A unit without that parameter therefore elaborates the same in
# both variants, so it is synthesized once, under the name of the first variant that has it.
SYNTH_PER_VARIANT := $(basename $(notdir $(shell grep -l -E '^\s*parameter\b.*\bVARIANT\b' \
                       $(patsubst %,rtl/%.sv,wf_home $(SYNTH_UNITS_ALL)))))
synth_source = $(if $(filter $1,$(SYNTH_PER_VARIANT)),$2,$(firstword \
                 $(foreach variant,sf md,$(if $(filter $1,$(SYNTH_UNITS_$(variant))),$(variant)))))

SYNTH_WORK     = $(abspath $(BUILD))/synth
SYNTH_SUFFIX   = $(if $(filter-out full,$(WF_CONFIG)),_$(WF_CONFIG))
synth_nick     = $1_$(call synth_source,$1,$2)$(SYNTH_SUFFIX)
synth_results  = $(SYNTH_WORK)/results/asap7/$(call synth_nick,$1,$2)/$(or $3,base)
synth_logs     = $(SYNTH_WORK)/logs/asap7/$(call synth_nick,$1,$2)/$(or $3,base)
synth_reports  = $(SYNTH_WORK)/reports/asap7/$(call synth_nick,$1,$2)/$(or $3,base)

# The flow on one design ($1) and variant ($2). Each flow run is serial, because the flow makes
# its Yosys netlist and SDC in one rule with two targets, which a parallel make runs twice at once.
SYNTH_FLOW = --no-print-directory -j 1 -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) \
             WORK_HOME=$(SYNTH_WORK) \
             WF_CONFIG=$(WF_CONFIG) \
             NUM_CORES=$(NUM_CORES)
synth_flow = $(SYNTH_FLOW) DESIGN_NAME=$1 WF_VARIANT=$(call synth_source,$1,$2)

# Settings passed down to our own sub-makes
SYNTH_PASS = BUILD=$(BUILD) WF_CONFIG=$(WF_CONFIG) NUM_CORES=$(NUM_CORES)

.PHONY: synth synth-one synth-units synth-check

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "synth: no flow Makefile in $(FLOW_HOME)"; exit 1; }

# Every variant runs to the end, and the summary names those that failed. The units of both
# variants are listed first, largest first, so the long runs overlap.
synth: synth-check
	@rm -f $(foreach variant,$(SYNTH_VARIANTS),$(call synth_logs,$(SYNTH_TOP),$(variant))/1_4_sta.log)
	@$(MAKE) --no-print-directory -f syn/synth.mk -k -j $(SYNTH_JOBS) $(SYNTH_PASS) \
	  $(if $(filter wf_home,$(SYNTH_TOP)),$(foreach unit,$(SYNTH_UNITS_ALL), \
	    $(foreach variant,$(SYNTH_VARIANTS), \
	      $(if $(filter $(unit),$(SYNTH_UNITS_$(variant))),synth-netlist-$(unit)-$(variant))))) \
	  $(foreach variant,$(SYNTH_VARIANTS),synth-sta-$(SYNTH_TOP)-$(variant)) || true
	@failed=""; \
	$(foreach variant,$(SYNTH_VARIANTS), \
	  summary=$(call synth_logs,$(SYNTH_TOP),$(variant))/1_4_sta.log; \
	  echo; echo "== $(SYNTH_TOP) $(variant)"; \
	  sed -n '/^Design /,$$p' $$summary 2> /dev/null || echo "no timing summary"; \
	  cat $(call synth_reports,$(SYNTH_TOP),$(variant))/synth_units.txt 2> /dev/null || \
	    echo "no unit counts"; \
	  grep -q '^PASS' $$summary 2> /dev/null || failed="$$failed $(variant)";) \
	test -z "$$failed" || { echo "synth: negative setup slack or an error in$$failed"; exit 1; }

# One design and variant: wf_home from its units, or one unit alone
synth-one: synth-check
	@$(MAKE) --no-print-directory -f syn/synth.mk -j $(SYNTH_JOBS) $(SYNTH_PASS) \
	  synth-sta-$(SYNTH_TOP)-$(SYNTH_VARIANT)

# Every unit alone, with its own timing, and a summary of the failures at the end
synth-units: synth-check
	@$(MAKE) --no-print-directory -f syn/synth.mk -k -j $(SYNTH_JOBS) $(SYNTH_PASS) \
	  $(foreach unit,$(SYNTH_UNITS),synth-sta-$(unit)-$(SYNTH_VARIANT)) || \
	  { echo "synth-units: negative setup slack or an error in $(SYNTH_VARIANT)"; exit 1; }

# Unit netlist, the flow's synthesis step. Its output goes to a file beside the flow's logs,
# because several units run at once.
define synth_unit_rules
.PHONY: synth-netlist-$1-$2
ifeq ($(call synth_source,$1,$2),$2)
synth-netlist-$1-$2: synth-check
	@mkdir -p $(call synth_logs,$1,$2)
	@echo "synth: $(call synth_nick,$1,$2) started"
	@$$(MAKE) $(call synth_flow,$1,$2) synth > $(call synth_logs,$1,$2)/synth.out 2>&1 || \
	  { tail -n 20 $(call synth_logs,$1,$2)/synth.out; \
	    echo "synth: $(call synth_nick,$1,$2) failed, see $(call synth_logs,$1,$2)/synth.out"; exit 1; }
	@echo "synth: $(call synth_nick,$1,$2) done"
else
synth-netlist-$1-$2: synth-netlist-$1-$(call synth_source,$1,$2)
endif
endef
$(foreach variant,sf md,$(foreach unit,$(SYNTH_UNITS_$(variant)), \
  $(eval $(call synth_unit_rules,$(unit),$(variant)))))

# The slice's own logic, with every unit a black box, and the join with the unit netlists. The
# glue netlist names each unit by its module, as the unit runs do. The flow reads the first of
# two modules of the same name and drops the second without a word, and it makes a black box of
# a missing module and links a port of the wrong width with a warning only. We stop on all three.
define synth_home_rules
.PHONY: synth-glue-$1 synth-netlist-wf_home-$1
synth-glue-$1: synth-check
	@rm -f $(call synth_results,wf_home,$1,glue)/1_*
	@mkdir -p $(call synth_logs,wf_home,$1,glue)
	@$$(MAKE) $(call synth_flow,wf_home,$1) FLOW_VARIANT=glue SYNTH_BLACKBOXES="$(SYNTH_UNITS_$1)" \
	  SYNTH_CANONICALIZE_TCL=$(abspath syn/glue.tcl) \
	  $(call synth_results,wf_home,$1,glue)/1_2_yosys.v > $(call synth_logs,wf_home,$1,glue)/synth.out 2>&1 || \
	  { tail -n 20 $(call synth_logs,wf_home,$1,glue)/synth.out; echo "synth: glue of wf_home $1 failed"; exit 1; }

synth-netlist-wf_home-$1: synth-glue-$1 $(foreach unit,$(SYNTH_UNITS_$1),synth-netlist-$(unit)-$1)
	@modules=$$$$(cat $(call synth_netlist_files,$1) | sed -n 's/^module \([^ (]*\).*/\1/p' | sort | uniq -d); \
	  test -z "$$$$modules" || { echo "synth: modules defined twice in wf_home $1:" $$$$modules; exit 1; }
	$$(MAKE) $(call synth_flow,wf_home,$1) clean_synth
	$$(MAKE) $(call synth_flow,wf_home,$1) SYNTH_NETLIST_FILES="$(call synth_netlist_files,$1)" synth
	@! grep -E 'does not match net size|instance .* port .* not found|Creating black box' \
	  $(call synth_logs,wf_home,$1)/1_*.log || \
	  { echo "synth: wf_home $1 does not link with its unit netlists"; exit 1; }
endef
synth_netlist_files = $(call synth_results,wf_home,$1,glue)/1_2_yosys.v \
                      $(foreach unit,$(SYNTH_UNITS_$1),$(call synth_results,$(unit),$1)/1_2_yosys.v)
$(foreach variant,sf md,$(eval $(call synth_home_rules,$(variant))))

# Timing and counts on a netlist, in the flow's environment
define synth_sta_rules
.PHONY: synth-sta-$1-$2
ifeq ($(call synth_source,$1,$2),$2)
synth-sta-$1-$2: synth-netlist-$1-$2
	$$(MAKE) $(call synth_flow,$1,$2) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_4_sta
	@test -s $(call synth_reports,$1,$2)/synth_units.txt || { echo "synth: no unit counts written"; exit 1; }
else
synth-sta-$1-$2: synth-sta-$1-$(call synth_source,$1,$2)
endif
endef
$(foreach variant,sf md,$(foreach top,wf_home $(SYNTH_UNITS_$(variant)), \
  $(eval $(call synth_sta_rules,$(top),$(variant)))))
