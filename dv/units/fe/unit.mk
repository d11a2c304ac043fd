# front-end interface unit tests
FE_UNIT_DIR := dv/units/fe
FE_BUILD = $(BUILD)/fe
FE_RTL := -F rtl/lib/lib.f -F rtl/fe/fe.f +incdir+rtl/include +incdir+rtl/include/large
FE_CHECKERS := dv/checkers/kg_lib_cdc_fifo_checker.sv dv/checkers/kg_fe_checker.sv \
  dv/checkers/kg_fe_pps_checker.sv
# the agc runs close the loop through a front-end model over 500,000 samples each, and the
# overload runs over 196,608
FE_TESTS := pipeline overflow overlong fe_reset fe_reset_short core_reset random_init agc_low agc_mid agc_high \
  agc_overload agc_tone_arrival
FE_SEED_random_init := $(call SIM_RANDOM_STATE,7,kg_fe_band)
# longer runs with the loop at its reset values, 2.6 and 3.1 million samples each
FE_LONG_TESTS := agc_default_low agc_default_high agc_tone agc_tone40
FE_HANDSHAKE_SEEDS := 1 2 3 4 5 6 7 8
FE_EQUIV_TESTS := gap_fill count_reset count_break
YOSYS ?= yosys
YOSYS_ABC ?= yosys-abc

.PHONY: test-fe test-fe-sync_handshake test-fe-agc-long test-fe-equiv-clocks \
  $(addprefix test-fe-equiv-clocks-,gap_fill count_reset) \
  $(addprefix test-fe-,$(FE_TESTS) $(FE_LONG_TESTS)) \
  $(addprefix test-fe-sync_handshake-,$(FE_HANDSHAKE_SEEDS)) \
  $(addprefix test-fe-equiv-,$(FE_EQUIV_TESTS))

test-fe: $(addprefix test-fe-,$(FE_TESTS)) test-fe-sync_handshake \
  $(addprefix test-fe-equiv-,$(FE_EQUIV_TESTS))

test-fe-agc-long: $(addprefix test-fe-,$(FE_LONG_TESTS))

# the gain word handshake of the shared blocks, between two unrelated clocks, with resets of
# either side and of both in mid-traffic
test-fe-sync_handshake: $(addprefix test-fe-sync_handshake-,$(FE_HANDSHAKE_SEEDS))

$(addprefix test-fe-sync_handshake-,$(FE_HANDSHAKE_SEEDS)): test-fe-sync_handshake-%:
	@mkdir -p $(FE_BUILD)/sync_handshake
	$(SIM) $(SIM_FLAGS) -F rtl/lib/lib.f $(FE_UNIT_DIR)/tb_sync_handshake.sv --top tb_sync_handshake \
	  --seed $* > $(FE_BUILD)/sync_handshake/sim_$*.txt 2>&1 \
	  || { tail -20 $(FE_BUILD)/sync_handshake/sim_$*.txt; echo "sync_handshake seed $*: simulation failed"; exit 1; }
	@grep -E "^sync_handshake: [0-9]+ passed, [0-9]+ failed$$" $(FE_BUILD)/sync_handshake/sim_$*.txt \
	  | grep -q " 0 failed$$" \
	  || { tail -20 $(FE_BUILD)/sync_handshake/sim_$*.txt; echo "sync_handshake seed $*: failed"; exit 1; }
	@grep -E "^sync_handshake: " $(FE_BUILD)/sync_handshake/sim_$*.txt

# each test: write the stimulus, run the testbench, compare its log with the model
$(addprefix test-fe-,$(FE_TESTS) $(FE_LONG_TESTS)): test-fe-%:
	@mkdir -p $(FE_BUILD)/$*
	$(PYTHON) $(FE_UNIT_DIR)/fe_test.py gen $* $(FE_BUILD)/$*
	$(SIM) $(SIM_FLAGS) $(FE_RTL) $(FE_CHECKERS) $(FE_UNIT_DIR)/tb_fe.sv --top tb_fe \
	  $(FE_SEED_$*) +stim=$(FE_BUILD)/$*/stim.txt +cmd=$(FE_BUILD)/$*/cmd.txt \
	  +log=$(FE_BUILD)/$*/log.txt $$(cat $(FE_BUILD)/$*/args.txt) > $(FE_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(FE_BUILD)/$*/sim.txt; echo "fe_$*: simulation failed"; exit 1; }
	@grep -q "^tb_fe: [0-9]* passed, 0 failed" $(FE_BUILD)/$*/sim.txt \
	  || { tail -20 $(FE_BUILD)/$*/sim.txt; echo "fe_$*: testbench failed"; exit 1; }
	$(PYTHON) $(FE_UNIT_DIR)/fe_test.py check $* $(FE_BUILD)/$*

# values that no port of kg_fe_band can show: the zero codes of a gap sample in the reader
# (also held by an assertion of the checker) and the reset value of the upper count half,
# which the band reset overwrites before anything reads it. Each proof takes the two clocks
# as one; test-fe-equiv-clocks repeats them with free clocks, which is slow: gap_fill takes
# 10 to 20 minutes, count_reset took 31 minutes once and gave no answer within 68 once.
# count_break is the control: the same change in the band reset branch must be seen.
FE_EQUIV = $(PYTHON) $(FE_UNIT_DIR)/reset_equiv.py --yosys $(YOSYS) --abc $(YOSYS_ABC) \
  --top kg_fe_band --flist rtl/lib/lib.f --flist rtl/fe/fe.f --incdir rtl/include \
  --incdir rtl/include/large --reset rst_n --reset fe_rst_n --file rtl/fe/kg_fe_reader.v
FE_EQUIV_gap_fill := \
  --a "smp_q <= (gap_active | entry_marker) ? {KG_CODE_W{1'b0}} : rd_data[2*KG_CODE_W-1:KG_CODE_W];" \
  --b "smp_q <= (gap_active | entry_marker) ? {KG_CODE_W{1'b1}} : rd_data[2*KG_CODE_W-1:KG_CODE_W];"
FE_EQUIV_count_reset := --a "count_hi_q   <= {HALF_W{1'b0}};" --b "count_hi_q   <= {HALF_W{1'b1}};" \
  --after "assign count = {count_hi_q, count_lo_q};"
FE_EQUIV_count_break := --a "count_hi_q   <= {HALF_W{1'b0}};" --b "count_hi_q   <= {HALF_W{1'b1}};" \
  --after "end else if (band_rst) begin" --expect-seen

$(addprefix test-fe-equiv-,$(FE_EQUIV_TESTS)): test-fe-equiv-%:
	@mkdir -p $(FE_BUILD)/equiv
	$(FE_EQUIV) --one-clock --name fe_equiv_$* $(FE_EQUIV_$*) $(FE_BUILD)/equiv/$* \
	  > $(FE_BUILD)/equiv_$*.txt 2>&1 || { cat $(FE_BUILD)/equiv_$*.txt; exit 1; }
	@cat $(FE_BUILD)/equiv_$*.txt

test-fe-equiv-clocks: $(addprefix test-fe-equiv-clocks-,gap_fill count_reset)

$(addprefix test-fe-equiv-clocks-,gap_fill count_reset): test-fe-equiv-clocks-%:
	@mkdir -p $(FE_BUILD)/equiv_clocks
	$(FE_EQUIV) --name fe_equiv_clocks_$* $(FE_EQUIV_$*) $(FE_BUILD)/equiv_clocks/$* \
	  > $(FE_BUILD)/equiv_clocks_$*.txt 2>&1 || { cat $(FE_BUILD)/equiv_clocks_$*.txt; exit 1; }
	@cat $(FE_BUILD)/equiv_clocks_$*.txt

UNIT_TESTS += test-fe
