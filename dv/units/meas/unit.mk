# measurement unit tests
MEAS_UNIT_DIR := dv/units/meas
MEAS_BUILD = $(BUILD)/meas
MEAS_TESTS := periodic refused timemark dead_band band_reset timeout core_reset random_init small
MEAS_RTL_large := +incdir+rtl/include +incdir+rtl/include/large
MEAS_RTL_small := +incdir+rtl/include +incdir+rtl/include/small
MEAS_RTL = rtl/lib/kg_lib_sync_bit.v rtl/lib/kg_lib_ram_1r1w.v -F rtl/meas/meas.f
MEAS_SIZE_small := small
MEAS_OPTS_random_init := $(call SIM_RANDOM_STATE,11,kg_meas_top)

.PHONY: test-meas $(addprefix test-meas-,$(MEAS_TESTS))

test-meas: $(addprefix test-meas-,$(MEAS_TESTS))

# each test: write the stimulus and the model's expectations, run the testbench, compare
$(addprefix test-meas-,$(MEAS_TESTS)): test-meas-%:
	@mkdir -p $(MEAS_BUILD)/$*
	$(PYTHON) $(MEAS_UNIT_DIR)/meas_test.py gen $* $(MEAS_BUILD)/$*
	$(SIM) $(SIM_FLAGS) $(MEAS_RTL_$(or $(MEAS_SIZE_$*),large)) $(MEAS_RTL) \
	  dv/checkers/kg_meas_checker.sv dv/checkers/kg_meas_pps_checker.sv $(MEAS_UNIT_DIR)/tb_meas.sv \
	  --top tb_meas \
	  $(MEAS_OPTS_$*) +stim=$(MEAS_BUILD)/$*/stim.txt +log=$(MEAS_BUILD)/$*/log.txt \
	  > $(MEAS_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(MEAS_BUILD)/$*/sim.txt; echo "meas_$*: simulation failed"; exit 1; }
	@grep -q "^tb_meas: [0-9]* passed, 0 failed" $(MEAS_BUILD)/$*/sim.txt \
	  || { tail -20 $(MEAS_BUILD)/$*/sim.txt; echo "meas_$*: testbench failed"; exit 1; }
	$(PYTHON) $(MEAS_UNIT_DIR)/meas_test.py check $* $(MEAS_BUILD)/$*

UNIT_TESTS += test-meas
