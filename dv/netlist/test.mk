# RTL run from an unknown state with every correction flag checked

.PHONY: netlist-xstart
netlist-xstart:
	@echo "netlist-xstart: one_band_single_tile from X, correction flags checked"
	python3 dv/tests/run_top.py --build $(BUILD)/xstart --test one_band_single_tile --simulators sim \
	  --jobs 1 --sim "$(SIM) dv/netlist/ij2_xcheck.sv" --sim-seed '$(call SIM_SEED,{seed})' --sim-random ''
