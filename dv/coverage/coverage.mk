# Line, branch and cover point coverage

# Keep every generated file its own compile at -O1, because gcc spends hours on
# the top level's two default groups at -Os and the runs are short
VLT_COVERAGE ?= $(VLT_BIN) --coverage-line --coverage-user --x-initial unique --x-assign unique \
  --timescale 1ns/1ps -Wno-lint -Wno-style --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
VLT_COVERAGE_MERGE ?= verilator_coverage
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_TOP_SET ?= quick

.PHONY: coverage coverage-report

# Build every testbench with coverage, run its tests, merge and report per RTL file
coverage:
	python3 dv/coverage/run_coverage.py --vlt "$(VLT_COVERAGE)" --merge "$(VLT_COVERAGE_MERGE)" \
	  --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) --top-set $(COVERAGE_TOP_SET)

# Report again from the coverage files of the last run
coverage-report:
	python3 dv/coverage/run_coverage.py --vlt "$(VLT_COVERAGE)" --merge "$(VLT_COVERAGE_MERGE)" \
	  --build $(COVERAGE_BUILD) --report-only
