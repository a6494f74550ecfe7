# Line, branch and cover point coverage

# Keep every generated file its own compile at -O1, because gcc spends hours on
# the top level's two default groups at -Os and the runs are short
VLT_COVERAGE ?= $(VLT_BIN) --coverage-line --coverage-user --x-initial unique --x-assign unique \
  --timescale 1ns/1ps -Wno-lint -Wno-style --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
VLT_COVERAGE_MERGE ?= verilator_coverage
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_TOP_SET ?= quick
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_UNITS ?=

COVERAGE_RUN = python3 dv/coverage/run_coverage.py --vlt "$(VLT_COVERAGE)" --merge "$(VLT_COVERAGE_MERGE)" \
  --build $(COVERAGE_BUILD) --top-set $(COVERAGE_TOP_SET) --build-jobs $(COVERAGE_BUILD_JOBS) \
  $(foreach bench,$(COVERAGE_UNITS),--units $(bench))

.PHONY: coverage coverage-units coverage-top coverage-report

# Build every testbench with coverage, run its tests, merge and report per RTL file
coverage:
	$(COVERAGE_RUN) --jobs $(COVERAGE_JOBS)

# The two halves of coverage, which can run side by side before coverage-report
coverage-units:
	$(COVERAGE_RUN) --jobs $(COVERAGE_JOBS) --part units

coverage-top:
	$(COVERAGE_RUN) --jobs $(COVERAGE_JOBS) --part top

# Merge and report from the coverage files of the last runs of both halves
coverage-report:
	$(COVERAGE_RUN) --report-only
