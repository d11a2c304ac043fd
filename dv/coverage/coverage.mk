# line and branch coverage of the unit testbenches and the top-level tests in Verilator

COV_DIR := dv/coverage
COV_BUILD ?= $(BUILD)/coverage
COV_MIN ?= 90
COV_JOBS ?= 4
COV_TIMEOUT ?= 7200
VERILATOR_COVERAGE ?= verilator_coverage

COV_OUT = $(abspath $(COV_BUILD))
COV_DATA = $(COV_OUT)/data
COV_LOGS = $(COV_OUT)/logs

# the unit tests as make test runs them, and the top-level tests that make test runs in
# Verilator
COV_UNIT_TARGETS ?= $(UNIT_TESTS)
COV_TOP_TARGETS ?= $(foreach t,$(DV_TOP_TARGETS),$(if $(findstring -verilator-,$(t)),$(t))) target1

# units: the testbench command of each unit makefile goes to the coverage runner in place of
# the simulator, which builds it in Verilator
COV_UNIT_SIM = $(PYTHON) $(abspath $(COV_DIR))/cov_run.py --work $(COV_OUT)/units-obj \
  --data $(COV_DATA) --verilator "$(VERILATOR)" --timeout $(COV_TIMEOUT) --
COV_UNIT_OVERRIDES = BUILD=$(COV_OUT)/units 'SIM=$(COV_UNIT_SIM)' SIM_FLAGS= \
  'SIM_RANDOM_STATE=--random-start $$(1) --random-module $$(2)'

# top level: the harness build with coverage and a bound module that writes the data at
# the end of each run
COV_TOP_VERILATOR = $(VERILATOR) --coverage-line --coverage-user -Wno-fatal \
  $(abspath $(COV_DIR))/kg_cov_final.sv $(abspath $(COV_DIR))/kg_cov_final.cpp
COV_TOP_OVERRIDES = BUILD=$(COV_OUT)/top 'VERILATOR=$(COV_TOP_VERILATOR)' \
  CXX=$(abspath $(COV_DIR))/cov_cxx.sh

# the tests run on the binary built before them, even when a source changed since
cov_top_bin = $(COV_OUT)/top/dv/verilator-$(1)/kg_top_bench

# $(call cov_build_of,top target): the build a top-level target runs on
cov_build_of = $(if $(filter target1,$(1)),$(DV_T1_BUILD),$(word 4,$(subst -, ,$(1))))

# $(call cov_sub_make,label,target,overrides): one sub-make whose exit status is recorded;
# the rule itself never fails, so every other run goes on
define cov_sub_make
	@mkdir -p $(COV_LOGS) $(COV_DATA)
	@COV_LABEL=$(1) COV_DATA_DIR=$(COV_DATA) $(MAKE) -k --no-print-directory $(2) $(3) \
	  > $(COV_LOGS)/$(1).log 2>&1; status=$$?; echo $$status > $(COV_LOGS)/$(1).status; \
	  echo "$(1): exit $$status"
endef

.PHONY: coverage coverage-runs coverage-unit-runs coverage-top-runs coverage-report
.PHONY: $(addprefix cov-unit-,$(COV_UNIT_TARGETS)) $(addprefix cov-top-,$(COV_TOP_TARGETS))

coverage:
	rm -rf $(COV_DATA) $(COV_LOGS) $(COV_OUT)/units-obj/runs.tsv $(COV_OUT)/units-obj/builds
	$(MAKE) --no-print-directory -j $(COV_JOBS) coverage-runs
	$(MAKE) --no-print-directory coverage-report

coverage-runs: coverage-unit-runs coverage-top-runs
coverage-unit-runs: $(addprefix cov-unit-,$(COV_UNIT_TARGETS))
coverage-top-runs: $(addprefix cov-top-,$(COV_TOP_TARGETS))

$(addprefix cov-unit-,$(COV_UNIT_TARGETS)): cov-unit-%:
	$(call cov_sub_make,$*,$*,$(COV_UNIT_OVERRIDES))

# each build of the top level is made once, before the tests that share it
define COV_TOP_BUILD_RULE
.PHONY: cov-top-build-$(1)
cov-top-build-$(1):
	@mkdir -p $(COV_LOGS)
	@sha1sum $$(sort $$(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh rtl/include/*/*.vh)) \
	  > $(COV_LOGS)/build-top-$(1).rtl
	$$(call cov_sub_make,build-top-$(1),dv-build-verilator-$(1),$$(COV_TOP_OVERRIDES))
endef

$(foreach b,$(BUILDS),$(eval $(call COV_TOP_BUILD_RULE,$(b))))

define COV_TOP_RULE
cov-top-$(1): cov-top-build-$(call cov_build_of,$(1))
	@if [ "$$$$(cat $(COV_LOGS)/build-top-$(call cov_build_of,$(1)).status)" != 0 ]; then \
	  echo 2 > $(COV_LOGS)/$(1).status; \
	  echo "not run, the $(call cov_build_of,$(1)) top level failed to build" > $(COV_LOGS)/$(1).log; \
	  echo "$(1): not run, build failed"; \
	else :; fi
	@[ -f $(COV_LOGS)/$(1).status ] || { \
	  COV_LABEL=$(1) COV_DATA_DIR=$(COV_DATA) $(MAKE) -k --no-print-directory $(1) \
	  $$(COV_TOP_OVERRIDES) -o $$(call cov_top_bin,$(call cov_build_of,$(1))) \
	  > $(COV_LOGS)/$(1).log 2>&1; status=$$$$?; \
	  echo $$$$status > $(COV_LOGS)/$(1).status; echo "$(1): exit $$$$status"; }
endef

$(foreach t,$(COV_TOP_TARGETS),$(eval $(call COV_TOP_RULE,$(t))))

# merge, annotate and judge
coverage-report:
	$(PYTHON) $(COV_DIR)/cov_report.py --data $(COV_DATA) --logs $(COV_LOGS) \
	  --runs $(COV_OUT)/units-obj --out $(COV_OUT)/report --top-builds "$(BUILDS)" \
	  --exclusions $(COV_DIR)/exclusions.tsv --min $(COV_MIN) \
	  --verilator-coverage $(VERILATOR_COVERAGE) \
	  --units "$(COV_UNIT_TARGETS)" --tops "$(COV_TOP_TARGETS)"
