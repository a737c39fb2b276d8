# Wainfleet-HN: lint, elaboration, tests, models and implementation
SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
TOP_JOBS  ?= $(JOBS)
VARIANTS  := sf md
VL        ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

VARIANT_sf := 0
VARIANT_md := 1
ENUM_sf    := wf_pkg::VAR_SF
ENUM_md    := wf_pkg::VAR_MD

# Units with a testbench of their own
UNIT_TESTS := secded fabric regs dir_pipe mem_if tracker data_buf atomic io_order md

# Parallel recipes in make ci, each compiling with two jobs
CI_SLOTS  ?= $(shell nproc)

.PHONY: all ci ci-times lint lint-small elab elab-small test test-small unit-tests ref-model-selftest top-tests coverage targets model formal mutants mutants-run mutants-eqy synth synth-units pnr clean

all: lint elab test

# The checks of make ci, side by side. Coverage merges what the tests leave behind, so it waits for
# them. The two top-level builds head the longest chain (build, tests, coverage), so they share one
# compile job per core, and the MD build takes over those of SF once SF is built. Make hands out its
# slots in the order of the goals and prerequisites, so the top-level tests come first. The mutants
# build one testbench per unit and take their compile jobs and runs from the slots that the other
# checks leave free. The read-ordering proof, whose cover tasks take longest of the formal jobs,
# starts beside the top-level tests. With -k a failing check does not stop the others, and the run
# still fails.
CI_CHECKS ?= top-tests formal-wf_mem_order test mutants formal lint elab coverage

ci:
	$(MAKE) -k -j$(CI_SLOTS) -Orecurse --no-print-directory JOBS=2 TOP_JOBS=$(CI_SLOTS) $(CI_CHECKS)

# The parts of make ci one after another, each with its wall and CPU time
ci-times:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/ci_times.sh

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

# Small configuration (rtl/cfg/), outside CI: lint and elaboration of both variants, and the
# top-level tests of dv/tests/small.list, built and logged in $(BUILD)/top_small
SMALL_TESTS = $(shell grep -v -e '^\#' -e '^$$' dv/tests/small.list | paste -sd'|')

lint-small: $(VARIANTS:%=lint-small-%)

lint-small-%:
	$(VL) --lint-only -Wall rtl/lint.vlt -f rtl/cfg/wf_$*_small.f -f rtl/wf_chk.f --top-module wf_home -GVARIANT=$(VARIANT_$*)
	$(SLANG) -q -f rtl/cfg/wf_$*_small.f -f rtl/wf_chk.f --top wf_home -G VARIANT=$(ENUM_$*)

elab-small: $(VARIANTS:%=elab-small-%)

elab-small-%:
	@mkdir -p $(BUILD)/elab
	VARIANT=$(ENUM_$*) FLIST=rtl/cfg/wf_$*_small.f \
	  $(YOSYS) -q -l $(BUILD)/elab/$*_small.log -c syn/elab.tcl

test-small: lint-small
	BUILD=$(BUILD) WF_CONFIG=small JOBS=$(TOP_JOBS) TESTS='$(SMALL_TESTS)' dv/run_tests.sh

# Tests: unit testbenches, then the top-level suite
test: top-tests unit-tests ref-model-selftest

unit-tests: $(UNIT_TESTS:%=unit-%)

# The reference model on its own, against hand-written message sequences
ref-model-selftest:
	@mkdir -p $(BUILD)/selftest
	JOBS=$(JOBS) dv/build_tb.sh $(BUILD)/selftest/obj rtl/wf_cfg_pkg.sv rtl/wf_pkg.sv dv/tb/wf_tb_pkg.sv dv/tb/wf_tb_ref_model.sv \
	  dv/tb/tb_ref_model_selftest.sv --top-module tb_ref_model_selftest \
	  > $(BUILD)/selftest/build.log 2>&1 || { tail -30 $(BUILD)/selftest/build.log; exit 1; }
	$(BUILD)/selftest/obj/tb > $(BUILD)/selftest/run.log 2>&1; grep '^RESULT' $(BUILD)/selftest/run.log
	@grep -q '^RESULT ref_model_selftest PASS' $(BUILD)/selftest/run.log

build-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	JOBS=$(JOBS) dv/build_tb.sh $(BUILD)/unit/$*/obj --coverage-line dv/coverage/tb.vlt -f dv/unit/$*/$*.f --top-module tb_wf_$* \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }

define run-unit
@rm -f $(BUILD)/unit/$*/coverage.dat
$(BUILD)/unit/$*/obj/tb +verilator+coverage+file+$(BUILD)/unit/$*/coverage.dat > $(BUILD)/unit/$*/run.log 2>&1; grep "^$*: [0-9]* passed" $(BUILD)/unit/$*/run.log
@grep -q "^$*: [0-9]* passed, 0 failed" $(BUILD)/unit/$*/run.log
endef

unit-%: build-unit-%
	$(run-unit)

run-unit-%:
	$(run-unit)

top-tests:
	BUILD=$(BUILD) JOBS=$(TOP_JOBS) dv/run_tests.sh

# Line and branch coverage of rtl/ and the cover bins of the testbench, merged from the data that
# make test leaves in $(BUILD). Listed after test, as in make ci, it waits for the tests.
coverage: $(filter test unit-tests top-tests,$(MAKECMDGOALS))
	BUILD=$(BUILD) UNITS='$(UNIT_TESTS)' dv/coverage/report.sh

# The four performance targets of the requirements, each a top-level test that fails when missed
targets:
	BUILD=$(BUILD) JOBS=$(TOP_JOBS) TESTS='target_.*' dv/run_tests.sh

# Protocol and pipeline models, run outside CI
model:
	$(MAKE) -C model

# Formal proofs, one SymbiYosys job per file in formal/. A job passes only if every task in it
# reports PASS, so a failure, error, time-out or undecided result fails the target. The tasks of a
# job run side by side on the slots of make's job pool, or on every core when make runs alone.
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

formal: $(FORMAL_JOBS:%=formal-%)

formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby \
	  > $(abspath $(BUILD))/formal/$*.log 2>&1 || { grep "DONE (\|error" $(abspath $(BUILD))/formal/$*.log; exit 1; }
	@grep "DONE (" $(BUILD)/formal/$*.log
	@! grep "DONE (" $(BUILD)/formal/$*.log | grep -v "DONE (PASS"

# Planted faults run against their tests, and the equivalence proofs of those that no test can kill
mutants: mutants-run mutants-eqy

mutants-run:
	BUILD=$(BUILD) dv/mutants/run.sh

mutants-eqy:
	BUILD=$(BUILD) dv/mutants/eqy.sh

# Full-size synthesis of both variants and the timing before placement (outside CI)
synth synth-units:
	$(MAKE) --no-print-directory -f syn/synth.mk $@ BUILD=$(BUILD) JOBS=$(JOBS)

# Place and route unit by unit, and the checks on a synthesized netlist (outside CI)
pnr:
	$(MAKE) --no-print-directory -f syn/pnr.mk pnr BUILD=$(BUILD)

clean:
	rm -rf $(BUILD)
