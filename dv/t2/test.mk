# Tier-2 unit tests

T2_BUILD := $(BUILD)/t2
T2_SOURCES := $(CURDIR)/dv/common/ij2_client_mem.sv $(CURDIR)/dv/t2/ij2_t2_chk.sv \
	$(CURDIR)/dv/t2/tb_t2.sv

# flatten a file list for a run from the build folder
define T2_FILELIST
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' rtl/ij2_prims.f \
		> $(1)/prims.f
	@sed -e 's|^+incdir+|+incdir+$(CURDIR)/|' -e 's|^rtl/|$(CURDIR)/rtl/|' \
		-e 's|^-f rtl/ij2_prims.f|-f prims.f|' $(2) > $(1)/files.f
endef

.PHONY: test-t2
test-t2:
	@mkdir -p $(T2_BUILD)
	$(call T2_FILELIST,$(T2_BUILD),rtl/ij2_t2.f)
	@echo "test-t2: model packets for random block tables, seed 1"
	python3 dv/t2/t2_case.py --seed 1 --tiles 10 --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,1)
	@echo "test-t2: lost record reads, seed 4"
	python3 dv/t2/t2_case.py --seed 4 --tiles 8 --faults --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,4)
	@echo "test-t2: one codeword segment per pass, seed 5"
	python3 dv/t2/t2_case.py --seed 5 --tiles 8 --termall --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,5)
	@echo "test-t2: tag-tree words and tile message votes broken in the middle of a tile, seed 6"
	python3 dv/t2/t2_case.py --seed 6 --tiles 8 --upsets --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,6)
	@echo "test-t2: tag trees broken in mid-header in sizing or emit mode, closing packet recorded, seed 7"
	python3 dv/t2/t2_case.py --seed 7 --tiles 8 --record --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,7)
	@echo "test-t2: pass lengths and block bounds broken, single voted copies flipped, seed 16"
	python3 dv/t2/t2_case.py --seed 16 --tiles 18 --protect --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,16)
	@echo "test-t2: large and tiny tiles, padding, closing-record and pass-length faults, full event queue, seed 21"
	python3 dv/t2/t2_case.py --seed 21 --tiles 12 --corners --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,21)
	@echo "test-t2: broken TILE_START and TILE_END token words, seed 23"
	python3 dv/t2/t2_case.py --seed 23 --tiles 6 --tokens --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,23)
	@echo "test-t2: broken PKT_START, HDR and BODY token words in the middle of a tile, seed 24"
	python3 dv/t2/t2_case.py --seed 24 --tiles 12 --late --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,24)
	@echo "test-t2: void records of failed writes, taken with zero passes, seed 25"
	python3 dv/t2/t2_case.py --seed 25 --tiles 10 --void --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,25)
	@echo "test-t2: seed 2, random start state"
	python3 dv/t2/t2_case.py --seed 2 --tiles 6 --out $(T2_BUILD)
	cd $(T2_BUILD) && $(SIM) -f files.f $(T2_SOURCES) --top tb_t2 $(call SIM_SEED,2) \
		$(call SIM_RANDOM_START,2,ij2_t2)

TEST_TARGETS += test-t2
LINT_FILELISTS += rtl/ij2_t2.f
