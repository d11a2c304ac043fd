# code generator unit test: generator cases under lane load, the Gold invariant on the
# generated C/A chips, a run from a random initial state and a run with the small build's
# single lane
CG_DIR := dv/units/cg
CG_BUILD = $(BUILD)/cg
CG_SOURCES = +incdir+rtl/include +incdir+rtl/include/large -F rtl/lib/lib.f -F rtl/cg/cg.f \
  dv/checkers/kg_cg_checker.sv $(CG_DIR)/tb_cg.sv

.PHONY: test-cg

test-cg:
	@mkdir -p $(CG_BUILD)/random
	$(PYTHON) $(CG_DIR)/cg_cases.py $(CG_BUILD)/cases --seed 1
	$(call sim_run,tb_cg,1,$(CG_SOURCES) +cases=$(CG_BUILD)/cases +out=$(CG_BUILD)) \
	  > $(CG_BUILD)/tb_cg.log 2>&1 \
	  || { tail -20 $(CG_BUILD)/tb_cg.log; echo "tb_cg: simulator error"; exit 1; }
	@tail -1 $(CG_BUILD)/tb_cg.log
	@grep -q "^tb_cg: [0-9]* passed, 0 failed" $(CG_BUILD)/tb_cg.log \
	  || { tail -20 $(CG_BUILD)/tb_cg.log; echo "tb_cg: failed"; exit 1; }
	$(PYTHON) $(CG_DIR)/cg_gold.py $(CG_BUILD)/gen_out.hex
	$(call sim_run_random,tb_cg,5,kg_cg_top,$(CG_SOURCES) +cases=$(CG_BUILD)/cases \
	  +out=$(CG_BUILD)/random) > $(CG_BUILD)/tb_cg_random.log 2>&1 \
	  || { tail -20 $(CG_BUILD)/tb_cg_random.log; echo "tb_cg random start: simulator error"; exit 1; }
	@tail -1 $(CG_BUILD)/tb_cg_random.log
	@grep -q "^tb_cg: [0-9]* passed, 0 failed" $(CG_BUILD)/tb_cg_random.log \
	  || { tail -20 $(CG_BUILD)/tb_cg_random.log; echo "tb_cg random start: failed"; exit 1; }

	@mkdir -p $(CG_BUILD)/one_lane
	$(call sim_run,tb_cg,3,-GNLANE=1 $(subst include/large,include/small,$(CG_SOURCES)) \
	  +cases=$(CG_BUILD)/cases +out=$(CG_BUILD)/one_lane) > $(CG_BUILD)/tb_cg_one_lane.log 2>&1 \
	  || { tail -20 $(CG_BUILD)/tb_cg_one_lane.log; echo "tb_cg one lane: simulator error"; exit 1; }
	@tail -1 $(CG_BUILD)/tb_cg_one_lane.log
	@grep -q "^tb_cg: [0-9]* passed, 0 failed" $(CG_BUILD)/tb_cg_one_lane.log \
	  || { tail -20 $(CG_BUILD)/tb_cg_one_lane.log; echo "tb_cg one lane: failed"; exit 1; }

UNIT_TESTS += test-cg
