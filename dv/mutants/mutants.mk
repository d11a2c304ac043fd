# one-line RTL mutants; a unit joins MUTANT_UNITS in the landing where its own tests pass
MUTANT_UNITS ?= host fft rs cg trk fe ic acq meas corr
MUTANT_TIMEOUT ?= 900

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: no unit listed"; exit 1; }
	$(PYTHON) dv/mutants/mutate.py run $(MUTANT_UNITS) --build $(abspath $(BUILD))/mutants \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --waivers dv/mutants/waivers.tsv --equivalent dv/mutants/equivalent.tsv
