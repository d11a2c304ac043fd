# interference canceller unit tests
IC_UNIT_DIR := dv/units/ic
IC_BUILD = $(BUILD)/ic
IC_RTL := -F rtl/ic/ic.f +incdir+rtl/include +incdir+rtl/include/large
IC_CHECKERS := dv/checkers/kg_ic_checker.sv
IC_TESTS := requant random_init
IC_SEED_random_init := $(call SIM_RANDOM_STATE,11,kg_ic_band)

.PHONY: test-ic $(addprefix test-ic-,$(IC_TESTS))

test-ic: $(addprefix test-ic-,$(IC_TESTS))

$(addprefix test-ic-,$(IC_TESTS)): test-ic-%:
	@mkdir -p $(IC_BUILD)/$*
	$(PYTHON) $(IC_UNIT_DIR)/ic_test.py gen $* $(IC_BUILD)/$*
	$(SIM) $(SIM_FLAGS) $(IC_RTL) $(IC_CHECKERS) $(IC_UNIT_DIR)/tb_ic.sv --top tb_ic \
	  $(IC_SEED_$*) +stim=$(IC_BUILD)/$*/stim.txt +log=$(IC_BUILD)/$*/log.txt \
	  > $(IC_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(IC_BUILD)/$*/sim.txt; echo "ic_$*: simulation failed"; exit 1; }
	@grep -q "^tb_ic: [0-9]* passed, 0 failed" $(IC_BUILD)/$*/sim.txt \
	  || { tail -20 $(IC_BUILD)/$*/sim.txt; echo "ic_$*: testbench failed"; exit 1; }
	$(PYTHON) $(IC_UNIT_DIR)/ic_test.py check $* $(IC_BUILD)/$*

UNIT_TESTS += test-ic
