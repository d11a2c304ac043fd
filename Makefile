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

.DEFAULT_GOAL := all
include tools/tools.mk

# every simulator run of a make target is timed into $(BUILD)/times.tsv under the target's
# name, and fails after DV_TIMEOUT seconds
DV_SIM_TOOL := $(SIM)
SIM = $(PYTHON) $(abspath dv/timed.py) --table $(abspath $(BUILD))/times.tsv --timeout $(DV_TIMEOUT) \
  --label $@ -- $(DV_SIM_TOOL)

.PHONY: all lint test unit-test top-test mutants simrate clean

all: lint elab test

-include $(sort $(wildcard dv/units/*/unit.mk))
-include dv/top/top.mk
-include $(filter-out dv/top/top.mk,$(sort $(wildcard dv/top/*.mk)))
-include dv/coverage/coverage.mk
-include syn/syn.mk
-include dv/formal/formal.mk
include dv/mutants/mutants.mk

# lint: Verilator with every warning, and slang, on each shipped build
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module kg_top -F $(FILELIST_$*) \
	  $(RTL_DIR)/lint_waivers.vlt

lint-slang-%:
	$(SLANG) --top kg_top -F $(FILELIST_$*) --error-limit 20 -Werror

test: unit-test top-test

unit-test: $(UNIT_TESTS)

top-test: $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
