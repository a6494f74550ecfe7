# Rate allocation prefix bin and histogram tests

PCRD_HIST_BUILD := $(BUILD)/pcrd_hist
PCRD_HIST_FILES := -f $(CURDIR)/$(PCRD_HIST_BUILD)/prims.f $(CURDIR)/rtl/ij2_pcrd_bin.v \
	$(CURDIR)/rtl/ij2_pcrd_hist.v $(CURDIR)/dv/pcrd_hist/ij2_pcrd_hist_chk.sv

.PHONY: test-pcrd-hist
test-pcrd-hist:
	@mkdir -p $(PCRD_HIST_BUILD)
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(PCRD_HIST_BUILD)/prims.f
	@for seed in 1 2 3; do \
		echo "test-pcrd-hist: prefix bins, seed $$seed"; \
		python3 dv/pcrd_hist/hist_case.py bins --seed $$seed --count 10000 --out $(PCRD_HIST_BUILD) || exit 1; \
		(cd $(PCRD_HIST_BUILD) && $(SIM) $(PCRD_HIST_FILES) $(CURDIR)/dv/pcrd_hist/tb_pcrd_bin.sv \
			--top tb_pcrd_bin $(call SIM_SEED,$$seed)) || exit 1; \
	done
	@echo "test-pcrd-hist: histogram passes and walks, seed 1"
	python3 dv/pcrd_hist/hist_case.py hist --seed 1 --count 150 --out $(PCRD_HIST_BUILD)
	cd $(PCRD_HIST_BUILD) && $(SIM) $(PCRD_HIST_FILES) $(CURDIR)/dv/pcrd_hist/tb_pcrd_hist.sv \
		--top tb_pcrd_hist $(call SIM_SEED,1)
	@echo "test-pcrd-hist: histogram passes and walks, seed 2, random start state and RAM"
	python3 dv/pcrd_hist/hist_case.py hist --seed 2 --count 150 --out $(PCRD_HIST_BUILD)
	cd $(PCRD_HIST_BUILD) && $(SIM) $(PCRD_HIST_FILES) $(CURDIR)/dv/pcrd_hist/tb_pcrd_hist.sv \
		--top tb_pcrd_hist $(call SIM_SEED,2) $(call SIM_RANDOM_START,2,ij2_pcrd_hist)

TEST_TARGETS += test-pcrd-hist
