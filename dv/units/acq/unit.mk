# acquisition controller: directed cases with the FFT engine and the code generator in both
# builds and from a random initial state, checked by the testbench and against the model,
# the chirp stage with the FFT engine on its own, the target 1 and 2 trials and the proof
# that the dwell energy reset value is never observed
ACQ_DIR := dv/units/acq
ACQ_BUILD = $(BUILD)/acq
ACQ_RTL = -F rtl/lib/lib.f -F rtl/fft/fft.f -F rtl/cg/cg.f -F rtl/acq/acq.f \
  dv/checkers/kg_acq_checker.sv dv/checkers/kg_acq_cover.sv
ACQ_TB = $(ACQ_DIR)/tb_acq.sv
ACQ_LARGE = +incdir+rtl/include +incdir+rtl/include/large $(ACQ_RTL) $(ACQ_TB)
ACQ_SMALL = +incdir+rtl/include +incdir+rtl/include/small $(ACQ_RTL) $(ACQ_TB)
ACQ_SNAP_SIGNALS = '[{"prn": 1, "phase": 1000, "doppler": 1000, "cn0": 50}, \
  {"prn": 2, "phase": 4094, "doppler": -500, "cn0": 50}, \
  {"prn": 3, "phase": 300, "doppler": 0, "cn0": 50, "flip_at": 6096}]'
ACQ_SNAP16_SIGNALS = '[{"prn": 4, "phase": 5000, "doppler": 500, "cn0": 50}]'
ACQ_SNAPCHIRP_SIGNALS = '[{"prn": 1, "phase": 1000, "doppler": 730, "cn0": 45}, \
  {"prn": 2, "phase": 2500, "doppler": -310, "cn0": 45, "flip_at": 38098}]'
ACQ_SNAPTONE_SIGNALS = '[{"cw": 1300250, "amplitude": 3.0}]'
# a tone on the strongest line of code 0's spectrum in bin 2, satellite 1 in bin 0
ACQ_SNAPLINE_SIGNALS = '[{"cw": -42000, "amplitude": 1.0}, \
  {"prn": 1, "phase": 1500, "doppler": -1000, "cn0": 42}]'
ACQ_SNAPS = +snap=$(ACQ_BUILD)/snap.hex +snap16=$(ACQ_BUILD)/snap16.hex \
  +snapchirp=$(ACQ_BUILD)/snapchirp.hex +snaptone=$(ACQ_BUILD)/snaptone.hex \
  +snapline=$(ACQ_BUILD)/snapline.hex +period=$(ACQ_BUILD)/period/period.txt
ACQ_TRIALS ?= 20
# snapshots of satellite 6 at a random code phase and Doppler, noise of 3.2 level units per
# part and a signal of 1.6, searched through descriptor 5 with CODE_PERIOD(b) at 10,230
ACQ_PERIOD_SEEDS = 1,2,3,4

# $(call acq_directed,run name,1 for the large build,simulator command)
define acq_directed
	@mkdir -p $(ACQ_BUILD)/$(1)
	$(3) > $(ACQ_BUILD)/$(1)/sim.log 2>&1 \
	  || { tail -20 $(ACQ_BUILD)/$(1)/sim.log; echo "acq $(1): simulator error"; exit 1; }
	@tail -1 $(ACQ_BUILD)/$(1)/sim.log
	@grep -q "^acq_directed_tb: [0-9]* passed, 0 failed" $(ACQ_BUILD)/$(1)/sim.log \
	  || { grep FAIL $(ACQ_BUILD)/$(1)/sim.log | head -20; echo "acq $(1): failed"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/acq_check.py --snap $(ACQ_BUILD)/snap.hex.npy \
	  --snap16 $(ACQ_BUILD)/snap16.hex.npy --snapchirp $(ACQ_BUILD)/snapchirp.hex.npy \
	  --snaptone $(ACQ_BUILD)/snaptone.hex.npy --snapline $(ACQ_BUILD)/snapline.hex.npy \
	  --large $(2) --period $(ACQ_BUILD)/period/period.txt \
	  --results $(ACQ_BUILD)/$(1)/results.txt --name acq_$(1)_model
endef

.PHONY: test-acq test-acq-chirp test-acq-target1 test-acq-target1-100 test-acq-levels \
  test-acq-energy-proof \
  acq-flip-margin acq-flip-study

test-acq:
	@mkdir -p $(ACQ_BUILD)
	$(PYTHON) $(ACQ_DIR)/acq_model.py generate --seed 5 --out $(ACQ_BUILD)/snap.hex \
	  --signals $(ACQ_SNAP_SIGNALS)
	$(PYTHON) $(ACQ_DIR)/acq_model.py generate --seed 6 --rate 1 --out $(ACQ_BUILD)/snap16.hex \
	  --signals $(ACQ_SNAP16_SIGNALS)
	$(PYTHON) $(ACQ_DIR)/acq_model.py generate --seed 8 --out $(ACQ_BUILD)/snapchirp.hex \
	  --signals $(ACQ_SNAPCHIRP_SIGNALS)
	$(PYTHON) $(ACQ_DIR)/acq_model.py generate --seed 12 --out $(ACQ_BUILD)/snaptone.hex \
	  --signals $(ACQ_SNAPTONE_SIGNALS)
	$(PYTHON) $(ACQ_DIR)/acq_model.py generate --seed 13 --out $(ACQ_BUILD)/snapline.hex \
	  --signals $(ACQ_SNAPLINE_SIGNALS)
	@mkdir -p $(ACQ_BUILD)/period
	$(PYTHON) $(ACQ_DIR)/acq_model.py period --seeds $(ACQ_PERIOD_SEEDS) --prn 6 --noise 3.2 \
	  --amplitude 1.6 --dir $(ACQ_BUILD)/period
	$(call acq_directed,large,1,$(call sim_run,tb_acq,1,$(ACQ_LARGE) $(ACQ_SNAPS) \
	  +out=$(ACQ_BUILD)/large/results.txt))
	$(call acq_directed,random,1,$(call sim_run_random,tb_acq,7,kg_acq_top,$(ACQ_LARGE) \
	  $(ACQ_SNAPS) +out=$(ACQ_BUILD)/random/results.txt))
	$(call acq_directed,small,0,$(call sim_run,tb_acq,3,$(ACQ_SMALL) $(ACQ_SNAPS) \
	  +out=$(ACQ_BUILD)/small/results.txt))

# chirp stage and engine driven with decimated cases, checked against the model and czt
ACQ_CHIRP_RTL = -F rtl/lib/lib.f -F rtl/fft/fft.f -F rtl/acq/acq.f dv/checkers/kg_acq_checker.sv \
  $(ACQ_DIR)/tb_chirp.sv

test-acq-chirp:
	@mkdir -p $(ACQ_BUILD)/chirp
	$(PYTHON) $(ACQ_DIR)/chirp_test.py generate --cases $(ACQ_BUILD)/chirp/cases.txt
	$(call sim_run,tb_chirp,1,+incdir+rtl/include +incdir+rtl/include/large $(ACQ_CHIRP_RTL) \
	  +cases=$(ACQ_BUILD)/chirp/cases.txt +out=$(ACQ_BUILD)/chirp/results.txt) \
	  > $(ACQ_BUILD)/chirp/sim.log 2>&1 \
	  || { tail -20 $(ACQ_BUILD)/chirp/sim.log; echo "acq chirp: simulator error"; exit 1; }
	@tail -1 $(ACQ_BUILD)/chirp/sim.log
	@grep -q "^acq_chirp_tb: [0-9]* passed, 0 failed" $(ACQ_BUILD)/chirp/sim.log \
	  || { grep FAIL $(ACQ_BUILD)/chirp/sim.log | head; echo "acq chirp: failed"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/chirp_test.py check --results $(ACQ_BUILD)/chirp/results.txt

# $(call acq_target1,trial count)
define acq_target1
	@mkdir -p $(ACQ_BUILD)/target1_$(1)
	$(PYTHON) $(ACQ_DIR)/acq_model.py trials --count $(1) --first 100 \
	  --dir $(ACQ_BUILD)/target1_$(1)
	$(call sim_run,tb_acq,11,$(ACQ_LARGE) +trials=$(ACQ_BUILD)/target1_$(1)/trials.txt \
	  +out=$(ACQ_BUILD)/target1_$(1)/results.txt +limit_ms=$$((3 * $(1) + 10))) \
	  > $(ACQ_BUILD)/target1_$(1)/sim.log 2>&1 \
	  || { tail -20 $(ACQ_BUILD)/target1_$(1)/sim.log; echo "acq target 1: simulator error"; exit 1; }
	@tail -1 $(ACQ_BUILD)/target1_$(1)/sim.log
	@grep -q "^acq_target1_tb: [0-9]* passed, 0 failed" $(ACQ_BUILD)/target1_$(1)/sim.log \
	  || { grep FAIL $(ACQ_BUILD)/target1_$(1)/sim.log | head; echo "acq target 1: failed"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/acq_target1.py --results $(ACQ_BUILD)/target1_$(1)/results.txt \
	  --count $(1)
endef

test-acq-target1:
	$(call acq_target1,$(ACQ_TRIALS))

test-acq-target1-100:
	$(call acq_target1,100)

# the target 1 job on satellite 1 at 50, 55 and 60 dB-Hz, whose own energy raises its bin. Its
# three trials run in the simulator like the trials of target 1, so make test runs it directly
# and not through the coverage runner.
ACQ_LEVELS = 50,55,60
UNIT_DIRECT_TESTS += test-acq-levels

test-acq-levels:
	@mkdir -p $(ACQ_BUILD)/levels
	$(PYTHON) $(ACQ_DIR)/acq_model.py trials --cn0 $(ACQ_LEVELS) --first 300 --dir $(ACQ_BUILD)/levels
	$(call sim_run,tb_acq,13,$(ACQ_LARGE) +trials=$(ACQ_BUILD)/levels/trials.txt \
	  +out=$(ACQ_BUILD)/levels/results.txt +limit_ms=20) > $(ACQ_BUILD)/levels/sim.log 2>&1 \
	  || { tail -20 $(ACQ_BUILD)/levels/sim.log; echo "acq levels: simulator error"; exit 1; }
	@tail -1 $(ACQ_BUILD)/levels/sim.log
	@grep -q "^acq_target1_tb: [0-9]* passed, 0 failed" $(ACQ_BUILD)/levels/sim.log \
	  || { grep FAIL $(ACQ_BUILD)/levels/sim.log | head; echo "acq levels: failed"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/acq_target1.py --results $(ACQ_BUILD)/levels/results.txt --count 3 \
	  --cn0 $(ACQ_LEVELS)

# flip test of the model on windows of its own at 40 and 45 dB-Hz, with and without a flip
acq-flip-study:
	$(PYTHON) $(ACQ_DIR)/flip_study.py --cn0 40
	$(PYTHON) $(ACQ_DIR)/flip_study.py --cn0 45 --count 200 --first 20000

# flip test of the detected target 1 trials with the code wiped at the job's delay and one
# sample either side, from the records and snapshots of a trial run
ACQ_MARGIN_TRIALS ?= 100

acq-flip-margin:
	@test -s $(ACQ_BUILD)/target1_$(ACQ_MARGIN_TRIALS)/results.txt \
	  || { echo "acq flip margin: no records, run the trials of $(ACQ_MARGIN_TRIALS) first"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/flip_margin.py --dir $(ACQ_BUILD)/target1_$(ACQ_MARGIN_TRIALS) \
	  --results $(ACQ_BUILD)/target1_$(ACQ_MARGIN_TRIALS)/results.txt

# the reset value of the dwell's upper energy accumulator is never observed; the same proof
# without the input protocol must find a counterexample
test-acq-energy-proof:
	@mkdir -p $(ACQ_BUILD)/proof
	@passed=0; failed=0; \
	for task in prove no_protocol; do \
	  want=PASS; test $$task = prove || want=FAIL; \
	  $(SBY) -f -d $(ACQ_BUILD)/proof/$$task $(ACQ_DIR)/acq_energy_reset.sby $$task \
	    > $(ACQ_BUILD)/proof/$$task.log 2>&1; status=$$?; \
	  got=$$(grep -o "DONE ([A-Z]*" $(ACQ_BUILD)/proof/$$task.log | tail -1 | cut -c7-); \
	  if [ $$status -eq 0 ] && [ "$$got" = "$$want" ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); \
	    echo "FAIL energy reset proof $$task: $${got:-no result}, wanted $$want"; fi; \
	done; \
	echo "acq_energy_reset: $$passed passed, $$failed failed"; test $$failed -eq 0

UNIT_TESTS += test-acq test-acq-chirp test-acq-target1 test-acq-levels test-acq-energy-proof

# target 4 snapshots from the models of the front end, the canceller and the resampler: the
# satellite's post-correlation loss under the tone against the same trials without it, over
# a sweep of the tone's peak from 0.6 to 2 times full scale (from 0.9 on also with saturated
# samples erased, the rule the canceller does not use), and the search model's peaks and bin
# refusals on trials 1 to 100, with the tone and without it
ACQ_TONE_SNAP = $(ACQ_BUILD)/tone/acq_tone_snap
ACQ_TONE = cd $(ACQ_DIR) && $(PYTHON) acq_tone.py
ACQ_TONE_ARGS = --tool $(abspath $(ACQ_TONE_SNAP)) --gen $(abspath dv/gen/kg_gen.py)

$(ACQ_TONE_SNAP): $(ACQ_DIR)/acq_tone_snap.cpp $(ACQ_DIR)/acq_snap_util.h $(wildcard dv/model/*.cpp dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Isw/include $(filter %.cpp,$^) -o $@

.PHONY: acq-tone-loss acq-tone-search test-acq-target4

# target 4's trials at unit level: the analog file of trial n (generator seed n, the file of
# the top-level trial), the snapshot that the models form from it as the top-level
# target4_model does, and the record and notch settling the models expect, searched by the
# acquisition unit in the simulator. The top-level runs, which also load the snapshot by DMA,
# stay in make target4.
ACQ_T4_TRIALS ?= 20
ACQ_T4_SNAP = $(ACQ_BUILD)/target4/acq_target4_snap
ACQ_T4_DIR = $(ACQ_BUILD)/target4

$(ACQ_T4_SNAP): $(ACQ_DIR)/acq_target4_snap.cpp $(ACQ_DIR)/acq_snap_util.h $(wildcard dv/model/*.cpp dv/model/*.h) sw/include/kg_regs.h
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Isw/include $(filter %.cpp,$^) -o $@

test-acq-target4: $(ACQ_T4_SNAP)
	@rm -rf $(ACQ_T4_DIR)/trials && mkdir -p $(ACQ_T4_DIR)/trials
	@for n in $$(seq 1 $(ACQ_T4_TRIALS)); do \
	  $(PYTHON) dv/gen/kg_gen.py analog --out $(ACQ_T4_DIR)/trials/analog.bin --samples 770000 --seed $$n \
	    --noise 0.0707 --sat prn=1,cn0=40,doppler=3200,delay=30459.7 --cw freq=1300000,db=40 \
	    > /dev/null || exit 1; \
	  $(ACQ_T4_SNAP) $(ACQ_T4_DIR)/trials/analog.bin $$n $(ACQ_T4_DIR)/trials/tone_$$n.hex \
	    $(ACQ_T4_DIR)/trials/tone_$$n.json || exit 1; \
	  echo "$(ACQ_T4_DIR)/trials/tone_$$n.hex tone $$n" >> $(ACQ_T4_DIR)/trials/trials.txt; \
	done
	$(call sim_run,tb_acq,17,$(ACQ_LARGE) +trials=$(ACQ_T4_DIR)/trials/trials.txt \
	  +out=$(ACQ_T4_DIR)/results.txt +limit_ms=$$((3 * $(ACQ_T4_TRIALS) + 10))) \
	  > $(ACQ_T4_DIR)/sim.log 2>&1 \
	  || { tail -20 $(ACQ_T4_DIR)/sim.log; echo "acq target 4: simulator error"; exit 1; }
	@tail -1 $(ACQ_T4_DIR)/sim.log
	@grep -q "^acq_target1_tb: [0-9]* passed, 0 failed" $(ACQ_T4_DIR)/sim.log \
	  || { grep FAIL $(ACQ_T4_DIR)/sim.log | head; echo "acq target 4: failed"; exit 1; }
	$(PYTHON) $(ACQ_DIR)/acq_target4.py --results $(ACQ_T4_DIR)/results.txt --dir $(ACQ_T4_DIR)/trials \
	  --count $(ACQ_T4_TRIALS)

UNIT_DIRECT_TESTS += test-acq-target4

acq-tone-loss: $(ACQ_TONE_SNAP)
	$(ACQ_TONE) loss $(ACQ_TONE_ARGS) --dir $(abspath $(ACQ_BUILD)/tone/loss) --count 20 \
	  > $(abspath $(ACQ_BUILD)/tone/loss.log) 2>&1; status=$$?; \
	  cat $(abspath $(ACQ_BUILD)/tone/loss.log); exit $$status

acq-tone-search: $(ACQ_TONE_SNAP)
	$(ACQ_TONE) search $(ACQ_TONE_ARGS) --dir $(abspath $(ACQ_BUILD)/tone/search) --first 1 \
	  --count 100 > $(abspath $(ACQ_BUILD)/tone/search.log) 2>&1; status=$$?; \
	  cat $(abspath $(ACQ_BUILD)/tone/search.log); exit $$status
