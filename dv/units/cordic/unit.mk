# CORDIC unit tests: bit-exact against the fixed-point model, and within the error bounds of
# the algorithm against the exact result
CORDIC_UNIT := dv/units/cordic
CORDIC_BUILD = $(BUILD)/cordic
CORDIC_SOURCES = rtl/lib/kg_lib_cordic.v $(CORDIC_UNIT)/tb_cordic.sv

# $(call cordic_run,name,scenario,seed,extra simulator options)
define cordic_run
	@mkdir -p $(CORDIC_BUILD)/$(1)
	$(PYTHON) $(CORDIC_UNIT)/cordic_test.py gen $(2) $(3) $(CORDIC_BUILD)/$(1)
	$(SIM) $(SIM_FLAGS) $(CORDIC_SOURCES) --top tb_cordic --seed $(3) $(4) \
	  +dir=$(CORDIC_BUILD)/$(1) +test=cordic_$(1) > $(CORDIC_BUILD)/$(1)/sim.log 2>&1 || \
	  { tail -20 $(CORDIC_BUILD)/$(1)/sim.log; exit 1; }
	@tail -2 $(CORDIC_BUILD)/$(1)/sim.log
	@grep -Eq '^cordic_$(1): [0-9]+ passed, 0 failed$$' $(CORDIC_BUILD)/$(1)/sim.log || \
	  { echo "cordic_$(1): no passing closing line"; exit 1; }
endef

.PHONY: test-cordic
UNIT_TESTS += test-cordic

test-cordic:
	$(call cordic_run,main,main,1,)
	$(call cordic_run,reset,reset,5,$(call SIM_RANDOM_STATE,9,kg_lib_cordic))
