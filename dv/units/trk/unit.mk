# tracking unit testbench: closed loop on model dumps, bit-exact updates, target 3 jitter
TRK_SOURCES := +incdir+$(CURDIR)/rtl/include +incdir+$(CURDIR)/rtl/include/large \
  -F $(CURDIR)/rtl/trk/trk.f $(CURDIR)/rtl/lib/kg_lib_cordic.v $(CURDIR)/rtl/lib/kg_lib_ram_1r1w.v \
  $(CURDIR)/dv/checkers/kg_trk_checker.sv \
  $(CURDIR)/dv/units/trk/tb_trk.sv $(CURDIR)/dv/units/trk/trk_model.cpp

# a run passes only with its closing line and no failure
trk_check = grep -q '^tb_trk: [0-9]* passed, 0 failed$$' $(1) || { tail -n 30 $(1); exit 1; }

.PHONY: test-trk
UNIT_TESTS += test-trk

test-trk:
	mkdir -p $(BUILD)/trk
	cd $(BUILD)/trk && { $(call sim_run,tb_trk,1,$(TRK_SOURCES)) > tb_trk.log 2>&1; \
	  echo "exit $$?" >> tb_trk.log; }
	grep -E '^(jitter|C/N0 estimate|pull-in)' $(BUILD)/trk/tb_trk.log
	$(call trk_check,$(BUILD)/trk/tb_trk.log)
	grep -q '^exit 0$$' $(BUILD)/trk/tb_trk.log
	cd $(BUILD)/trk && { $(call sim_run_random,tb_trk,7,kg_trk_top,$(TRK_SOURCES)) \
	  > tb_trk_random.log 2>&1; echo "exit $$?" >> tb_trk_random.log; }
	$(call trk_check,$(BUILD)/trk/tb_trk_random.log)
	grep -q '^exit 0$$' $(BUILD)/trk/tb_trk_random.log
	@grep '^tb_trk:' $(BUILD)/trk/tb_trk.log $(BUILD)/trk/tb_trk_random.log

# the same testbench in Verilator from the random start state of seed 1; its figures must equal
# those of the simulator run of test-trk, line for line
TRK_VL_OUT = $(BUILD)/trk/verilator
TRK_VL_BIN = $(TRK_VL_OUT)/obj/tb_trk
TRK_FIGURES = grep -E '^(jitter|C/N0 estimate|pull-in)'

$(TRK_VL_BIN): $(filter-out +% -F,$(TRK_SOURCES)) $(wildcard rtl/trk/*.v rtl/trk/*.vh) \
  $(RTL_DIR)/lint_waivers.vlt
	mkdir -p $(TRK_VL_OUT)
	+$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps -O2 --top-module tb_trk -Mdir $(TRK_VL_OUT)/obj -o tb_trk \
	  $(CURDIR)/$(RTL_DIR)/lint_waivers.vlt $(TRK_SOURCES) > $(TRK_VL_OUT)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)' $(TRK_VL_OUT)/build.log | head -20; exit 1; }

.PHONY: test-trk-verilator
UNIT_TESTS += test-trk-verilator

test-trk-verilator: $(TRK_VL_BIN) test-trk
	cd $(TRK_VL_OUT) && { ./obj/tb_trk +verilator+rand+reset+2 +verilator+seed+1 > tb_trk.log 2>&1; \
	  echo "exit $$?" >> tb_trk.log; }
	$(TRK_FIGURES) $(TRK_VL_OUT)/tb_trk.log
	$(call trk_check,$(TRK_VL_OUT)/tb_trk.log)
	grep -q '^exit 0$$' $(TRK_VL_OUT)/tb_trk.log
	$(TRK_FIGURES) $(BUILD)/trk/tb_trk.log > $(TRK_VL_OUT)/figures_sim.txt
	$(TRK_FIGURES) $(TRK_VL_OUT)/tb_trk.log > $(TRK_VL_OUT)/figures_verilator.txt
	test -s $(TRK_VL_OUT)/figures_sim.txt
	diff $(TRK_VL_OUT)/figures_sim.txt $(TRK_VL_OUT)/figures_verilator.txt
	@grep '^tb_trk:' $(TRK_VL_OUT)/tb_trk.log

# target 3 on many seeds, the jitter part alone, one make target and log per seed, so that
# make -j runs the seeds beside the other jobs
TRK_JITTER_SEEDS := $(shell seq 1 100)
TRK_JITTER_TEST_SEEDS := $(wordlist 1,20,$(TRK_JITTER_SEEDS))

define trk_jitter_seed
.PHONY: trk-jitter-seed$(1)
trk-jitter-seed$(1):
	rm -rf $(BUILD)/trk/jitter/seed$(1) && mkdir -p $(BUILD)/trk/jitter/seed$(1)
	cd $(BUILD)/trk/jitter/seed$(1) && { $$(call sim_run,tb_trk,$(1),$$(TRK_SOURCES) +trial=$(1) \
	  +jitter_only) > tb_trk.log 2>&1; echo "exit $$$$?" >> tb_trk.log; }
endef

$(foreach n,$(TRK_JITTER_SEEDS),$(eval $(call trk_jitter_seed,$(n))))

.PHONY: test-trk-jitter test-trk-jitter-all
UNIT_TESTS += test-trk-jitter

test-trk-jitter: $(addprefix trk-jitter-seed,$(TRK_JITTER_TEST_SEEDS))
	$(PYTHON) dv/units/trk/jitter_summary.py trk_jitter 20 \
	  $(foreach n,$(TRK_JITTER_TEST_SEEDS),$(BUILD)/trk/jitter/seed$(n)/tb_trk.log)

# the hundred seeds of make coverage
test-trk-jitter-all: $(addprefix trk-jitter-seed,$(TRK_JITTER_SEEDS))
	$(PYTHON) dv/units/trk/jitter_summary.py trk_jitter_all 100 \
	  $(foreach n,$(TRK_JITTER_SEEDS),$(BUILD)/trk/jitter/seed$(n)/tb_trk.log)

# target 3 on the fixed-point model alone: the design's discriminator against an exact
# arctangent and a linear one, pooled over 100 seeds, and seed 19 in detail (figures only)
.PHONY: trk-jitter-study
trk-jitter-study:
	mkdir -p $(BUILD)/trk/study
	$(CXX) -O2 -std=c++17 -o $(BUILD)/trk/study/jitter_study dv/units/trk/jitter_study.cpp
	$(BUILD)/trk/study/jitter_study 100 19 | tee $(BUILD)/trk/study/study.log
include dv/units/trk/mon.mk
