# Top-level tests

TOP_RUN = python3 dv/tests/run_top.py --build $(BUILD)/top --sim "$(SIM)" \
	--sim-seed '$(call SIM_SEED,{seed})' --sim-random '$(call SIM_RANDOM_START,{seed},{module})' \
	--vlt "$(VLT_BIN)"

.PHONY: test-top test-top-long test-tb test-checkers

test-top:
	$(TOP_RUN) --set quick --jobs $(TOP_JOBS) --simulators $(TOP_SIMULATORS)

test-top-long:
	$(TOP_RUN) --set all --verilator-top --jobs 2

test-tb:
	$(TOP_RUN) --set selftest

# Feed the retirement, codeword and budget checks with cases they must catch
test-checkers:
	@mkdir -p $(BUILD)/checkers
	@echo "test-checkers: retirement, codeword and budget checks"
	@$(SIM) -f dv/tb/checkers.f --top tb_checkers $(call SIM_SEED,1) +OUT=$(BUILD)/checkers \
	  > $(BUILD)/checkers/sim.log 2>&1; grep "^check\|^CHECK" $(BUILD)/checkers/sim.log; \
	  grep -q "TB RESULT: PASS" $(BUILD)/checkers/sim.log || { tail -n 20 $(BUILD)/checkers/sim.log; exit 1; }

TEST_TARGETS += test-top test-checkers
