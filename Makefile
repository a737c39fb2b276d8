# Wainfleet-HN: lint, elaboration, tests, models and implementation
SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VARIANTS  := sf md
VL        ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

VARIANT_sf := 0
VARIANT_md := 1
ENUM_sf    := wf_pkg::VAR_SF
ENUM_md    := wf_pkg::VAR_MD

# Units with a testbench of their own
UNIT_TESTS := secded fabric regs dir_pipe mem_if tracker md

VL_SIM := $(VL) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique

.PHONY: all ci lint elab test unit-tests top-tests targets model mutants synth pnr clean

all: lint elab test

# Independent checks run side by side, then the top-level tests and the mutants
ci:
	$(MAKE) -j4 lint elab unit-tests
	$(MAKE) top-tests
	$(MAKE) mutants

# Lint: Verilator -Wall and slang on each shipped build
lint: $(VARIANTS:%=lint-%)

lint-%:
	$(VL) --lint-only -Wall rtl/lint.vlt -f rtl/wf_$*.f -f rtl/wf_chk.f --top-module wf_home -GVARIANT=$(VARIANT_$*)
	$(SLANG) -q -f rtl/wf_$*.f -f rtl/wf_chk.f --top wf_home -G VARIANT=$(ENUM_$*)

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab: $(VARIANTS:%=elab-%)

elab-%:
	@mkdir -p $(BUILD)/elab
	VARIANT=$(ENUM_$*) FLIST=rtl/wf_$*.f \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# Tests: unit testbenches, then the top-level suite
test: unit-tests top-tests

unit-tests: $(UNIT_TESTS:%=unit-%)

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VL_SIM) --Mdir $(BUILD)/unit/$*/obj -f dv/unit/$*/$*.f \
	  --top-module tb_wf_$* -o tb > $(BUILD)/unit/$*/build.log 2>&1 || \
	  { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/obj/tb > $(BUILD)/unit/$*/run.log 2>&1; grep "^$*: [0-9]* passed" $(BUILD)/unit/$*/run.log
	@grep -q "^$*: [0-9]* passed, 0 failed" $(BUILD)/unit/$*/run.log

top-tests:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh

# The four performance targets of the requirements, each a top-level test that fails when missed
targets:
	BUILD=$(BUILD) JOBS=$(JOBS) TESTS='target_.*' dv/run_tests.sh

# Protocol and pipeline models, run outside CI
model:
	$(MAKE) -C model

mutants:
	BUILD=$(BUILD) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
