# resampler and capture unit test: the full run, a run from a random initial state, and a
# run of the one-band small build
RS_DIR := dv/units/rs
RS_BUILD = $(BUILD)/rs
YOSYS ?= yosys
RS_SOURCES = +incdir+rtl/include +incdir+rtl/include/large -F rtl/lib/lib.f -F rtl/rs/rs.f \
  dv/checkers/kg_rs_checker.sv $(RS_DIR)/tb_rs.sv
# the small build: one band, 4,096-point transforms
RS_SOURCES_ONE = +incdir+rtl/include +incdir+rtl/include/small -F rtl/lib/lib.f -F rtl/rs/rs.f \
  dv/checkers/kg_rs_checker.sv $(RS_DIR)/tb_rs.sv -G NB=1 -G FFT_LOG2_MAX=12

.PHONY: test-rs

test-rs:
	@mkdir -p $(RS_BUILD)
	$(PYTHON) $(RS_DIR)/rs_delay.py
	$(PYTHON) $(RS_DIR)/rs_cases.py $(RS_BUILD)/cases --seed 1
	$(call sim_run,tb_rs,1,$(RS_SOURCES) +cases=$(RS_BUILD)/cases) > $(RS_BUILD)/tb_rs.log 2>&1 \
	  || { tail -20 $(RS_BUILD)/tb_rs.log; echo "tb_rs: simulator error"; exit 1; }
	@tail -1 $(RS_BUILD)/tb_rs.log
	@grep -q "^tb_rs: [0-9]* passed, 0 failed" $(RS_BUILD)/tb_rs.log \
	  || { tail -20 $(RS_BUILD)/tb_rs.log; echo "tb_rs: failed"; exit 1; }
	$(call sim_run_random,tb_rs,7,kg_rs_top,$(RS_SOURCES) +cases=$(RS_BUILD)/cases +quick) \
	  > $(RS_BUILD)/tb_rs_random.log 2>&1 \
	  || { tail -20 $(RS_BUILD)/tb_rs_random.log; echo "tb_rs random start: simulator error"; exit 1; }
	@tail -1 $(RS_BUILD)/tb_rs_random.log
	@grep -q "^tb_rs: [0-9]* passed, 0 failed" $(RS_BUILD)/tb_rs_random.log \
	  || { tail -20 $(RS_BUILD)/tb_rs_random.log; echo "tb_rs random start: failed"; exit 1; }
	$(PYTHON) $(RS_DIR)/rs_cases.py $(RS_BUILD)/cases_one --seed 2 --one-band
	$(call sim_run,tb_rs,2,$(RS_SOURCES_ONE) +cases=$(RS_BUILD)/cases_one) \
	  > $(RS_BUILD)/tb_rs_one.log 2>&1 \
	  || { tail -20 $(RS_BUILD)/tb_rs_one.log; echo "tb_rs one band: simulator error"; exit 1; }
	@tail -1 $(RS_BUILD)/tb_rs_one.log
	@grep -q "^tb_rs: [0-9]* passed, 0 failed" $(RS_BUILD)/tb_rs_one.log \
	  || { tail -20 $(RS_BUILD)/tb_rs_one.log; echo "tb_rs one band: failed"; exit 1; }
	sh $(RS_DIR)/rs_band_equiv.sh $(YOSYS) $(RS_BUILD)/band_equiv

UNIT_TESTS += test-rs
