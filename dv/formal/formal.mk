# proofs of the acquisition job queue and the correlator scheduler, and the simulator runs of
# the same properties written as concurrent assertions
FORMAL_DIR := dv/formal
FORMAL_BUILD = $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
empty :=
space := $(empty) $(empty)

# the scheduler's own files are taken from the correlator's file list, so a new
# kg_corr_sched_* submodule needs no edit here; the start preparation is checked with them,
# and the round-robin search kg_corr_first is named here
FORMAL_CORR_FILES := $(shell sed -e 's/\/\/.*//' rtl/corr/corr.f)
FORMAL_SCHED_RTL := rtl/lib/kg_lib_ram_1r1w.v \
  $(addprefix rtl/corr/,$(filter kg_corr_sched%.v kg_corr_first.v kg_corr_prep.v,$(FORMAL_CORR_FILES)))

# sby file and task of every proof, the longest first so that two jobs finish together
FORMAL_PROOFS := corr_sched.one_lane corr_sched.one_band corr_sched.cover corr_sched.lane_abort \
  corr_sched.two_bands acq_queue.prove corr_sched.band_reset acq_queue.cover \
  corr_sched.hand_back corr_sched.prep
# the time transfer's schedule and time queue: the bounded proof and its cover task
# (dv/formal/kg_meas_pps_prove.sv)
FORMAL_PPS_PROOFS := meas_pps.bmc meas_pps.cover
FORMAL_PROOFS += $(FORMAL_PPS_PROOFS)

FORMAL_QUEUE_SIM = +incdir+rtl/include rtl/lib/kg_lib_ram_1r1w.v rtl/acq/kg_acq_queue.v \
  $(FORMAL_DIR)/kg_acq_queue_ref.v $(FORMAL_DIR)/kg_acq_queue_sva.sv \
  $(FORMAL_DIR)/tb_formal_acq_queue.sv
FORMAL_SCHED_SIM = +incdir+rtl/include +incdir+rtl/corr $(FORMAL_SCHED_RTL) rtl/cg/kg_cg_lfsr.v \
  rtl/corr/kg_corr_lane_chip.v rtl/corr/kg_corr_jump.v \
  $(FORMAL_DIR)/kg_corr_sched_env.v $(FORMAL_DIR)/kg_corr_sched_ref.v \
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

.PHONY: formal formal-proofs formal-sva formal-planted formal-corr formal-sby

# the sby files name the scheduler's files through @RTL@ and @RTL_FILES@
$(FORMAL_BUILD)/%.sby: $(FORMAL_DIR)/%.sby rtl/corr/corr.f $(FORMAL_DIR)/formal.mk
	@mkdir -p $(FORMAL_BUILD)
	sed -e 's#@RTL@#$(notdir $(FORMAL_SCHED_RTL))#' \
	  -e 's#@RTL_FILES@#$(subst $(space),,$(foreach file,$(abspath $(FORMAL_SCHED_RTL)),$(file)\n))#' \
	  -e 's#@ROOT@#$(abspath .)#g' $< > $@

formal-sby: $(FORMAL_BUILD)/acq_queue.sby $(FORMAL_BUILD)/corr_sched.sby $(FORMAL_BUILD)/meas_pps.sby

# a proof passes only on PASS; FAIL, UNKNOWN, ERROR and TIMEOUT count as failed
$(addprefix formal-proof-,$(FORMAL_PROOFS)): formal-proof-%: formal-sby
	@mkdir -p $(FORMAL_BUILD)/results; file=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(FORMAL_BUILD)/$$file-$$task; start=$$(date +%s); \
	$(SBY) -f -d $$dir $(FORMAL_BUILD)/$$file.sby $$task > $$dir.log 2>&1; \
	status=$$(grep -o "DONE ([A-Z]*" $$dir.log | tail -1 | cut -c7-); \
	seconds=$$(( $$(date +%s) - start )); \
	if [ "$$status" = "PASS" ]; then \
	  echo "formal $$file $$task: pass, $$seconds s"; echo pass > $(FORMAL_BUILD)/results/$*; \
	else \
	  echo "formal $$file $$task: $${status:-no result} after $$seconds s, see $$dir.log"; \
	  grep "failed assertion\|cover statement\|ERROR" $$dir.log | head -5; \
	  echo fail > $(FORMAL_BUILD)/results/$*; \
	fi

# a simulator run passes on exit 0 and its own summary line with nothing failed
$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%:
	@mkdir -p $(FORMAL_BUILD)/results; start=$$(date +%s); \
	if $(FORMAL_SIM_$*) > $(FORMAL_BUILD)/sim_$*.log 2>&1 && \
	  grep -q "^formal_.*: [0-9]* passed, 0 failed" $(FORMAL_BUILD)/sim_$*.log; then \
	  echo "formal sva $*: pass, $$(( $$(date +%s) - start )) s, $$(grep -h 'passed,' $(FORMAL_BUILD)/sim_$*.log)"; \
	  echo pass > $(FORMAL_BUILD)/results/sim_$*; \
	else \
	  echo "formal sva $*: failed, see $(FORMAL_BUILD)/sim_$*.log"; \
	  grep -A1 "ERROR\|FAIL" $(FORMAL_BUILD)/sim_$*.log | head -6; \
	  echo fail > $(FORMAL_BUILD)/results/sim_$*; \
	fi

# every check of a list runs in parallel, then the list is counted; a check without a
# result counts as failed
define formal_all
	@rm -rf $(FORMAL_BUILD)/results && mkdir -p $(FORMAL_BUILD)/results
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(1) || true
	@passed=$$(cat $(FORMAL_BUILD)/results/* 2>/dev/null | grep -c pass); \
	total=$(words $(1)); \
	echo "formal: $$passed passed, $$(( total - passed )) failed"; test $$passed -eq $$total
endef

formal:
	$(call formal_all,$(addprefix formal-proof-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS)))

formal-proofs:
	$(call formal_all,$(addprefix formal-proof-,$(FORMAL_PROOFS)))

formal-sva:
	$(call formal_all,$(addprefix formal-sim-,$(FORMAL_SIMS)))

.PHONY: formal-meas-pps
formal-meas-pps:
	$(call formal_all,$(addprefix formal-proof-,$(FORMAL_PPS_PROOFS)))

# the scheduler's proofs and simulator runs alone
formal-corr:
	$(call formal_all,$(addprefix formal-proof-,$(filter corr_sched.%,$(FORMAL_PROOFS))) \
	  $(addprefix formal-sim-,$(filter sched_%,$(FORMAL_SIMS))))

# each planted fault, on a copy of the RTL, must fail its proof and its simulator run;
# PLANTED names a subset
formal-planted: formal-sby
	SBY="$(SBY)" SIM_RUN="$(SIM) $(SIM_FLAGS)" SCHED_RTL="$(FORMAL_SCHED_RTL)" \
	  bash $(FORMAL_DIR)/planted.sh $(FORMAL_BUILD) $(PLANTED)
