# Coefficient store tests

CSTORE_BUILD := $(BUILD)/cstore
CSTORE_FILES := -f rtl/ij2_cstore.f dv/common/ij2_client_mem.sv dv/common/ij2_vr_chk.sv \
  dv/cstore/ij2_cstore_chk.sv dv/cstore/tb_cstore.sv

# name:seed:options (commas stand for spaces)
CSTORE_RUNS := \
  directed:1:+tiles=6,+rate \
  backpressure:2:+tiles=10,+slot_offset=16,+desc_ready_pct=40,+ev_ready_pct=30,+ij2_mem_ready_pct=50 \
  random_start:3:+tiles=8,random \
  write_errors:4:+tiles=12,+ij2_mem_werr_ppm=20000,+werr_any \
  options:5:+tiles=14,+options \
  options_backpressure:6:+tiles=10,+options,+slot_offset=16,+desc_ready_pct=40,+ij2_mem_ready_pct=50,random \
  options_write_errors:7:+tiles=10,+options,+ij2_mem_werr_ppm=20000,+werr_any \
  model:8:+model=$(CSTORE_BUILD)/model.txt,+desc_ready_pct=70 \
  upset_single:9:+tiles=4,+upset=1 \
  upset_double:10:+tiles=4,+upset=2,+ev_ready_pct=50 \
  summary_single:11:+tiles=4,+col_upset=1 \
  summary_double:12:+tiles=4,+col_upset=2,+desc_ready_pct=60 \
  vote_single:13:+tiles=4,+vote_upset,+ev_ready_pct=70 \
  vote_context:14:+tiles=4,+vote_unc=ctx,+ev_ready_pct=40 \
  vote_geometry:15:+tiles=4,+vote_unc=geom,+desc_ready_pct=60

.PHONY: test-cstore
test-cstore:
	@mkdir -p $(CSTORE_BUILD); passed=0; failed=0; \
	python3 dv/cstore/cstore_cases.py --seed 1 --count 12 --out $(CSTORE_BUILD)/model.txt || \
	  failed=$$((failed + 1)); \
	for run in $(CSTORE_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; \
	  opts=$$(echo $${rest#*:} | tr ',' ' '); extra=""; \
	  case " $$opts " in *" random "*) opts=$${opts/random/}; \
	    extra="$(call SIM_RANDOM_START,$$seed,ij2_cstore)";; esac; \
	  echo "test-cstore: $$name (seed $$seed)"; \
	  if $(SIM) $(CSTORE_FILES) --top tb_cstore $(call SIM_SEED,$$seed) $$extra $$opts \
	      > $(CSTORE_BUILD)/$$name.log 2>&1 && \
	      grep -q "^tb_cstore: [0-9]* passed, 0 failed" $(CSTORE_BUILD)/$$name.log; then \
	    passed=$$((passed + 1)); grep "^tb_cstore: [0-9]* passed" $(CSTORE_BUILD)/$$name.log; \
	  else \
	    failed=$$((failed + 1)); echo "test-cstore: $$name FAILED, see $(CSTORE_BUILD)/$$name.log"; \
	    grep -m 10 "ERROR\|rror" $(CSTORE_BUILD)/$$name.log; tail -n 3 $(CSTORE_BUILD)/$$name.log; \
	  fi; \
	done; \
	echo "test-cstore: $$passed passed, $$failed failed"; \
	sed 's/^/test-cstore: known issue: /' dv/cstore/KNOWN_ISSUES; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-cstore
LINT_FILELISTS += rtl/ij2_cstore.f
