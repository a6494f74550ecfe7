# Formal proofs and their simulation twins

SBY ?= sby
# A proof still running after this many seconds fails, so that an undecided proof never holds up CI
FORMAL_TIMEOUT ?= 1200
FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := fifo reg_slice vote_bit vote_word secded rob mem disp port_slice

# tasks left out of formal for time: the cover tasks that measure depths, and the larger buffer
FORMAL_EXTRA := rob:reach disp:reach rob:depth8

# testbenches run again with the proof properties bound, as name:testbench:file set
FORMAL_SIM_PRIMS := -f rtl/ij2_prims.f dv/common/ij2_vr_chk.sv dv/prims/ij2_fifo_chk.sv \
  formal/ij2_queue_sva.sv formal/ij2_vote_sva.sv formal/ij2_prims_binds.sv
FORMAL_SIM_MEM := -f rtl/ij2_mem.f dv/common/ij2_axi_mem.sv dv/common/ij2_axi_chk.sv \
  dv/mem/ij2_mem_chk.sv formal/ij2_mem_sva.sv formal/ij2_mem_binds.sv
FORMAL_SIM_DISP := -f rtl/ij2_disp.f +incdir+dv/disp dv/disp/ij2_disp_chk.sv \
  formal/ij2_disp_sva.sv formal/ij2_disp_rob_sva.sv formal/ij2_disp_binds.sv
FORMAL_SIM_RUNS := \
  fifo:dv/prims/tb_fifo.sv:prims \
  vote:dv/prims/tb_vote.sv:prims \
  mem:dv/mem/tb_mem.sv:mem \
  disp:dv/disp/tb_disp.sv:disp

.PHONY: formal formal-proofs formal-sim formal-extra

formal: formal-proofs formal-sim

# Run every proof, and fail on any failed or undecided task
formal-proofs:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal: proving $$proof"; start=$$(date +%s); \
	  if timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$$proof formal/$$proof.sby \
	      > $(FORMAL_BUILD)/$$proof.log 2>&1; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "formal: $$proof FAILED, see $(FORMAL_BUILD)/$$proof.log"; \
	  fi; \
	  grep -E "DONE \(" $(FORMAL_BUILD)/$$proof.log | sed -e 's/^SBY [0-9:]* /formal:   /'; \
	  echo "formal:   $$proof took $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "formal-proofs: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim; passed=0; failed=0; \
	prims="$(FORMAL_SIM_PRIMS)"; mem="$(FORMAL_SIM_MEM)"; disp="$(FORMAL_SIM_DISP)"; \
	for run in $(FORMAL_SIM_RUNS); do \
	  IFS=: read -r name bench set <<< "$$run"; top=$$(basename $$bench .sv); log=$(FORMAL_BUILD)/sim/$$name.log; \
	  echo "formal-sim: $$name ($$top with the proof properties bound)"; \
	  if $(SIM) $${!set} $$bench --top $$top $(call SIM_SEED,1) +no_upsets > $$log 2>&1 && \
	      grep -qE "(^|: )[0-9]+ passed, 0 failed" $$log; then \
	    passed=$$((passed + 1)); grep -E "(^|: )[0-9]+ passed, 0 failed" $$log; \
	  else \
	    failed=$$((failed + 1)); echo "formal-sim: $$name FAILED, see $$log"; grep -m 5 "ERROR" $$log; \
	  fi; \
	done; \
	echo "formal-sim: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run the extra tasks, and fail on any unreached cover statement or failed proof
formal-extra:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; \
	for run in $(FORMAL_EXTRA); do \
	  proof=$${run%%:*}; task=$${run#*:}; log=$(FORMAL_BUILD)/$${proof}_$$task.log; \
	  echo "formal-extra: $$proof $$task"; start=$$(date +%s); \
	  if $(SBY) -f --prefix $(FORMAL_BUILD)/$$proof formal/$$proof.sby $$task > $$log 2>&1; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "formal-extra: $$proof $$task FAILED, see $$log"; \
	  fi; \
	  grep -E "reached cover statement|DONE \(" $$log | sed -e 's/^SBY [0-9:]* /formal:   /'; \
	  echo "formal:   $$proof $$task took $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "formal-extra: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
