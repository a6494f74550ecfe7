# Rate allocation unit tests

PCRD_BUILD := $(BUILD)/pcrd
PCRD_SOURCES := $(CURDIR)/dv/common/ij2_client_mem.sv $(CURDIR)/dv/pcrd/ij2_pcrd_chk.sv \
	$(CURDIR)/dv/pcrd/tb_pcrd.sv

.PHONY: test-pcrd
test-pcrd:
	@mkdir -p $(PCRD_BUILD)
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(PCRD_BUILD)/prims.f
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' \
		-e 's|^-f rtl/ij2_prims.f|-f prims.f|' rtl/ij2_pcrd.f > $(PCRD_BUILD)/files.f
	@echo "test-pcrd: seed 1"
	cd $(PCRD_BUILD) && $(SIM) -f files.f $(PCRD_SOURCES) --top tb_pcrd $(call SIM_SEED,1)
	@echo "test-pcrd: seed 2, random start state"
	cd $(PCRD_BUILD) && $(SIM) -f files.f $(PCRD_SOURCES) --top tb_pcrd $(call SIM_SEED,2) \
		$(call SIM_RANDOM_START,2,ij2_pcrd)

TEST_TARGETS += test-pcrd
LINT_FILELISTS += rtl/ij2_pcrd.f

# rate allocation with tier-2 sizing on model-coded tiles, checked by the model's packet sizes
RATE_BUILD := $(BUILD)/pcrd_rate
RATE_CASES := three_layers tight_markers last_unlimited near_full one_level two_tiles_flat \
	slow_growth starved events_held lost_passes lost_hull lost_header lost_record lost_header_write \
	eight_layers realloc \
	key_steps lost_beat lost_bin edge_2048x32 raised_target_overshoot stranded_room slow_growth_reach \
	flat_one_run equal_keys_forced lost_beat_research lost_beat_rewrite refit_after_over \
	fallback_after_over short_after_over lost_beat_persistent lost_queue hull_events_held \
	zero_length_pass few_segments hull_events_collide
RATE_SOURCES := $(CURDIR)/dv/common/ij2_client_mem.sv $(CURDIR)/dv/pcrd/ij2_pcrd_chk.sv \
	$(CURDIR)/dv/t2/ij2_t2_chk.sv $(CURDIR)/dv/pcrd/tb_pcrd_rate.sv

.PHONY: test-pcrd-rate
test-pcrd-rate:
	@mkdir -p $(RATE_BUILD)
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(RATE_BUILD)/prims.f
	@(echo "-f prims.f"; grep -h '^rtl/' rtl/ij2_pcrd.f rtl/ij2_t2.f | \
		sed -e 's|^rtl/|$(CURDIR)/rtl/|') > $(RATE_BUILD)/files.f
	@for case in $(RATE_CASES); do \
		echo "test-pcrd-rate: $$case"; \
		python3 dv/pcrd/rate_case.py prepare --case $$case --out $(RATE_BUILD) || exit 1; \
		if (cd $(RATE_BUILD) && $(SIM) -f files.f $(RATE_SOURCES) --top tb_pcrd_rate \
			$(call SIM_SEED,1) +case=$$case) && \
			python3 dv/pcrd/rate_case.py check --case $$case --out $(RATE_BUILD); then \
			if grep -q "^run $$case:" dv/pcrd/KNOWN_ISSUES; then \
				echo "test-pcrd-rate: $$case passes now and can leave dv/pcrd/KNOWN_ISSUES"; fi; \
		elif grep -q "^run $$case:" dv/pcrd/KNOWN_ISSUES; then \
			echo "test-pcrd-rate: $$case failed, a known issue listed in dv/pcrd/KNOWN_ISSUES"; \
		else \
			exit 1; \
		fi; \
	done

	@echo "test-pcrd-rate: three_layers again from a random start state"
	python3 dv/pcrd/rate_case.py prepare --case three_layers --out $(RATE_BUILD)
	cd $(RATE_BUILD) && $(SIM) -f files.f $(RATE_SOURCES) --top tb_pcrd_rate $(call SIM_SEED,3) \
		+case=three_layers $(call SIM_RANDOM_START,3,ij2_pcrd)
	python3 dv/pcrd/rate_case.py check --case three_layers --out $(RATE_BUILD)

	@echo "test-pcrd-rate: poisoned_start, every RAM word failing its check at power-up"
	python3 dv/pcrd/rate_case.py prepare --case poisoned_start --out $(RATE_BUILD)
	cd $(RATE_BUILD) && $(SIM) -f files.f $(RATE_SOURCES) --top tb_pcrd_rate $(call SIM_SEED,1) \
		+case=poisoned_start +poison
	python3 dv/pcrd/rate_case.py check --case poisoned_start --out $(RATE_BUILD)

test-pcrd: test-pcrd-rate test-pcrd-hist

# allocation cycles of a 2,048 x 2,048 tile with eight budgeted layers, outside the quick set
.PHONY: test-pcrd-rate-long
test-pcrd-rate-long:
	$(MAKE) --no-print-directory test-pcrd-rate RATE_CASES="eight_layers_2048 header_estimate_2048"
