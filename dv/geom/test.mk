# Band geometry helper tests

.PHONY: test-geom
test-geom:
	@mkdir -p $(BUILD)/geom
	cd $(BUILD)/geom && $(SIM) +incdir+$(CURDIR)/rtl/include $(CURDIR)/rtl/ij2_vote_bit.v $(CURDIR)/rtl/ij2_vote_word.v $(CURDIR)/rtl/ij2_band_geom.v $(CURDIR)/dv/geom/tb_band_geom.sv --top tb_band_geom $(call SIM_SEED,1)

TEST_TARGETS += test-geom
