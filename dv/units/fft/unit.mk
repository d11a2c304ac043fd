# FFT engine unit tests: bit-exact against the fixed-point model, SQNR against NumPy
FFT_UNIT := dv/units/fft
FFT_BUILD = $(BUILD)/fft
FFT_SOURCES = -F rtl/fft/fft.f rtl/lib/kg_lib_ram_1r1w.v dv/checkers/kg_fft_checker.sv \
  $(FFT_UNIT)/tb_fft.sv

# $(call fft_run,name,scenario,log2_max,build,latency,seed,extra simulator options)
define fft_run
	@mkdir -p $(FFT_BUILD)/$(1)
	$(PYTHON) $(FFT_UNIT)/fft_test.py gen $(2) $(3) $(6) $(FFT_BUILD)/$(1)
	$(SIM) $(SIM_FLAGS) +incdir+rtl/include +incdir+rtl/include/$(4) $(FFT_SOURCES) \
	  --top tb_fft -G LOG2_MAX=$(3) -G LATENCY=$(5) --seed $(6) $(7) \
	  +dir=$(FFT_BUILD)/$(1) +test=fft_$(1) > $(FFT_BUILD)/$(1)/sim.log 2>&1 || \
	  { tail -20 $(FFT_BUILD)/$(1)/sim.log; exit 1; }
	@tail -3 $(FFT_BUILD)/$(1)/sim.log
	@grep -Eq '^fft_$(1): [0-9]+ passed, 0 failed$$' $(FFT_BUILD)/$(1)/sim.log || \
	  { echo "fft_$(1): no passing closing line"; exit 1; }
	$(PYTHON) $(FFT_UNIT)/fft_test.py check $(FFT_BUILD)/$(1) fft_$(1)_sqnr > $(FFT_BUILD)/$(1)/sqnr.log || \
	  { cat $(FFT_BUILD)/$(1)/sqnr.log; exit 1; }
	@grep -E '^(SQNR|fft_)' $(FFT_BUILD)/$(1)/sqnr.log
endef

.PHONY: test-fft test-fft-large test-fft-small
UNIT_TESTS += test-fft

test-fft: test-fft-large test-fft-small

test-fft-large:
	$(call fft_run,large,main,14,large,4155,1,)
	$(call fft_run,large_reset,reset,14,large,4155,3,$(call SIM_RANDOM_STATE,7,kg_fft_engine))

test-fft-small:
	$(call fft_run,small,main,12,small,1074,2,)
	$(call fft_run,small_reset,reset,12,small,1074,4,$(call SIM_RANDOM_STATE,11,kg_fft_engine))
