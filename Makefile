# Iisalmi-J2K build and test entry points

SHELL := /bin/bash
.DEFAULT_GOAL := test
BUILD ?= build

include tools/tools.mk
include $(wildcard formal/formal.mk)
include $(wildcard dv/coverage/coverage.mk)
include tools/flow.mk

TEST_TARGETS :=
MODEL_TARGETS :=
LINT_FILELISTS := rtl/ij2_top.f

include $(wildcard dv/*/test.mk)
include $(wildcard dv/*/model.mk)

.PHONY: test lint $(LINT_TARGETS) elab model synth pnr budgets clean list-tests build-check mutants mutants-equiv

MUTANT_JOBS ?= 4
TOP_JOBS ?= 4
ACCEPT_JOBS ?= 4
TOP_SIMULATORS ?= sim,verilator

list-tests:
	@echo $(TEST_TARGETS)

test: $(TEST_TARGETS)
	@echo "all test targets finished: $(TEST_TARGETS)"

model: $(MODEL_TARGETS)
	@echo "all models finished: $(MODEL_TARGETS)"

# Lint every shipped file list with both linters, LINT_JOBS lists at a time, the top level first
LINT_JOBS ?= 1
LINT_TARGETS := $(addprefix lint-,$(basename $(notdir $(LINT_FILELISTS))))

lint:
	@$(MAKE) --no-print-directory -j $(LINT_JOBS) -O $(LINT_TARGETS)
	@echo "lint: clean"

$(LINT_TARGETS): lint-%:
	@start=$$(date +%s); top=$*; list=rtl/$*.f; \
	models=""; if [ $$top = ij2_top ]; then models="-f rtl/ij2_macros.f"; fi; \
	echo "lint: $$top, first linter"; \
	$(VLT_LINT) lint/waivers.vlt -f $$list $$models --top-module $$top && \
	echo "lint: $$top, second linter" && \
	$(SLANG) -q -f $$list $$models --top $$top && \
	echo "lint: $$top clean in $$(( $$(date +%s) - start )) s"

# Elaborate the whole design with the synthesis reader
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) --top ij2_top $(ELAB_TRUSTED) -f rtl/ij2_top.f
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Synthesize the full-size design at the slow corner; fails on a missed clock
synth:
	@$(call SYNTH_BLOCK,top)

# Run the netlist tests on the netlist of make synth, then lay out, time and prove every unit.
# Every part runs even when an earlier one failed, and the failures are listed at the end.
pnr:
	@failed=""; \
	$(MAKE) --no-print-directory netlist-check || failed="$$failed netlist-check"; \
	$(MAKE) --no-print-directory netlist-top || failed="$$failed netlist-top"; \
	$(MAKE) --no-print-directory pnr-units || failed="$$failed pnr-units"; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: both netlist tests passed, and every unit is routed, clean, timed and proved"

# Check that the unit port budgets of the constraints add up at every border between units
budgets:
	python3 syn/check_budgets.py

# Check that the whole design still builds, without lint rules
CHECK_TOP ?= ij2_top
CHECK_FILES ?= -f rtl/ij2_top.f
build-check:
	$(SIM_BUILD_CHECK) +incdir+rtl/include $(CHECK_FILES) -f rtl/ij2_macros.f --top $(CHECK_TOP)

# Run the mutant table against the unit tests
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Check the listed survivors' units against the original for equivalence, outside CI for time
mutants-equiv:
	python3 dv/mutants/run.py --listed --prove --jobs 1

clean:
	rm -rf $(BUILD)
