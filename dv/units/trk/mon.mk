# shape monitor of the tracking unit: two-replica dumps in a closed loop, every channel's
# monitor state against the reference model, detection and false-flag trials, directed cases
TRK_MON_SOURCES := +incdir+$(CURDIR)/rtl/include +incdir+$(CURDIR)/rtl/include/large \
  -F $(CURDIR)/rtl/trk/trk.f $(CURDIR)/rtl/lib/kg_lib_cordic.v $(CURDIR)/rtl/lib/kg_lib_ram_1r1w.v \
  $(CURDIR)/dv/checkers/kg_trk_checker.sv $(CURDIR)/dv/checkers/kg_trk_cover.sv \
  $(CURDIR)/dv/units/trk/tb_trk_mon.sv $(CURDIR)/dv/units/trk/mon_bench.cpp \
  $(CURDIR)/dv/model/kg_model_mon.cpp

TRK_MON_OUT = $(BUILD)/trk/mon
TRK_MON_BATCHES := 1 2 3 4 5

# fewest passed checks of a directed and of a timing run. A run below them ended early or
# lost a group of cases, such as the EN and W cases or the notice cases of the directed run
# (some 3,000 and 6,000 checks), or the write-back cases of MON_SHIFT or MON_NOISE0 (some
# 3,300 each) or the take cases of MON_SHIFT (some 1,500) of the timing run. Good runs pass
# about 9,900 and 8,100.
TRK_MON_MIN_DIRECTED := 8000
TRK_MON_MIN_TIMING := 7000

# every run leaves its log and exit status; the summaries decide
define trk_mon_run
	rm -rf $(TRK_MON_OUT)/$(1) && mkdir -p $(TRK_MON_OUT)/$(1)
	cd $(TRK_MON_OUT)/$(1) && { $(call sim_run,tb_trk_mon,1,$(TRK_MON_SOURCES) $(2)) > tb_trk_mon.log 2>&1; \
	  echo "exit $$?" >> tb_trk_mon.log; }
endef

.PHONY: trk-mon-directed $(addprefix trk-mon-detect-batch,$(TRK_MON_BATCHES)) trk-mon-false-set0 \
  trk-mon-false-set1

trk-mon-directed:
	$(call trk_mon_run,directed,+mode=directed)

# twenty detection trials per batch, seeds 20 (b - 1) + 1 to 20 b
$(addprefix trk-mon-detect-batch,$(TRK_MON_BATCHES)): trk-mon-detect-batch%:
	$(call trk_mon_run,detect$*,+mode=detect +trials=20 +seed0=$$((20 * ($* - 1) + 1)) +need=-1)

# clean trials at 35 and 40 dB-Hz (set 0), at 45 dB-Hz and with fades at 40 dB-Hz (set 1)
TRK_MON_FALSE_TRIALS := 20
TRK_MON_FALSE_SECONDS := 20
TRK_MON_FALSE_LEVELS := 35 40 45 40f

trk-mon-false-set0 trk-mon-false-set1: trk-mon-false-set%:
	$(call trk_mon_run,false$*,+mode=false +set=$* +trials=$(TRK_MON_FALSE_TRIALS) +seed0=1 \
	  +seconds=$(TRK_MON_FALSE_SECONDS))

.PHONY: test-trk-mon test-trk-mon-100 test-trk-mon-timing trk-mon-false trk-mon-study trk-mon-model
UNIT_TESTS += test-trk-mon test-trk-mon-timing

# the model's own directed checks, with expected values worked out by hand
trk-mon-model:
	mkdir -p $(TRK_MON_OUT)/model
	$(CXX) -O2 -std=c++17 -o $(TRK_MON_OUT)/model/mon_model_test dv/units/trk/mon_model_test.cpp \
	  dv/model/kg_model_mon.cpp
	status=0; $(TRK_MON_OUT)/model/mon_model_test > $(TRK_MON_OUT)/model/mon_model_test.log 2>&1 || status=$$?; \
	  cat $(TRK_MON_OUT)/model/mon_model_test.log; \
	  test $$status -eq 0 || { echo "mon_model_test: exit $$status"; exit 1; }
	grep -q '^mon_model_test: [1-9][0-9]* passed, 0 failed$$' $(TRK_MON_OUT)/model/mon_model_test.log

test-trk-mon: trk-mon-model trk-mon-directed trk-mon-detect-batch1
	$(PYTHON) dv/units/trk/mon_summary.py --detect 19 --trials 20 --directed $(TRK_MON_OUT)/directed/tb_trk_mon.log \
	  --directed-min $(TRK_MON_MIN_DIRECTED) \
	  $(TRK_MON_OUT)/detect1/tb_trk_mon.log

# the hundred trials of make coverage
test-trk-mon-100: $(addprefix trk-mon-detect-batch,$(TRK_MON_BATCHES))
	$(PYTHON) dv/units/trk/mon_summary.py --detect 95 --trials 100 \
	  $(foreach b,$(TRK_MON_BATCHES),$(TRK_MON_OUT)/detect$(b)/tb_trk_mon.log)

trk-mon-false: trk-mon-false-set0 trk-mon-false-set1
	$(PYTHON) dv/units/trk/mon_summary.py $(addprefix --false-level ,$(TRK_MON_FALSE_LEVELS)) \
	  --false-trials $(TRK_MON_FALSE_TRIALS) --false-seconds $(TRK_MON_FALSE_SECONDS) \
	  $(TRK_MON_OUT)/false0/tb_trk_mon.log $(TRK_MON_OUT)/false1/tb_trk_mon.log

# the register settings on the fixed-point loops and the model alone (figures only)
trk-mon-study:
	mkdir -p $(TRK_MON_OUT)/study
	$(CXX) -O2 -std=c++17 -DMON_STUDY -Idv/units/trk -o $(TRK_MON_OUT)/study/mon_study \
	  dv/units/trk/mon_bench.cpp dv/model/kg_model_mon.cpp
	cd $(TRK_MON_OUT)/study && for s in 1 51; do \
	  ./mon_study --mode detect --cn0 45 --trials 50 --seed $$s --seconds 6; \
	  for c in 35 40 45; do ./mon_study --mode clean --cn0 $$c --trials 50 --seed $$s --seconds 20; done; \
	  ./mon_study --mode fade --cn0 40 --trials 50 --seed $$s --seconds 20; \
	done | grep '^study' | tee study.log

# MON_SHIFT and MON_NOISE0 changed around the write-back of a window's last dump, and MON_SHIFT
# around its take; the write-back cases of EN and W are part of the directed run
test-trk-mon-timing:
	$(call trk_mon_run,timing,+mode=timing)
	$(PYTHON) dv/units/trk/mon_summary.py --min $(TRK_MON_MIN_TIMING) $(TRK_MON_OUT)/timing/tb_trk_mon.log
