# line, branch and user coverage of the unit testbenches and the top-level tests in Verilator

COV_DIR := dv/coverage
COV_BUILD ?= $(BUILD)/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 7200
VERILATOR_COVERAGE ?= verilator_coverage

COV_OUT = $(abspath $(COV_BUILD))
COV_DATA = $(COV_OUT)/data
COV_LOGS = $(COV_OUT)/logs

# make test runs the directed unit targets through the coverage runner and leaves the
# top-level data of its Verilator runs in DV_COV_DATA; make coverage adds the statistical
# targets at 100 seeds in Verilator (targets 1 and 2 at unit level, target 3 at 35, 40 and
# 45 dB-Hz, target 4, target 1 through the sample path)
COV_UNIT_TARGETS = $(UNIT_TEST_RUNS)
COV_FULL_UNIT_TARGETS := test-acq-target1-100 test-trk-jitter-all test-trk-mon-100
COV_FULL_TOP_TARGETS := target4-full target1-path-full
COV_TOP_TARGETS = $(filter top-%,$(foreach t,$(TOP_TESTS),$(if $(findstring -verilator-,$(t)),$(t))))
COV_TOP_BUILDS = $(sort $(foreach t,$(filter top-%,$(COV_REPORT_TOPS_$(COV_SCOPE))),$(word 4,$(subst -, ,$(t)))) \
  $(if $(filter target4-%,$(COV_REPORT_TOPS_$(COV_SCOPE))),$(DV_T4_BUILD)))
COV_T4_TRIALS_test := 20
COV_T4_TRIALS_full := 100

# units: the testbench command of each unit makefile goes to the coverage runner in place of
# the simulator, which builds it in Verilator; the random-start runs written with
# sim_run_random stay in the simulator, where they take a fifth of the time, and count no
# coverage
COV_UNIT_SIM = $(PYTHON) $(abspath dv/timed.py) --table $(TIMES_TABLE) --timeout $(COV_TIMEOUT) \
  --label $$@ -- $(PYTHON) $(abspath $(COV_DIR))/cov_run.py --work $(COV_OUT)/units-obj \
  --data $(COV_DATA) --verilator "$(VERILATOR)" --timeout $(COV_TIMEOUT) --
COV_UNIT_OVERRIDES = BUILD=$(COV_OUT)/units TIMES_TABLE=$(TIMES_TABLE) 'SIM=$(COV_UNIT_SIM)' SIM_FLAGS= \
  'SIM_RANDOM_STATE=--random-start $$(1) --random-module $$(2)'

.PHONY: coverage coverage-full-runs coverage-report
.PHONY: $(addprefix cov-unit-,$(COV_UNIT_TARGETS) $(COV_FULL_UNIT_TARGETS))

# the excerpt of a failed unit target: every failed closing line, failing item and make error
# of the whole log, because the cases of one target end in any order, then the log's last
# lines that are not among them
COV_EXCERPT = '/^[^ ]+: +[0-9]+ passed, [1-9][0-9]* failed$$/ || /^[^ ]+ failed: / || \
  /^make(\[[0-9]+\])?: \*\*\* / { hit[NR] = 1 } { line[NR] = $$0 } \
  END { for (i = 1; i <= NR; i++) if (hit[i]) print line[i]; \
  for (i = (NR > 30 ? NR - 29 : 1); i <= NR; i++) if (!hit[i]) print line[i] }'

# one sub-make per unit target, with its exit status recorded for the report; the earlier
# data of the same label goes first (every unit testbench top is named tb_*)
$(addprefix cov-unit-,$(COV_UNIT_TARGETS) $(COV_FULL_UNIT_TARGETS)): cov-unit-%:
	@mkdir -p $(COV_LOGS) $(COV_DATA)
	@rm -f $(COV_DATA)/$*-tb_*.dat $(COV_LOGS)/$*.status
	@status=0; COV_LABEL=$* COV_DATA_DIR=$(COV_DATA) $(MAKE) -k --no-print-directory $* \
	  $(COV_UNIT_OVERRIDES) > $(COV_LOGS)/$*.log 2>&1 || status=$$?; \
	  echo $$status > $(COV_LOGS)/$*.status; \
	  if [ $$status -eq 0 ]; then tail -n 4 $(COV_LOGS)/$*.log; \
	  else awk $(COV_EXCERPT) $(COV_LOGS)/$*.log; fi; \
	  echo "$*: exit $$status (unit testbench in Verilator, log $(COV_LOGS)/$*.log)"; exit $$status

coverage-full-runs: $(addprefix cov-unit-,$(COV_FULL_UNIT_TARGETS)) $(COV_FULL_TOP_TARGETS)

# make coverage runs make test, make test-long and the full trials, then judges; CI runs make
# test and then coverage-report, which judges make test's runs alone
coverage:
	-$(MAKE) --no-print-directory -k test test-long coverage-full-runs
	$(MAKE) --no-print-directory coverage-report COV_SCOPE=full

COV_SCOPE ?= test
COV_REPORT_UNITS_test = $(filter-out $(patsubst cov-unit-%,%,$(TEST_LONG)),$(COV_UNIT_TARGETS))
COV_REPORT_UNITS_full = $(COV_UNIT_TARGETS) $(COV_FULL_UNIT_TARGETS)
COV_REPORT_TOPS_test = $(filter-out $(TEST_LONG),$(COV_TOP_TARGETS)) \
  $(if $(filter target4,$(TEST_LONG)),,$(COV_T4_LABELS))
COV_REPORT_TOPS_full = $(COV_TOP_TARGETS) $(COV_T4_LABELS)
COV_T4_LABELS = $(foreach n,$(shell seq 1 $(COV_T4_TRIALS_$(COV_SCOPE))),target4-$(DV_T4_SIM)-$(DV_T4_BUILD)-$(n))

# merge, annotate and judge; every Verilator run of make test must have left data
coverage-report:
	$(PYTHON) $(COV_DIR)/cov_report.py --data $(COV_DATA) --logs $(COV_LOGS) \
	  --runs $(COV_OUT)/units-obj --out $(COV_OUT)/report \
	  --top-data $(DV_COV_DATA) --top-records "$(foreach b,$(COV_TOP_BUILDS),$(DV_OUT)/verilator-$(b)/rtl.sha1)" \
	  --top-labels "$(COV_REPORT_TOPS_$(COV_SCOPE))" \
	  --exclusions $(COV_DIR)/exclusions.tsv --min $(COV_MIN) \
	  --verilator-coverage $(VERILATOR_COVERAGE) \
	  --units "$(COV_REPORT_UNITS_$(COV_SCOPE))" --tops ""
