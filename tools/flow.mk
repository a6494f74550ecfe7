# Implementation flow: synthesis, layout, equivalence and netlist simulation

FLOW_UNITS ?= $(filter-out prims macros top,$(patsubst rtl/ij2_%.f,%,$(wildcard rtl/ij2_*.f)))
LAYPNR ?= $(shell command -v laypnr)
EQUIV ?= tools/equiv.sh
SYNTH_BUILD_ONCE ?= $(addprefix ij2_,$(FLOW_UNITS))
SYNTH_CACHE ?= $(BUILD)/synth/cache
# effort and goal of the build, empty for the tool's defaults
SYNTH_EFFORT ?=
SYNTH_GOAL ?=

# Liberty files of the slow corner, macros last
SYNTH_CELL_LIB_FILES = $(foreach lib,$(ASAP7_CELL_LIBS),$(ASAP7_LIB_DIR)/asap7sc7p5t_$(lib))
SYNTH_MACRO_LIB_FILES = $(foreach model,$(wildcard rtl/macros/*.v),$(ASAP7_LIB_DIR)/$(basename $(notdir $(model))).lib)

# Synthesis of one block: $(1) is the name after ij2_, and its file list is rtl/ij2_$(1).f
SYNTH_BLOCK = mkdir -p $(BUILD)/synth; \
  echo "synth: ij2_$(1) from rtl/ij2_$(1).f, log in $(BUILD)/synth/ij2_$(1).log"; \
  IJ2_BEFORE_PLACEMENT=1 SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_CACHE=$(SYNTH_CACHE) SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_GOAL=$(SYNTH_GOAL) SYNTH_BUILD_ONCE="$(if $(filter top,$(1)),$(SYNTH_BUILD_ONCE))" gatesyn tools/synth.tcl ij2_$(1) rtl/ij2_$(1).f syn/ij2_top.sdc $(BUILD)/synth/ij2_$(1) \
    $(SYNTH_CELL_LIB_FILES) $(SYNTH_MACRO_LIB_FILES) > $(BUILD)/synth/ij2_$(1).log 2>&1; \
  status=$$?; tools/synth_report.sh $(BUILD)/synth/ij2_$(1) && [ $$status -eq 0 ]

# Equivalence of the synthesized netlist of one block with its RTL, guided by the inner stages
EQUIV_LIB_FILES = $(SYNTH_CELL_LIB_FILES) $(SYNTH_MACRO_LIB_FILES)
EQUIV_SYNTH = $(EQUIV) $(BUILD)/synth/ij2_$(1) ij2_$(1) $(BUILD)/synth/ij2_$(1)/eq/ref.v \
  $(BUILD)/synth/ij2_$(1)/ij2_$(1).v stages $(EQUIV_LIB_FILES)

# The routed netlist is proved against the synthesized one, which is proved against the RTL
PNR_RESULTS = $(call PNR_DIR,$(1))/results/asap7/ij2_$(1)/base
EQUIV_ROUTED = $(EQUIV) $(call PNR_DIR,$(1))/equiv ij2_$(1) $(BUILD)/synth/ij2_$(1)/ij2_$(1).v \
  $(call PNR_RESULTS,$(1))/6_final.v - $(EQUIV_LIB_FILES)

# Layout of one block under the flow scripts, from its synthesized netlist
PNR_DIR = $(CURDIR)/$(BUILD)/pnr/ij2_$(1)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(PNR_DIR) DESIGN_NAME=ij2_$(1) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/ij2_$(1)/ij2_$(1).v \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(SYNTH_THREADS) PNR_ALIGN_VIRTUAL_CLOCKS=1 \
  LAYER_PARASITICS_FILE=$(CURDIR)/tools/align_ports.tcl

.PHONY: synth-units equiv equiv-units pnr-units netlist-check netlist-top

synth-unit-%:
	@$(call SYNTH_BLOCK,$*)

synth-units:
	@failed=""; for unit in $(FLOW_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: FAILED:$$failed"; exit 1; fi; echo "synth: every unit met"

# The proof does not depend on timing, so a netlist that misses the clock is proved too. With
# EQUIV_REUSE=1 a netlist newer than every RTL file and the constraints is proved as it stands.
equiv-unit-%:
	@netlist=$(BUILD)/synth/ij2_$*/ij2_$*.v; \
	if [ "$(EQUIV_REUSE)" = 1 ] && [ -f $$netlist ] && [ -z "$$(find rtl syn -type f -newer $$netlist | head -1)" ]; then \
	  echo "equiv: ij2_$* netlist is newer than the RTL and constraints, proved as it stands"; \
	else \
	  { $(call SYNTH_BLOCK,$*); } || echo "equiv: ij2_$* synthesis did not pass, its netlist is proved anyway"; \
	  grep -q '\[FLOW-040\]' $(BUILD)/synth/ij2_$*.log || { echo "equiv: ij2_$* FAILED, synthesis wrote no netlist"; exit 1; }; \
	fi
	@start=$$(date +%s); /usr/bin/time -f 'equiv: peak memory %M kB' $(call EQUIV_SYNTH,$*); status=$$?; \
	  echo "equiv: ij2_$* proof took $$(( $$(date +%s) - start )) s"; exit $$status

equiv-units:
	@failed=""; for unit in $(FLOW_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: FAILED:$$failed"; exit 1; fi; echo "equiv: every unit equivalent"

equiv: equiv-unit-top

pnr-unit-%:
	@[ -n "$(LAYPNR)" ] || { echo "pnr: ij2_$* FAILED, laypnr is not on the path"; exit 1; }
	@$(call SYNTH_BLOCK,$*)
	@rm -rf $(call PNR_DIR,$*) && mkdir -p $(call PNR_DIR,$*)
	@echo "pnr: ij2_$*, log in $(BUILD)/pnr/ij2_$*.log"
	@$(call PNR_FLOW,$*) > $(BUILD)/pnr/ij2_$*.log 2>&1 || { grep -E 'ERROR|Error' $(BUILD)/pnr/ij2_$*.log | tail -5; echo "pnr: ij2_$* FAILED"; exit 1; }
	@$(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl > $(BUILD)/pnr/ij2_$*.signoff.log 2>&1
	@grep '^signoff:' $(BUILD)/pnr/ij2_$*.signoff.log
	@$(call EQUIV_SYNTH,$*)
	@$(call EQUIV_ROUTED,$*)
	@grep -q '^signoff: ij2_$* PASS' $(BUILD)/pnr/ij2_$*.signoff.log

# A unit of a mutated copy of the tree against the same unit here
mutant-equiv-%:
	@tools/mutant_equiv.sh $(MUTANT_TREE) $* $(EQUIV_LIB_FILES)

# Verdicts of the last two proofs in a mutated copy
mutant-verdicts-%:
	@tools/mutant_equiv.sh --verdicts $(MUTANT_TREE) $*

pnr-units:
	@[ -n "$(FLOW_UNITS)" ] || { echo "pnr: FAILED, no unit file list in rtl/"; exit 1; }
	@failed=""; for unit in $(FLOW_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; echo "pnr: every unit routed, clean and timed"

# Reset test of the synthesized top from an unknown state, with the kit's cell models untimed
NETLIST_TOP = $(BUILD)/synth/ij2_top/ij2_top.v
NETLIST_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_SIM = $(SIM) -nospecify --top tb_netlist_reset $(NETLIST_TOP) \
  $(wildcard rtl/macros/*.v) $(NETLIST_CELL_MODELS) dv/netlist/tb_netlist_reset.sv

# The netlist tests take the netlist of make synth as it stands. They never build one, and they
# refuse a netlist that is missing or older than any RTL file or the constraints.
NETLIST_READY = if [ ! -f $(NETLIST_TOP) ]; then \
    echo "$(1): FAILED, no netlist $(NETLIST_TOP), run make synth first"; exit 1; fi; \
  newer=$$(find rtl syn/ij2_top.sdc -type f -newer $(NETLIST_TOP) | head -1); \
  if [ -n "$$newer" ]; then \
    echo "$(1): FAILED, $$newer is newer than $(NETLIST_TOP), run make synth again"; exit 1; fi

netlist-check:
	@$(call NETLIST_READY,netlist-check)
	@echo "netlist-check: ij2_top netlist from $(BUILD)/synth/ij2_top"
	@$(NETLIST_SIM) 2>&1 | tee $(BUILD)/synth/netlist_check.log; status=$${PIPESTATUS[0]}; \
	if [ $$status -ne 0 ] || ! grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(BUILD)/synth/netlist_check.log; then \
	  echo "netlist-check: FAILED (exit $$status), log in $(BUILD)/synth/netlist_check.log"; exit 1; fi

# The netlist plans of the top-level tests on the synthesized top, from an unknown state
netlist-top:
	@$(call NETLIST_READY,netlist-top)
	@mkdir -p $(BUILD)/netlist
	python3 dv/netlist/flip_targets.py $(NETLIST_TOP) $(BUILD)/netlist/netlist_flips.svh \
	  $$(grep -v '^#' dv/netlist/flip_targets.txt)
	python3 dv/tests/run_top.py --build $(BUILD)/netlist --set netlist --simulators sim --jobs 1 \
	  --sim "$(SIM) -nospecify" --sim-seed '$(call SIM_SEED,{seed})' --sim-random '' \
	  --netlist "+incdir+$(BUILD)/netlist $(NETLIST_TOP) $(NETLIST_CELL_MODELS)" \
	  || { echo "netlist-top: FAILED, logs in $(BUILD)/netlist"; exit 1; }
