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

# time transfer: band 0's front-end interface and the measurement unit together, driven at
# band 0's port, the register bus and the time queue, against the model of kg_model_pps
PPS_TESTS := pulses marks burst sparse queue resets
PPS_SEED_pulses := 1
PPS_SEED_marks := 2
PPS_SEED_burst := 3
PPS_SEED_sparse := 4
PPS_SEED_queue := 5
PPS_SEED_resets := 6
# the 60 pulses take about 7.2 million core cycles, so the watchdog stops a run at three times that
PPS_ARGS_pulses := +pulses=60 +max_cycles=22000000
PPS_SOURCES = $(MEAS_RTL_small) -F rtl/lib/lib.f -F rtl/fe/fe.f -F rtl/meas/meas.f \
  dv/checkers/kg_lib_cdc_fifo_checker.sv dv/checkers/kg_fe_checker.sv dv/checkers/kg_meas_checker.sv \
  dv/checkers/kg_fe_pps_checker.sv dv/checkers/kg_meas_pps_checker.sv dv/checkers/kg_meas_pps_cover.sv \
  $(MEAS_UNIT_DIR)/tb_pps.sv $(MEAS_UNIT_DIR)/pps_bench.cpp dv/model/kg_model_pps.cpp
# a run passes only with its closing line, nothing failed and exit 0
pps_check = grep -q '^tb_pps: [1-9][0-9]* passed, 0 failed$$' $(1) && grep -q '^exit 0$$' $(1) \
  || { grep -m 20 '^error' $(1); tail -n 5 $(1); echo "$(2): failed"; exit 1; }

# the schedule alone, with band 0's stream jumping between the points where the schedule
# acts and the testbench as the FE side: 1,000 pulses with breaks and late reports, the 2 s
# runs checked in exact rational arithmetic, and the 48-bit wrap
PPS_SCHED_TESTS := sched rational wrap
PPS_SEED_sched := 7
PPS_SEED_rational := 8
PPS_SEED_wrap := 9
PPS_ARGS_sched := +pulses=1000
PPS_ARGS_rational = +rational=$(abspath $(MEAS_BUILD))/pps/rational.txt
PPS_SCHED_SOURCES = $(MEAS_RTL_small) +define+PPS_SCHED -F rtl/lib/lib.f -F rtl/meas/meas.f \
  dv/checkers/kg_meas_checker.sv dv/checkers/kg_meas_pps_checker.sv dv/checkers/kg_meas_pps_cover.sv \
  $(MEAS_UNIT_DIR)/tb_pps.sv $(MEAS_UNIT_DIR)/pps_bench.cpp dv/model/kg_model_pps.cpp

.PHONY: test-meas-pps test-meas-pps-model $(addprefix test-meas-pps-,$(PPS_TESTS) $(PPS_SCHED_TESTS))

test-meas-pps: test-meas-pps-model $(addprefix test-meas-pps-,$(PPS_TESTS) $(PPS_SCHED_TESTS))

$(addprefix test-meas-pps-,$(PPS_SCHED_TESTS)): test-meas-pps-%:
	@mkdir -p $(MEAS_BUILD)/pps
	{ $(call sim_run,tb_pps,$(PPS_SEED_$*),$(PPS_SCHED_SOURCES) +mode=$* +seed=$(PPS_SEED_$*) $(PPS_ARGS_$*)) \
	  > $(MEAS_BUILD)/pps/$*.log 2>&1; echo "exit $$?" >> $(MEAS_BUILD)/pps/$*.log; }
	@grep '^tb_pps' $(MEAS_BUILD)/pps/$*.log
	@$(call pps_check,$(MEAS_BUILD)/pps/$*.log,meas_pps_$*)
	@if [ $* = rational ]; then $(PYTHON) $(MEAS_UNIT_DIR)/pps_rational.py $(MEAS_BUILD)/pps/rational.txt; fi

$(addprefix test-meas-pps-,$(PPS_TESTS)): test-meas-pps-%:
	@mkdir -p $(MEAS_BUILD)/pps
	{ $(call sim_run,tb_pps,$(PPS_SEED_$*),$(PPS_SOURCES) +mode=$* +seed=$(PPS_SEED_$*) $(PPS_ARGS_$*)) \
	  > $(MEAS_BUILD)/pps/$*.log 2>&1; echo "exit $$?" >> $(MEAS_BUILD)/pps/$*.log; }
	@grep '^tb_pps' $(MEAS_BUILD)/pps/$*.log
	@$(call pps_check,$(MEAS_BUILD)/pps/$*.log,meas_pps_$*)

# the same run to 1,000 pulses, outside make test: about 110 million core cycles
.PHONY: test-meas-pps-pulses-1000
test-meas-pps-pulses-1000:
	@mkdir -p $(MEAS_BUILD)/pps
	{ $(call sim_run,tb_pps,1,$(PPS_SOURCES) +mode=pulses +seed=1 +pulses=1000 +max_cycles=1000000000) \
	  > $(MEAS_BUILD)/pps/pulses-1000.log 2>&1; echo "exit $$?" >> $(MEAS_BUILD)/pps/pulses-1000.log; }
	@grep '^tb_pps' $(MEAS_BUILD)/pps/pulses-1000.log
	@$(call pps_check,$(MEAS_BUILD)/pps/pulses-1000.log,meas_pps_pulses_1000)

# the model's own directed cases, worked out by hand
test-meas-pps-model:
	@mkdir -p $(MEAS_BUILD)/pps
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -o $(MEAS_BUILD)/pps/pps_model_test \
	  $(MEAS_UNIT_DIR)/pps_model_test.cpp dv/model/kg_model_pps.cpp
	$(MEAS_BUILD)/pps/pps_model_test > $(MEAS_BUILD)/pps/model.log 2>&1; status=$$?; cat $(MEAS_BUILD)/pps/model.log; \
	  test $$status -eq 0 && grep -q '^pps_model_test: [1-9][0-9]* passed, 0 failed$$' $(MEAS_BUILD)/pps/model.log

UNIT_TESTS += test-meas-pps
