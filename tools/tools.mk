# Tool commands of the flow; every other make file uses these variables only

# simulation (Poppy): compile and run in one step, four-state, assertions on. With SIM_CACHE set
# to an absolute folder, each compiled testbench is kept there and reused by later runs.
SIM_CACHE ?=
SIM ?= poppy sim --timescale 1ns/1ps $(if $(SIM_CACHE),--cache $(SIM_CACHE))
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
SIM_SEED = --seed $(1)
# compile only, for the check that a mutated copy still builds
SIM_BUILD_CHECK ?= poppy sim --lint-only --timescale 1ns/1ps

# Verilator: lint and the coverage build
VLT ?= verilator
VLT_LINT ?= verilator --lint-only -Wall -Wno-DECLFILENAME --timing
VLT_BIN ?= verilator --binary --timing --assert -Wno-fatal -j 0

# second lint
SLANG ?= slang

# synthesis-tool lint for elab
ELAB ?= gatesyn lint --rules chip --no-latches

# synthesis
SYNTH ?= gatesyn

# macro models read as trusted by the synthesis reader
ELAB_TRUSTED = $(foreach model,$(wildcard rtl/macros/*.v),--ours $(model))

# synthesis of the whole block at the slow corner, macros' libraries last
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS = $(foreach lib,$(ASAP7_CELL_LIBS),--lib $(ASAP7_LIB_DIR)/asap7sc7p5t_$(lib)) \
  $(foreach model,$(wildcard rtl/macros/*.v),--lib $(ASAP7_LIB_DIR)/$(basename $(notdir $(model))).lib)
SYNTH_THREADS ?= $(shell nproc)
# $(1) top, $(2) constraints, $(3) netlist, $(4) file list
SYNTH_RUN = $(SYNTH) --top $(1) $(SYNTH_LIBS) --threads $(SYNTH_THREADS) --sdc $(2) --same-polarity \
  -o $(3) -f $(4)

# dispatcher protocol models
MURPHI ?= rumur
MURPHI_CC ?= cc -O2 -mcx16
