# Acceptance runs at the top level

ACCEPT_RUN = python3 dv/accept/run_accept.py --build $(BUILD)/accept --sim "$(SIM)" \
	--sim-seed '$(call SIM_SEED,{seed})' --sim-random '$(call SIM_RANDOM_START,{seed},{module})'

.PHONY: test-accept test-accept-long test-accept-rate

test-accept:
	$(ACCEPT_RUN) --set quick --jobs $(ACCEPT_JOBS)

test-accept-long:
	$(ACCEPT_RUN) --set long --jobs $(ACCEPT_JOBS)

TEST_TARGETS += test-accept

# Rate control runs of the long set only
test-accept-rate:
	$(ACCEPT_RUN) --set long --test rate_3_75_512x512 --test rate_7_5_512x512 \
		--test rate_throughput_256 --test rate_throughput_2048 \
		--test rate_throughput_strip --jobs $(ACCEPT_JOBS)
