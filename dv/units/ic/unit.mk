# interference canceller unit tests
IC_UNIT_DIR := dv/units/ic
IC_BUILD = $(BUILD)/ic
IC_RTL := -F rtl/ic/ic.f +incdir+rtl/include +incdir+rtl/include/large
IC_CHECKERS := dv/checkers/kg_ic_checker.sv dv/checkers/kg_ic_cover.sv
IC_TESTS := requant random_init tones two_tones equal_tones sweep weak late_tone held saturated \
  controls
IC_SEED_random_init := $(call SIM_RANDOM_STATE,11,kg_ic_band)

YOSYS ?= yosys
YOSYS_ABC ?= yosys-abc

.PHONY: test-ic $(addprefix test-ic-,$(IC_TESTS)) test-ic-equiv-full_word

test-ic: $(addprefix test-ic-,$(IC_TESTS)) test-ic-equiv-full_word

$(addprefix test-ic-,$(IC_TESTS)): test-ic-%:
	@mkdir -p $(IC_BUILD)/$*
	$(PYTHON) $(IC_UNIT_DIR)/ic_test.py gen $* $(IC_BUILD)/$*
	$(SIM) $(SIM_FLAGS) $(IC_RTL) $(IC_CHECKERS) $(IC_UNIT_DIR)/tb_ic.sv --top tb_ic \
	  $(IC_SEED_$*) +stim=$(IC_BUILD)/$*/stim.txt +log=$(IC_BUILD)/$*/log.txt \
	  > $(IC_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(IC_BUILD)/$*/sim.txt; echo "ic_$*: simulation failed"; exit 1; }
	@grep -q "^tb_ic: [0-9]* passed, 0 failed" $(IC_BUILD)/$*/sim.txt \
	  || { tail -20 $(IC_BUILD)/$*/sim.txt; echo "ic_$*: testbench failed"; exit 1; }
	$(PYTHON) $(IC_UNIT_DIR)/ic_test.py check $* $(IC_BUILD)/$*

# the reset value of the strobe flag is never read: the flag is written with every request
# before the request is decoded, so either reset value gives the same ports. The control
# changes the reset value of the request flag, which must be seen.
IC_EQUIV = $(PYTHON) dv/units/fe/reset_equiv.py --yosys $(YOSYS) --abc $(YOSYS_ABC) --one-clock \
  --top kg_ic_regs --flist rtl/ic/ic.f --incdir rtl/include --incdir rtl/include/large \
  --reset rst_n --file rtl/ic/kg_ic_regs.v

test-ic-equiv-full_word:
	@mkdir -p $(IC_BUILD)
	$(IC_EQUIV) --name ic_equiv_full_word --a "full_word_q <= 1'b0;" --b "full_word_q <= 1'b1;" \
	  $(IC_BUILD)/equiv_full_word > $(IC_BUILD)/equiv_full_word.txt 2>&1 \
	  || { cat $(IC_BUILD)/equiv_full_word.txt; exit 1; }
	@cat $(IC_BUILD)/equiv_full_word.txt
	$(IC_EQUIV) --name ic_equiv_control --a "req_q       <= 1'b0;" --b "req_q       <= 1'b1;" \
	  --expect-seen $(IC_BUILD)/equiv_control > $(IC_BUILD)/equiv_control.txt 2>&1 \
	  || { cat $(IC_BUILD)/equiv_control.txt; exit 1; }
	@cat $(IC_BUILD)/equiv_control.txt

UNIT_TESTS += test-ic
