# line and branch coverage of the unit testbenches and the top-level tests in Verilator

COV_DIR := dv/coverage
COV_BUILD ?= $(BUILD)/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 7200
VERILATOR_COVERAGE ?= verilator_coverage

COV_OUT = $(abspath $(COV_BUILD))
COV_DATA = $(COV_OUT)/data
COV_LOGS = $(COV_OUT)/logs

# the unit tests as make test runs them, in Verilator, with target 3's jitter on all 100 seeds
COV_UNIT_TARGETS ?= $(patsubst test-trk-jitter,test-trk-jitter-all,$(UNIT_TESTS))

# the top level: make test's Verilator build counts coverage and leaves one data file per run in
# DV_COV_DATA, so the top-level tests are not run again here. Coverage adds the trials of the
# statistical targets past make test's 20, whose logs make test left in place.
COV_TOP_TARGETS ?= $(foreach t,$(DV_TOP_TARGETS),$(if $(findstring -verilator-,$(t)),$(t)))
COV_STAT_TARGETS ?= target1-full target4-full
# trials of each statistical target whose data the report requires; CI passes 20 with no
# extra trials, because the 80 more of targets 1 and 4 take about 11,000 CPU seconds
COV_STAT_SEEDS ?= 100
COV_STAT_OVERRIDES = DV_T1_FULL_SIM=verilator DV_T1_FULL_BUILD=$(DV_T1_BUILD)
COV_TOP_BUILDS ?= $(sort $(foreach t,$(COV_TOP_TARGETS),$(word 4,$(subst -, ,$(t)))) $(DV_T1_BUILD) $(DV_T4_BUILD))

# units: the testbench command of each unit makefile goes to the coverage runner in place of
# the simulator, which builds it in Verilator
COV_UNIT_SIM = $(PYTHON) $(abspath $(COV_DIR))/cov_run.py --work $(COV_OUT)/units-obj \
  --data $(COV_DATA) --verilator "$(VERILATOR)" --timeout $(COV_TIMEOUT) --
COV_UNIT_OVERRIDES = BUILD=$(COV_OUT)/units 'SIM=$(COV_UNIT_SIM)' SIM_FLAGS= \
  'SIM_RANDOM_STATE=--random-start $$(1) --random-module $$(2)'

# $(call cov_sub_make,label,target,overrides): one sub-make whose exit status is recorded;
# the rule itself never fails, so every other run goes on
define cov_sub_make
	@mkdir -p $(COV_LOGS) $(COV_DATA)
	@COV_LABEL=$(1) COV_DATA_DIR=$(COV_DATA) $(MAKE) -k --no-print-directory $(2) $(3) \
	  > $(COV_LOGS)/$(1).log 2>&1; status=$$?; echo $$status > $(COV_LOGS)/$(1).status; \
	  echo "$(1): exit $$status"
endef

.PHONY: coverage coverage-runs coverage-unit-runs coverage-stat-runs coverage-report
.PHONY: $(addprefix cov-unit-,$(COV_UNIT_TARGETS)) $(addprefix cov-stat-,$(COV_STAT_TARGETS))

coverage:
	rm -rf $(COV_DATA) $(COV_LOGS) $(COV_OUT)/units-obj/runs.tsv $(COV_OUT)/units-obj/builds
	$(MAKE) --no-print-directory coverage-runs
	$(MAKE) --no-print-directory coverage-report

coverage-runs: coverage-unit-runs coverage-stat-runs
coverage-unit-runs: $(addprefix cov-unit-,$(COV_UNIT_TARGETS))
coverage-stat-runs: $(addprefix cov-stat-,$(COV_STAT_TARGETS))

$(addprefix cov-unit-,$(COV_UNIT_TARGETS)): cov-unit-%:
	$(call cov_sub_make,$*,$*,$(COV_UNIT_OVERRIDES))

$(addprefix cov-stat-,$(COV_STAT_TARGETS)): cov-stat-%:
	$(call cov_sub_make,$*,$*,$(COV_STAT_OVERRIDES))

# merge, annotate and judge; every top-level Verilator test of make test must have left data
coverage-report:
	$(PYTHON) $(COV_DIR)/cov_report.py --data $(COV_DATA) --logs $(COV_LOGS) \
	  --runs $(COV_OUT)/units-obj --out $(COV_OUT)/report \
	  --top-data $(DV_COV_DATA) --top-records "$(foreach b,$(COV_TOP_BUILDS),$(DV_OUT)/verilator-$(b)/rtl.sha1)" \
	  --top-labels "$(COV_TOP_TARGETS) $(foreach n,$(shell seq 1 $(COV_STAT_SEEDS)),target1-verilator-$(DV_T1_BUILD)-signal-$(n) \
	    target1-verilator-$(DV_T1_BUILD)-noise-$(n) target4-$(DV_T4_SIM)-$(DV_T4_BUILD)-$(n))" \
	  --exclusions $(COV_DIR)/exclusions.tsv --min $(COV_MIN) \
	  --verilator-coverage $(VERILATOR_COVERAGE) \
	  --units "$(COV_UNIT_TARGETS)" --tops "$(COV_STAT_TARGETS)"
