# Shared primitive tests

PRIMS_BUILD := $(BUILD)/prims
PRIMS_FILES := -f rtl/ij2_prims.f dv/common/ij2_vr_chk.sv dv/prims/ij2_fifo_chk.sv

# name, top, extra options
PRIMS_RUNS := \
  fifo:tb_fifo: \
  fifo_random_start:tb_fifo:random \
  secded:tb_secded: \
  vote:tb_vote: \
  port_slice:tb_port_slice: \
  rst_sync:tb_rst_sync: \
  crc32:tb_crc32: \
  ram:tb_ram:

.PHONY: test-prims
test-prims:
	@mkdir -p $(PRIMS_BUILD); passed=0; failed=0; \
	for run in $(PRIMS_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; mode=$${rest#*:}; \
	  extra=""; \
	  if [ "$$mode" = random ]; then extra="$(call SIM_RANDOM_START,7,ij2_fifo)"; fi; \
	  echo "test-prims: $$name"; \
	  if $(SIM) $(PRIMS_FILES) dv/prims/$$top.sv --top $$top $(call SIM_SEED,1) $$extra \
	      > $(PRIMS_BUILD)/$$name.log 2>&1 && grep -q "^$$top: [0-9]* passed, 0 failed" $(PRIMS_BUILD)/$$name.log; then \
	    passed=$$((passed + 1)); grep "^$$top: [0-9]* passed" $(PRIMS_BUILD)/$$name.log; \
	  else \
	    failed=$$((failed + 1)); echo "test-prims: $$name FAILED, see $(PRIMS_BUILD)/$$name.log"; \
	    tail -n 20 $(PRIMS_BUILD)/$$name.log; \
	  fi; \
	done; \
	echo "test-prims: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-prims

# the same testbenches built by the coverage simulator
PRIMS_VLT_TOPS := tb_fifo tb_secded tb_vote tb_port_slice tb_rst_sync tb_crc32 tb_ram

.PHONY: test-prims-vlt
test-prims-vlt:
	@mkdir -p $(PRIMS_BUILD); passed=0; failed=0; \
	for top in $(PRIMS_VLT_TOPS); do \
	  echo "test-prims-vlt: $$top"; \
	  if $(VLT_BIN) --top-module $$top $(PRIMS_FILES) dv/prims/$$top.sv -Mdir $(PRIMS_BUILD)/vlt_$$top \
	      > $(PRIMS_BUILD)/vlt_$$top.build.log 2>&1 && \
	     $(PRIMS_BUILD)/vlt_$$top/V$$top > $(PRIMS_BUILD)/vlt_$$top.log 2>&1 && \
	     grep -q "^$$top: [0-9]* passed, 0 failed" $(PRIMS_BUILD)/vlt_$$top.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "test-prims-vlt: $$top FAILED, see $(PRIMS_BUILD)/vlt_$$top.log"; \
	  fi; \
	done; \
	echo "test-prims-vlt: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The primitives have no top of their own, so each of these tops is linted in turn; together
# they reach every module of the list.
PRIMS_LINT_TOPS := ij2_event_queue ij2_fifo_vote ij2_reg_slice ij2_vote_word ij2_ram_secded \
  ij2_crc32 ij2_rst_sync

.PHONY: lint-ij2_prims
lint-ij2_prims:
	@start=$$(date +%s); \
	for top in $(PRIMS_LINT_TOPS); do \
	  echo "lint: $$top, first linter"; \
	  $(VLT_LINT) lint/waivers.vlt -f rtl/ij2_prims.f --top-module $$top || exit 1; \
	  echo "lint: $$top, second linter"; \
	  $(SLANG) -q -f rtl/ij2_prims.f --top $$top || exit 1; \
	done; \
	echo "lint: ij2_prims clean in $$(( $$(date +%s) - start )) s"
