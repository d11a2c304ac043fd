# Kriens-GNSS build and test
BUILD ?= build
SEEDS ?= 20
JOBS ?= $(shell nproc)
PYTHON ?= python3

BUILDS := large small
RTL_DIR := rtl
FILELIST_large := $(RTL_DIR)/kg_large.f
FILELIST_small := $(RTL_DIR)/kg_small.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

UNIT_TESTS :=
TOP_TESTS :=

# make test runs each directed unit testbench once, in Verilator with coverage
# (dv/coverage/coverage.mk), so that make coverage reads its data, the 20 seeds of the
# statistical unit targets in the simulator, where a trial runs about five times as fast
# (make coverage runs their 100 seeds in Verilator), and the unit proofs as they are. make
# test-<unit> runs a unit testbench in the simulator, as the mutants do.
# test-trk-verilator, which compares the two simulators, has its own target.
UNIT_DIRECT_TESTS := test-acq-target1 test-trk-jitter test-acq-energy-proof test-corr-equiv
UNIT_TEST_RUNS = $(filter-out test-trk-verilator $(UNIT_DIRECT_TESTS),$(UNIT_TESTS))

.DEFAULT_GOAL := all
include tools/tools.mk

# every simulator run of a make target is timed into $(BUILD)/times.tsv under the target's
# name, and fails after DV_TIMEOUT seconds
DV_SIM_TOOL := $(SIM)
TIMES_TABLE ?= $(abspath $(BUILD))/times.tsv
SIM = $(call DV_TIMED,$@) $(DV_SIM_TOOL)
SIM_RANDOM = $(call DV_TIMED,$@-random) $(SIM_TOOL)

.PHONY: all lint test unit-test top-test test-long mutants simrate clean

all: lint elab test

-include $(sort $(wildcard dv/units/*/unit.mk))
-include dv/top/top.mk
-include $(filter-out dv/top/top.mk,$(sort $(wildcard dv/top/*.mk)))
-include dv/coverage/coverage.mk
-include syn/syn.mk
-include dv/formal/formal.mk
include dv/mutants/mutants.mk

# make test runs every case at least once, and make test-long holds only second runs of the
# same cases in the other simulator or build: the long single-band tests in the simulator
# (DV_LONG_SECOND, dv/top/top.mk), the longer paired tests on the large build in Verilator and
# on the small build in the simulator, whose make test run is on the small build in
# Verilator, which counts coverage, the small build's run of the 64 starts, and target 4's 20
# trials through the whole top, whose make test run is the acquisition unit's
# test-acq-target4. The short paired tests keep both runs in make test.
TEST_LONG_PAIRED := host_live track_overlay track_word11 acq_window_edge track_epochs acq_wrap \
  records acq_flip_chirp target1_strong acq_flip_coarse host_softrst_jobs
TOP_TESTS += $(patsubst %,top-%-verilator-small-1,$(TEST_LONG_PAIRED))
TEST_LONG := $(DV_LONG_SECOND) target4 $(patsubst %,top-%-verilator-large-1,$(TEST_LONG_PAIRED)) \
  $(patsubst %,top-%-sim-small-1,$(TEST_LONG_PAIRED)) \
  top-target1-verilator-large-signal top-target1-verilator-large-noise top-track_starts-sim-small-1

# lint: Verilator with every warning, and slang, on each shipped build
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module kg_top -F $(FILELIST_$*) \
	  $(RTL_DIR)/lint_waivers.vlt

lint-slang-%:
	$(SLANG) --top kg_top -F $(FILELIST_$*) --error-limit 20 -Werror

test: unit-test top-test

unit-test: $(filter-out $(TEST_LONG),$(addprefix cov-unit-,$(UNIT_TEST_RUNS)) $(UNIT_DIRECT_TESTS))

top-test: $(filter-out $(TEST_LONG),$(TOP_TESTS))

# the second runs, which make coverage runs with make test
test-long: $(TEST_LONG)

clean:
	rm -rf $(BUILD)
