# DWT unit tests

DWT_BUILD := $(BUILD)/dwt
DWT_FILES := -f rtl/ij2_dwt.f dv/common/ij2_client_mem.sv dv/common/ij2_vr_chk.sv \
  dv/dwt/ij2_dwt_chk.sv dv/dwt/tb_dwt.sv

# name:case set:seed:options (commas stand for spaces)
DWT_RUNS := \
  edge:edge:1: \
  random:random:1: \
  backpressure:random:2:+ready_pct=60,+ev_ready_pct=40,random \
  wide:wide:3: \
  bands:bands:11:+ij2_mem_ready_pct=50,+ij2_mem_gap_pct=30,+ready_pct=90 \
  errors:errors:4:+ev_ready_pct=30 \
  throughput:throughput:5:+speed \
  upset_single:upset:6:+upset=1 \
  upset_double:upset:7:+upset=2,+ev_ready_pct=50 \
  lb_upset_single:upset:9:+lb_upset=1 \
  lb_upset_double:upset:10:+lb_upset=2,+ready_pct=70 \
  reset:random:8:+reset_case=2,+ready_pct=80 \
  edge97:edge97:12: \
  random97:random97:13: \
  backpressure97:random97:14:+ready_pct=60,+ev_ready_pct=40,random \
  wide97:wide97:15: \
  mixed:mixed:16:+ij2_mem_ready_pct=70,+ready_pct=85 \
  throughput97:throughput97:17:+speed \
  upset97_single:upset97:18:+upset=1 \
  lb_upset97_single:upset97:19:+lb_upset=1 \
  lb_upset97_double:upset97:20:+lb_upset=2,+ready_pct=70 \
  reset97:random97:21:+reset_case=2,+ready_pct=80 \
  vote_single:random:22:+vote_upset,+ready_pct=80 \
  vote97_single:random97:23:+vote_upset,+ev_ready_pct=60 \
  flood:flood:25:+ev_hold=flood

.PHONY: test-dwt
test-dwt:
	@mkdir -p $(DWT_BUILD); passed=0; failed=0; \
	for run in $(DWT_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; set=$${rest%%:*}; rest=$${rest#*:}; \
	  seed=$${rest%%:*}; opts=$$(echo $${rest#*:} | tr ',' ' '); extra=""; \
	  case " $$opts " in *" random "*) opts=$${opts/random/}; \
	    extra="$(call SIM_RANDOM_START,$$seed,ij2_dwt)";; esac; \
	  echo "test-dwt: $$name ($$set cases, seed $$seed)"; \
	  python3 dv/dwt/dwt_cases.py --set $$set --seed $$seed --out $(DWT_BUILD)/$$name.txt && \
	  if $(SIM) $(DWT_FILES) --top tb_dwt $(call SIM_SEED,$$seed) $$extra \
	      +cases=$(DWT_BUILD)/$$name.txt $$opts > $(DWT_BUILD)/$$name.log 2>&1 && \
	      grep -q "^tb_dwt: [0-9]* passed, 0 failed" $(DWT_BUILD)/$$name.log; then \
	    passed=$$((passed + 1)); grep "throughput\|^tb_dwt: [0-9]* passed" $(DWT_BUILD)/$$name.log; \
	  else \
	    failed=$$((failed + 1)); echo "test-dwt: $$name FAILED, see $(DWT_BUILD)/$$name.log"; \
	    grep -m 10 "ERROR\|rror" $(DWT_BUILD)/$$name.log; tail -n 3 $(DWT_BUILD)/$$name.log; \
	  fi; \
	done; \
	echo "test-dwt: $$passed passed, $$failed failed"; \
	sed 's/^/test-dwt: known issue: /' dv/dwt/KNOWN_ISSUES; \
	[ $$failed -eq 0 ]

TEST_TARGETS += test-dwt
LINT_FILELISTS += rtl/ij2_dwt.f
