# Codestream unit tests

CS_BUILD := $(BUILD)/cs
CS_SOURCES := $(CURDIR)/dv/common/ij2_client_mem.sv $(CURDIR)/dv/cs/ij2_cs_chk.sv \
	$(CURDIR)/dv/cs/tb_cs.sv

.PHONY: test-cs
test-cs:
	@mkdir -p $(CS_BUILD)
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(CS_BUILD)/prims.f
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' \
		-e 's|^-f rtl/ij2_prims.f|-f prims.f|' rtl/ij2_cs.f > $(CS_BUILD)/files.f
	@echo "test-cs: hand-built token streams, seed 1"
	python3 dv/cs/cs_case.py --seed 1 --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,1)
	@echo "test-cs: seed 2, random start state"
	python3 dv/cs/cs_case.py --seed 2 --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,2) \
		$(call SIM_RANDOM_START,2,ij2_cs)
	@echo "test-cs: seed 6, unreadable block descriptors"
	python3 dv/cs/cs_case.py --seed 6 --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,6)
	@echo "test-cs: seed 7, a block given zero passes and the same block failing in the next tile"
	python3 dv/cs/cs_case.py --seed 7 --carry --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,7)
	@echo "test-cs: seed 9, 9/7 and ROI main headers, an uncorrectable prefix CRC"
	python3 dv/cs/cs_case.py --seed 9 --coding --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,9)
	@echo "test-cs: seed 3, a data burst lost twice and its tile-part rebuilt in the spare area"
	python3 dv/cs/cs_case.py --seed 3 --lost-burst --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,3)
	@echo "test-cs: seed 13, voters without a majority, damaged parked messages, a full park queue, a damaged zero-pass list entry"
	python3 dv/cs/cs_case.py --seed 13 --park --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,13)
	@echo "test-cs: seed 12, a zero-pass list that overflows, then a reallocation in the next tile"
	python3 dv/cs/cs_case.py --seed 12 --overflow --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,12)
	@echo "test-cs: seed 15, a piece that ends past its block's codeword area"
	python3 dv/cs/cs_case.py --seed 15 --outside --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,15)
	@echo "test-cs: seed 14, write channels held until the write queue is full"
	python3 dv/cs/cs_case.py --seed 14 --wstall --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,14)
	@echo "test-cs: seed 16, a tile-part area that ends inside the last piece of a tile"
	python3 dv/cs/cs_case.py --seed 16 --piece-end --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,16)
	@echo "test-cs: seed 20, a tile-part area that ends inside the main header"
	python3 dv/cs/cs_case.py --seed 20 --header-end --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,20)
	@echo "test-cs: seed 17, a rebuild whose replayed piece runs past its codeword area"
	python3 dv/cs/cs_case.py --seed 17 --undefined --out $(CS_BUILD)
	cd $(CS_BUILD) && $(SIM) -f files.f $(CS_SOURCES) --top tb_cs $(call SIM_SEED,17)

TEST_TARGETS += test-cs
LINT_FILELISTS += rtl/ij2_cs.f

# pcrd, t2 and cs together on model-encoded bands, decoded by ffmpeg
CHAIN_BUILD := $(BUILD)/chain
CHAIN_SCENES := two_tiles rpcl_markers edge_grid budgeted padded flipped_beat rebuild_readback \
	rebuild_match rebuild_psot reencode_fail realloc_budgeted rewrite_fail
CHAIN_SOURCES := $(CURDIR)/dv/common/ij2_client_mem.sv $(CURDIR)/dv/pcrd/ij2_pcrd_chk.sv \
	$(CURDIR)/dv/t2/ij2_t2_chk.sv $(CURDIR)/dv/cs/ij2_cs_chk.sv $(CURDIR)/dv/cs/tb_chain.sv

.PHONY: test-chain
test-chain:
	@mkdir -p $(CHAIN_BUILD)
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(CHAIN_BUILD)/prims.f
	@(echo "-f prims.f"; grep -h '^rtl/' rtl/ij2_pcrd.f rtl/ij2_t2.f rtl/ij2_cs.f | \
		sed -e 's|^rtl/|$(CURDIR)/rtl/|') > $(CHAIN_BUILD)/files.f
	@for scene in $(CHAIN_SCENES); do \
		echo "test-chain: $$scene"; \
		python3 dv/cs/chain_case.py prepare --scene $$scene --out $(CHAIN_BUILD) || exit 1; \
		(cd $(CHAIN_BUILD) && $(SIM) -f files.f $(CHAIN_SOURCES) --top tb_chain \
			$(call SIM_SEED,1) +scene=$$scene) || exit 1; \
		python3 dv/cs/chain_case.py check --scene $$scene --out $(CHAIN_BUILD) || exit 1; \
	done

test-cs: test-chain
