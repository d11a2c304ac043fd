# correlator engine unit tests: each case writes its stimulus, runs the testbench in the
# simulator with the bound checkers, and compares the log with the reference model.
# A case is named test-build, with -random for a random initial state of the engine.
CORR_DIR := dv/units/corr
CORR_BUILD = $(BUILD)/corr
CORR_SOURCES = rtl/lib/kg_lib_ram_1r1w.v -F rtl/cg/cg.f -F rtl/corr/corr.f \
  dv/checkers/kg_cg_checker.sv dv/checkers/kg_corr_checker.sv dv/checkers/kg_corr_cover.sv \
  $(CORR_DIR)/tb_corr.sv
CORR_CASES := basic-large stress-large stress-small epoch-large epoch-small meet-large \
  missed-large missed-small dead-large reset-large solo-large loaded-large solo-small \
  loaded-small overload-small overload-large race-large race-small stress-large-random \
  basic-small-random overrun-large overrun-small epochign-large epochign-small gap-large \
  gap-small stresscg-large basiccg-small period-large period-small periodcg-large \
  startrst-large startrst-small startrst-large-random starts-large starts-small overlay-large \
  overlay-small restart-large restart-small edge-large edge-small recfgstop-large \
  recfgstop-small switch-large switch-small clear-large clear-small latchscope-large \
  latchscope-small sticky-large sticky-small resetstart-large resetstart-small hold-large \
  hold-small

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

# reset values that no port shows, each proven by a miter of the line's two versions with a
# control that must be seen: start_gen is written in every cycle and read only with
# start_valid (scheduler at NCH = 4 and NLANE = 2, start_gen shown only with start_valid),
# lat_hi_q is written at the latch sample before its stages read it, and the round-robin
# mask picks the same from zeros as from ones (the pick alone, at NCH = 4 and NLANE = 2)
YOSYS ?= yosys
YOSYS_ABC ?= yosys-abc
CORR_EQUIV = $(PYTHON) dv/units/fe/reset_equiv.py --yosys $(YOSYS) --abc $(YOSYS_ABC) --one-clock \
  --incdir rtl/include --incdir rtl/include/large --incdir rtl/corr --reset rst_n
CORR_EQUIV_TESTS := start_gen start_gen_seen lat_hi lat_hi_seen upper upper_seen
CORR_GEN_ZERO := "start_gen <= {KG_CHGEN_W{1'b0}};"
CORR_GEN_ONES := "start_gen <= {KG_CHGEN_W{1'b1}};"
CORR_LAT_FILES := rtl/cg/kg_cg_lfsr.v rtl/corr/kg_corr_add32.v rtl/corr/kg_corr_lane_carry.v \
  rtl/corr/kg_corr_lane_chip.v \
  rtl/corr/kg_corr_lane_gen.v \
  rtl/corr/kg_corr_sincos.v rtl/corr/kg_corr_lane_acc.v rtl/corr/kg_corr_lane_latch.v \
  rtl/corr/kg_corr_lane_fetch.v rtl/corr/kg_corr_lane_nco.v \
  rtl/corr/kg_corr_lane.v

.PHONY: test-corr-equiv $(addprefix test-corr-equiv-,$(CORR_EQUIV_TESTS))

test-corr-equiv: $(addprefix test-corr-equiv-,$(CORR_EQUIV_TESTS))

# the control shows start_gen unmasked, so the changed reset value must be seen
test-corr-equiv-start_gen test-corr-equiv-start_gen_seen: test-corr-equiv-%:
	@mkdir -p $(CORR_BUILD)/equiv
	$(PYTHON) $(CORR_DIR)/corr_equiv_wrap.py --file rtl/corr/kg_corr_sched.v \
	  --module kg_corr_sched --port start_gen \
	  --valid $(if $(findstring seen,$*),"1'b1",start_valid) --param NCH=4 --param NLANE=2 \
	  --source rtl/lib/kg_lib_ram_1r1w.v --source rtl/corr/kg_corr_first.v \
	  --source rtl/corr/kg_corr_sched_pick.v \
	  --source rtl/corr/kg_corr_sched_svc.v --source rtl/corr/kg_corr_sched_status.v \
	  $(CORR_BUILD)/equiv/$*
	$(CORR_EQUIV) --name corr_equiv_$* --top kg_corr_sched_seen \
	  --flist $(CORR_BUILD)/equiv/$*/files.f --file $(abspath rtl/corr/kg_corr_sched_svc.v) \
	  --a $(CORR_GEN_ZERO) --b $(CORR_GEN_ONES) $(if $(findstring seen,$*),--expect-seen) \
	  $(CORR_BUILD)/equiv/$*/proof > $(CORR_BUILD)/equiv_$*.txt 2>&1 \
	  || { cat $(CORR_BUILD)/equiv_$*.txt; exit 1; }
	@cat $(CORR_BUILD)/equiv_$*.txt

# the control changes the value written at the latch sample, which must be seen
test-corr-equiv-lat_hi test-corr-equiv-lat_hi_seen: test-corr-equiv-%:
	@mkdir -p $(CORR_BUILD)/equiv/$*
	@printf '%s\n' $(abspath $(CORR_LAT_FILES)) > $(CORR_BUILD)/equiv/$*/files.f
	$(CORR_EQUIV) --name corr_equiv_$* --top kg_corr_lane \
	  --flist $(CORR_BUILD)/equiv/$*/files.f --file $(abspath rtl/corr/kg_corr_lane_latch.v) \
	  $(if $(findstring seen,$*),--a "lat_hi_q <= carr_hi;" --expect-seen, \
	  --a "lat_hi_q <= {KG_NCO_W{1'b0}};") --b "lat_hi_q <= {KG_NCO_W{1'b1}};" \
	  $(CORR_BUILD)/equiv/$*/proof > $(CORR_BUILD)/equiv_$*.txt 2>&1 \
	  || { cat $(CORR_BUILD)/equiv_$*.txt; exit 1; }
	@cat $(CORR_BUILD)/equiv_$*.txt

# the control clears the lowest bit of the mask, which must be seen
CORR_UPPER_ZERO := "upper_q <= {NCH{1'b0}};"
CORR_UPPER_ONES := "upper_q <= {NCH{1'b1}};"
CORR_UPPER_LOW := "upper_q <= {{(NCH - 1) {1'b1}}, 1'b0};"

test-corr-equiv-upper test-corr-equiv-upper_seen: test-corr-equiv-%:
	@mkdir -p $(CORR_BUILD)/equiv
	$(PYTHON) $(CORR_DIR)/corr_equiv_wrap.py --file rtl/corr/kg_corr_sched_pick.v \
	  --module kg_corr_sched_pick --port pick --valid "1'b1" --param NCH=4 --param NLANE=2 \
	  --source rtl/corr/kg_corr_first.v $(CORR_BUILD)/equiv/$*
	$(CORR_EQUIV) --name corr_equiv_$* --top kg_corr_sched_pick_seen \
	  --flist $(CORR_BUILD)/equiv/$*/files.f --file $(abspath rtl/corr/kg_corr_sched_pick.v) \
	  --a $(CORR_UPPER_ZERO) $(if $(findstring seen,$*),--b $(CORR_UPPER_LOW) --expect-seen, \
	  --b $(CORR_UPPER_ONES)) \
	  $(CORR_BUILD)/equiv/$*/proof > $(CORR_BUILD)/equiv_$*.txt 2>&1 \
	  || { cat $(CORR_BUILD)/equiv_$*.txt; exit 1; }
	@cat $(CORR_BUILD)/equiv_$*.txt

UNIT_TESTS += test-corr test-corr-equiv

# the same cases built in Verilator through the coverage runner, checked as in the simulator
CORR_VERILATOR_CASES := basic-large stress-small epoch-large overload-small starts-large \
  overlay-small
CORR_VERILATOR_OUT = $(abspath $(BUILD))/corr-verilator

.PHONY: test-corr-verilator

test-corr-verilator:
	$(MAKE) --no-print-directory BUILD=$(CORR_VERILATOR_OUT) SIM_FLAGS= \
	  'SIM=$(PYTHON) $(abspath dv/coverage/cov_run.py) --work $(CORR_VERILATOR_OUT)/obj \
	  --data $(CORR_VERILATOR_OUT)/data --verilator "$(VERILATOR)" --timeout 7200 --' \
	  $(addprefix test-corr-,$(CORR_VERILATOR_CASES))
