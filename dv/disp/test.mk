# Dispatcher unit tests

DISP_FILES := -f rtl/ij2_disp.f +incdir+dv/disp dv/disp/ij2_disp_chk.sv dv/disp/tb_disp.sv

.PHONY: test-disp
test-disp:
	@mkdir -p $(BUILD)/disp
	@echo "test-disp: seed 1"
	@$(SIM) $(DISP_FILES) --top tb_disp $(call SIM_SEED,1) > $(BUILD)/disp/seed1.log 2>&1 || { grep -E "ERROR|Error|error" $(BUILD)/disp/seed1.log | head -20; tail -5 $(BUILD)/disp/seed1.log; exit 1; }
	@grep -E "passed|FAILED" $(BUILD)/disp/seed1.log
	@echo "test-disp: seed 2, random start state"
	@$(SIM) $(DISP_FILES) --top tb_disp $(call SIM_SEED,2) $(call SIM_RANDOM_START,2,ij2_disp) > $(BUILD)/disp/seed2.log 2>&1 || { grep -E "ERROR|Error|error" $(BUILD)/disp/seed2.log | head -20; tail -5 $(BUILD)/disp/seed2.log; exit 1; }
	@tail -1 $(BUILD)/disp/seed2.log
	@echo "test-disp: watchdog counter"
	@$(SIM) -f rtl/ij2_disp.f dv/disp/tb_disp_timer.sv --top tb_disp_timer > $(BUILD)/disp/timer.log 2>&1 || { tail -5 $(BUILD)/disp/timer.log; exit 1; }
	@grep -q "^tb_disp_timer: 1 passed, 0 failed" $(BUILD)/disp/timer.log || { tail -5 $(BUILD)/disp/timer.log; exit 1; }
	@tail -1 $(BUILD)/disp/timer.log

TEST_TARGETS += test-disp
LINT_FILELISTS += rtl/ij2_disp.f
