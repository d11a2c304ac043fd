# front-end interface unit tests
FE_UNIT_DIR := dv/units/fe
FE_BUILD = $(BUILD)/fe
FE_RTL := -F rtl/lib/lib.f -F rtl/fe/fe.f +incdir+rtl/include +incdir+rtl/include/large
FE_CHECKERS := dv/checkers/kg_lib_cdc_fifo_checker.sv dv/checkers/kg_fe_checker.sv
# the agc runs close the loop through a front-end model over 500,000 samples each
FE_TESTS := pipeline overflow overlong fe_reset core_reset random_init agc_low agc_mid agc_high
FE_SEED_random_init := $(call SIM_RANDOM_STATE,7,kg_fe_band)

.PHONY: test-fe $(addprefix test-fe-,$(FE_TESTS)) test-fe-sync_handshake

test-fe: $(addprefix test-fe-,$(FE_TESTS)) test-fe-sync_handshake

# the gain word handshake of the shared blocks, between two unrelated clocks
test-fe-sync_handshake:
	@mkdir -p $(FE_BUILD)/sync_handshake
	$(SIM) $(SIM_FLAGS) -F rtl/lib/lib.f $(FE_UNIT_DIR)/tb_sync_handshake.sv --top tb_sync_handshake \
	  --seed 3 > $(FE_BUILD)/sync_handshake/sim.txt 2>&1 \
	  || { tail -20 $(FE_BUILD)/sync_handshake/sim.txt; echo "sync_handshake: simulation failed"; exit 1; }
	@grep -E "^sync_handshake: [0-9]+ passed, [0-9]+ failed$$" $(FE_BUILD)/sync_handshake/sim.txt \
	  | grep -q " 0 failed$$" \
	  || { tail -20 $(FE_BUILD)/sync_handshake/sim.txt; echo "sync_handshake: failed"; exit 1; }
	@grep -E "^sync_handshake: " $(FE_BUILD)/sync_handshake/sim.txt

# each test: write the stimulus, run the testbench, compare its log with the model
$(addprefix test-fe-,$(FE_TESTS)): test-fe-%:
	@mkdir -p $(FE_BUILD)/$*
	$(PYTHON) $(FE_UNIT_DIR)/fe_test.py gen $* $(FE_BUILD)/$*
	$(SIM) $(SIM_FLAGS) $(FE_RTL) $(FE_CHECKERS) $(FE_UNIT_DIR)/tb_fe.sv --top tb_fe \
	  $(FE_SEED_$*) +stim=$(FE_BUILD)/$*/stim.txt +cmd=$(FE_BUILD)/$*/cmd.txt \
	  +log=$(FE_BUILD)/$*/log.txt $$(cat $(FE_BUILD)/$*/args.txt) > $(FE_BUILD)/$*/sim.txt 2>&1 \
	  || { tail -20 $(FE_BUILD)/$*/sim.txt; echo "fe_$*: simulation failed"; exit 1; }
	@grep -q "^tb_fe: [0-9]* passed, 0 failed" $(FE_BUILD)/$*/sim.txt \
	  || { tail -20 $(FE_BUILD)/$*/sim.txt; echo "fe_$*: testbench failed"; exit 1; }
	$(PYTHON) $(FE_UNIT_DIR)/fe_test.py check $* $(FE_BUILD)/$*

UNIT_TESTS += test-fe
