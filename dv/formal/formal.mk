# proofs of the acquisition job queue and the correlator scheduler, and the simulator runs of
# the same properties written as concurrent assertions
FORMAL_DIR := dv/formal
FORMAL_BUILD = $(BUILD)/formal

# sby file and task of every proof
FORMAL_PROOFS := acq_queue:prove acq_queue:cover corr_sched:one_band corr_sched:two_bands \
  corr_sched:lane_abort corr_sched:band_reset corr_sched:cover

FORMAL_QUEUE_SIM = +incdir+rtl/include rtl/lib/kg_lib_ram_1r1w.v rtl/acq/kg_acq_queue.v \
  $(FORMAL_DIR)/kg_acq_queue_ref.v $(FORMAL_DIR)/kg_acq_queue_sva.sv \
  $(FORMAL_DIR)/tb_formal_acq_queue.sv
FORMAL_SCHED_SIM = +incdir+rtl/include +incdir+rtl/corr rtl/lib/kg_lib_ram_1r1w.v \
  rtl/corr/kg_corr_sched_pick.v rtl/corr/kg_corr_sched.v $(FORMAL_DIR)/kg_corr_sched_env.v $(FORMAL_DIR)/kg_corr_sched_ref.v \
  $(FORMAL_DIR)/kg_corr_sched_sva.sv $(FORMAL_DIR)/tb_formal_corr_sched.sv

# simulator runs: name, top, seed, options
FORMAL_SIMS := queue sched_one_band sched_two_bands sched_reset
FORMAL_SIM_queue = $(call sim_run,tb_formal_acq_queue,1,$(FORMAL_QUEUE_SIM) +cycles=400000)
FORMAL_SIM_sched_one_band = $(call sim_run,tb_formal_corr_sched,2,$(FORMAL_SCHED_SIM) \
  +define+KG_FORMAL_NB=1 +define+KG_FORMAL_BREAK_RACES=0 +cycles=400000)
FORMAL_SIM_sched_two_bands = $(call sim_run,tb_formal_corr_sched,3,$(FORMAL_SCHED_SIM) \
  +define+KG_FORMAL_NB=2 +define+KG_FORMAL_BREAK_RACES=0 +cycles=400000)
FORMAL_SIM_sched_reset = $(call sim_run,tb_formal_corr_sched,4,$(FORMAL_SCHED_SIM) \
  +define+KG_FORMAL_NB=2 +define+KG_FORMAL_BREAK_RACES=1 +cycles=400000)

.PHONY: formal formal-proofs formal-sva formal-planted formal-corr

# a proof passes only on PASS; FAIL, UNKNOWN, ERROR and TIMEOUT count as failed
define formal_proof
	@file=$(firstword $(subst :, ,$(1))); task=$(lastword $(subst :, ,$(1))); \
	dir=$(FORMAL_BUILD)/$$file-$$task; mkdir -p $(FORMAL_BUILD); \
	$(SBY) -f -d $$dir $(FORMAL_DIR)/$$file.sby $$task > $$dir.log 2>&1; \
	status=$$(grep -o "DONE ([A-Z]*" $$dir.log | tail -1 | cut -c7-); \
	if [ "$$status" = "PASS" ]; then \
	  echo "formal $$file $$task: pass"; echo pass >> $(FORMAL_BUILD)/results; \
	else \
	  echo "formal $$file $$task: $${status:-no result}, see $$dir.log"; \
	  grep "failed assertion\|cover statement" $$dir.log | head -5; \
	  echo fail >> $(FORMAL_BUILD)/results; \
	fi

endef

# a simulator run passes on exit 0 and its own summary line with nothing failed
define formal_sim
	@mkdir -p $(FORMAL_BUILD); \
	if $(FORMAL_SIM_$(1)) > $(FORMAL_BUILD)/sim_$(1).log 2>&1 && \
	  grep -q "^formal_.*: [0-9]* passed, 0 failed" $(FORMAL_BUILD)/sim_$(1).log; then \
	  echo "formal sva $(1): pass, $$(grep -h 'passed,' $(FORMAL_BUILD)/sim_$(1).log)"; \
	  echo pass >> $(FORMAL_BUILD)/results; \
	else \
	  echo "formal sva $(1): failed, see $(FORMAL_BUILD)/sim_$(1).log"; \
	  grep -A1 "ERROR\|FAIL" $(FORMAL_BUILD)/sim_$(1).log | head -6; \
	  echo fail >> $(FORMAL_BUILD)/results; \
	fi

endef

formal:
	@mkdir -p $(FORMAL_BUILD) && rm -f $(FORMAL_BUILD)/results
	$(foreach proof,$(FORMAL_PROOFS),$(call formal_proof,$(proof)))
	$(foreach run,$(FORMAL_SIMS),$(call formal_sim,$(run)))
	@passed=$$(grep -c pass $(FORMAL_BUILD)/results); \
	failed=$$(grep -c fail $(FORMAL_BUILD)/results); \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 -a $$passed -eq $(words $(FORMAL_PROOFS) $(FORMAL_SIMS))

formal-proofs:
	@mkdir -p $(FORMAL_BUILD) && rm -f $(FORMAL_BUILD)/results
	$(foreach proof,$(FORMAL_PROOFS),$(call formal_proof,$(proof)))
	@passed=$$(grep -c pass $(FORMAL_BUILD)/results); \
	failed=$$(grep -c fail $(FORMAL_BUILD)/results); \
	echo "formal: $$passed passed, $$failed failed"; test $$failed -eq 0

formal-sva:
	@mkdir -p $(FORMAL_BUILD) && rm -f $(FORMAL_BUILD)/results
	$(foreach run,$(FORMAL_SIMS),$(call formal_sim,$(run)))
	@passed=$$(grep -c pass $(FORMAL_BUILD)/results); \
	failed=$$(grep -c fail $(FORMAL_BUILD)/results); \
	echo "formal: $$passed passed, $$failed failed"; test $$failed -eq 0

# the scheduler's proofs and simulator runs alone
formal-corr:
	@mkdir -p $(FORMAL_BUILD) && rm -f $(FORMAL_BUILD)/results
	$(foreach proof,$(filter corr_sched:%,$(FORMAL_PROOFS)),$(call formal_proof,$(proof)))
	$(foreach run,$(filter sched_%,$(FORMAL_SIMS)),$(call formal_sim,$(run)))
	@passed=$$(grep -c pass $(FORMAL_BUILD)/results); \
	failed=$$(grep -c fail $(FORMAL_BUILD)/results); \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 -a $$passed -eq $(words $(filter corr_sched:%,$(FORMAL_PROOFS)) \
	  $(filter sched_%,$(FORMAL_SIMS)))

# each planted fault, on a copy of the RTL, must fail its proof and its simulator run
formal-planted:
	SBY="$(SBY)" SIM_RUN="$(SIM) $(SIM_FLAGS)" bash $(FORMAL_DIR)/planted.sh $(FORMAL_BUILD)
