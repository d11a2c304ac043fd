# correlator engine unit tests: each case writes its stimulus, runs the testbench in the
# simulator with the bound checkers, and compares the log with the reference model.
# A case is named test-build, with -random for a random initial state of the engine.
CORR_DIR := dv/units/corr
CORR_BUILD = $(BUILD)/corr
CORR_SOURCES = rtl/lib/kg_lib_ram_1r1w.v rtl/cg/kg_cg_lfsr.v -F rtl/corr/corr.f \
  dv/checkers/kg_corr_checker.sv $(CORR_DIR)/tb_corr.sv
CORR_CASES := basic-large stress-large stress-small epoch-large epoch-small meet-large \
  missed-large missed-small dead-large reset-large solo-large loaded-large solo-small \
  loaded-small overload-small overload-large race-large race-small stress-large-random \
  basic-small-random

corr_test = $(word 1,$(subst -, ,$(1)))
corr_build = $(word 2,$(subst -, ,$(1)))
corr_random = $(if $(word 3,$(subst -, ,$(1))),$(call SIM_RANDOM_STATE,3,kg_corr_top))

.PHONY: test-corr $(addprefix test-corr-,$(CORR_CASES))

test-corr: $(addprefix test-corr-,$(CORR_CASES))

# the loaded runs compare one channel with its solo run
test-corr-loaded-large: test-corr-solo-large
test-corr-solo-small: test-corr-solo-large
test-corr-loaded-small: test-corr-solo-small

$(addprefix test-corr-,$(CORR_CASES)): test-corr-%:
	@mkdir -p $(CORR_BUILD)/$*
	$(PYTHON) $(CORR_DIR)/corr_test.py gen $(call corr_test,$*) $(CORR_BUILD)/$* \
	  --build $(call corr_build,$*)
	$(call sim_run,tb_corr,1,+incdir+rtl/include +incdir+rtl/include/$(call corr_build,$*) \
	  $(CORR_SOURCES) +dir=$(CORR_BUILD)/$* $$(cat $(CORR_BUILD)/$*/args.txt)) \
	  $(call corr_random,$*) > $(CORR_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(CORR_BUILD)/$*/sim.txt; echo "corr_$*: simulator error"; exit 1; }
	@grep -q "^tb_corr: run of [0-9]* cycles done, 0 event errors" $(CORR_BUILD)/$*/sim.txt \
	  || { tail -20 $(CORR_BUILD)/$*/sim.txt; echo "corr_$*: testbench failed"; exit 1; }
	$(PYTHON) $(CORR_DIR)/corr_test.py check $(call corr_test,$*) $(CORR_BUILD)/$*

UNIT_TESTS += test-corr
