# acquisition results at the top level: the chirp stage's corner cases, target 2 and a live trial

DV_ACQ_CASES := $(DV_OUT)/cases/acq
DV_ACQ_SNAPSHOT = $(DV_GEN) snapshot --out $@ --rate 4096 --ms 16

# fine Doppler 900 Hz above and below a 2,000 Hz bin, at 60 dB-Hz against the bin's 19 dB loss
$(DV_ACQ_CASES)/span-high.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 31 --sat prn=7,cn0=60,doppler=2900,delay=1500
$(DV_ACQ_CASES)/span-low.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 32 --sat prn=7,cn0=60,doppler=-2900,delay=2500

# 106 Hz beyond the outermost bin centres (plus and minus 9,994 Hz) of the target 1 window
$(DV_ACQ_CASES)/edge-high.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 33 --sat prn=1,cn0=45,doppler=10100,delay=1000
$(DV_ACQ_CASES)/edge-low.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 34 --sat prn=1,cn0=45,doppler=-10100,delay=3000

# a data-bit flip at code period 11 (chirp window millisecond 5) and at period 2 (search millisecond 2)
$(DV_ACQ_CASES)/flip-chirp.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 35 --sat prn=1,cn0=45,doppler=3200,delay=1000,flip=11
$(DV_ACQ_CASES)/flip-coarse.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 36 --sat prn=1,cn0=45,doppler=3200,delay=1000,flip=2

# the peak 0.4 samples before the wrap of the 4,096-sample code period, and 0.3 after it
$(DV_ACQ_CASES)/wrap-before.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 37 --sat prn=1,cn0=45,doppler=3200,delay=4095.6
$(DV_ACQ_CASES)/wrap-after.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 38 --sat prn=1,cn0=45,doppler=-1700,delay=0.3

# satellite 1 at 45 dB-Hz with a tone 3 dB over the noise at 1 kHz, on a line of the code's
# spectrum in the satellite's bin, and the same satellite alone
$(DV_ACQ_CASES)/raised-tone.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 6 --seed 62 --sat prn=1,cn0=45,doppler=0,delay=1000 --cw freq=1000,db=3
$(DV_ACQ_CASES)/raised-clean.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 6 --seed 62 --sat prn=1,cn0=45,doppler=0,delay=1000

DV_ARGS_acq_raised_bin = --snapshot $(DV_ACQ_CASES)/raised-tone.bin --snapshot-b $(DV_ACQ_CASES)/raised-clean.bin
DV_DEPS_acq_raised_bin = $(DV_ACQ_CASES)/raised-tone.bin $(DV_ACQ_CASES)/raised-clean.bin

# the target 1 job on satellite 1 at 55 dB-Hz, which raises its own bin's sum by about a quarter
$(DV_ACQ_CASES)/t1-strong.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_ACQ_SNAPSHOT) --seed 63 --sat prn=1,cn0=55,doppler=3200,delay=1000

DV_ARGS_target1_strong = --snapshot $(DV_ACQ_CASES)/t1-strong.bin
DV_DEPS_target1_strong = $(DV_ACQ_CASES)/t1-strong.bin

DV_ARGS_acq_chirp_span = --snapshot $(DV_ACQ_CASES)/span-high.bin --snapshot-b $(DV_ACQ_CASES)/span-low.bin
DV_DEPS_acq_chirp_span = $(DV_ACQ_CASES)/span-high.bin $(DV_ACQ_CASES)/span-low.bin
DV_ARGS_acq_window_edge = --snapshot $(DV_ACQ_CASES)/edge-high.bin --snapshot-b $(DV_ACQ_CASES)/edge-low.bin
DV_DEPS_acq_window_edge = $(DV_ACQ_CASES)/edge-high.bin $(DV_ACQ_CASES)/edge-low.bin
DV_ARGS_acq_flip_chirp = --snapshot $(DV_ACQ_CASES)/flip-chirp.bin
DV_DEPS_acq_flip_chirp = $(DV_ACQ_CASES)/flip-chirp.bin
DV_ARGS_acq_flip_coarse = --snapshot $(DV_ACQ_CASES)/flip-coarse.bin
DV_DEPS_acq_flip_coarse = $(DV_ACQ_CASES)/flip-coarse.bin
DV_ARGS_acq_wrap = --snapshot $(DV_ACQ_CASES)/wrap-before.bin --snapshot-b $(DV_ACQ_CASES)/wrap-after.bin
DV_DEPS_acq_wrap = $(DV_ACQ_CASES)/wrap-before.bin $(DV_ACQ_CASES)/wrap-after.bin

DV_ACQ_NAMES := acq_chirp_span acq_window_edge acq_flip_chirp acq_flip_coarse acq_wrap acq_raised_bin \
  target1_strong
DV_ACQ_TARGETS := $(foreach t,$(DV_ACQ_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),top-$(t)-$(s)-$(b)-$(DV_SEED))))

$(foreach t,$(DV_ACQ_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))

.PHONY: dv-acq
dv-acq: $(DV_ACQ_TARGETS)

# target 2 judges the fine Doppler of the target 1 trials
.PHONY: target2 target2-full
target2: $(call DV_T1_LOGS,$(DV_T1_SIM),$(DV_T1_BUILD),$(shell seq 1 20))
	$(DV_T1_SUMMARY) --name target2 --targets 2 $^

target2-full: $(call DV_T1_LOGS,$(DV_T1_FULL_SIM),$(DV_T1_FULL_BUILD),$(shell seq 1 100))
	$(DV_T1_SUMMARY) --name target2-full --targets 2 $^

# one live trial of target 2: a capture of 16 ms of live L1 samples, about eight million core
# cycles (14 minutes in Verilator), so it stays outside make test
DV_ACQ_LIVE_BAND := $(DV_ACQ_CASES)/live_band.bin
$(DV_ACQ_LIVE_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 1000000 --seed 41 --sat prn=1,cn0=40,doppler=3200,delay=9990.2,phase=1.1

DV_ARGS_acq_live = --band $(DV_ACQ_LIVE_BAND)
DV_DEPS_acq_live = $(DV_ACQ_LIVE_BAND)
DV_ACQ_LIVE_SIM ?= verilator
DV_ACQ_LIVE_BUILD ?= large
DV_ACQ_SAVED := $(DV_TOP_TARGETS)
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,acq_live,$(s),$(b),$(DV_SEED)))))
DV_TOP_TARGETS := $(DV_ACQ_SAVED)

.PHONY: acq-live
acq-live: top-acq_live-$(DV_ACQ_LIVE_SIM)-$(DV_ACQ_LIVE_BUILD)-$(DV_SEED)

TOP_TESTS += $(call DV_IN_TEST,$(DV_ACQ_TARGETS))
