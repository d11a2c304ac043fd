# sample path and canceller at the top level

DV_SAMPLE_UTIL := dv/top/top_sample_util.h
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_BIN,$(s),$(b)): $(DV_SAMPLE_UTIL))))

# pulses of 30 saturating samples and of 50 strong samples every 20,000 samples, in noise
DV_SAMPLE_PULSE_BAND := $(DV_OUT)/cases/sample_pulse_band.bin
$(DV_SAMPLE_PULSE_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 240000 --seed 21 --pulse period=20000,width=30,start=10000,amplitude=40 \
	  --pulse period=20000,width=50,start=15000,amplitude=16

# 18 ms of L1 samples, satellite 7 at 45 dB-Hz, and a saturating pulse in snapshot millisecond 9
DV_SAMPLE_CAPTURE_BAND := $(DV_OUT)/cases/sample_capture_band.bin
$(DV_SAMPLE_CAPTURE_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 740000 --seed 31 --sat prn=7,cn0=45,doppler=1200,delay=23456,phase=0.4 \
	  --pulse period=100000000,width=40,start=390740,amplitude=40

DV_ARGS_sample_pulse = --band $(DV_SAMPLE_PULSE_BAND)
DV_DEPS_sample_pulse = $(DV_SAMPLE_PULSE_BAND)
DV_ARGS_sample_load = --snapshot $(DV_JOB_SNAPSHOT)
DV_DEPS_sample_load = $(DV_JOB_SNAPSHOT)
DV_ARGS_sample_capture = --band $(DV_SAMPLE_CAPTURE_BAND)
DV_DEPS_sample_capture = $(DV_SAMPLE_CAPTURE_BAND)

DV_SAMPLE_TARGETS :=
DV_SAMPLE_KEEP := $(DV_TOP_TARGETS)
DV_TOP_TARGETS :=

# short tests on both simulators and both builds; the overflow and pulse tests (about 2.7
# million core cycles each) and the capture (about 8 million) as long tests
$(foreach t,sample_fe_reset sample_load sample_overflow sample_pulse sample_capture,\
  $(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))
DV_SAMPLE_TEST := $(call DV_IN_TEST,$(filter top-sample_fe_reset-% top-sample_load-%,$(DV_TOP_TARGETS))) \
  $(foreach t,sample_overflow sample_pulse sample_capture,top-$(t)-$(DV_LONG_SIM)-$(DV_LONG_BUILD)-$(DV_SEED))

# the AGC loop closed through the gain port from three starting gains, noise made for gain 36
DV_SAMPLE_AGC_ANALOG := $(DV_OUT)/cases/sample_agc_analog.bin
DV_SAMPLE_AGC_STARTS := 24 36 48
$(DV_SAMPLE_AGC_ANALOG): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 360000 --seed 41 --noise 2.4386

# $(call DV_SAMPLE_AGC_RULE,gain,sim,build)
define DV_SAMPLE_AGC_RULE
top-sample_agc$(1)-$(2)-$(3)-$(DV_SEED): $(call DV_BIN,$(2),$(3)) $(DV_SAMPLE_AGC_ANALOG)
	$$(call DV_CHECK_RUN,$(call DV_BIN,$(2),$(3)) --test sample_agc --seed $(DV_SEED) \
	  --analog $(DV_SAMPLE_AGC_ANALOG) --gain-start $(1) $(call DV_RANDOM_STATE,$(DV_SEED)),\
	  $(DV_OUT)/logs/top-sample_agc$(1)-$(2)-$(3)-$(DV_SEED).log,sample_agc)
.PHONY: top-sample_agc$(1)-$(2)-$(3)-$(DV_SEED)
DV_TOP_TARGETS += top-sample_agc$(1)-$(2)-$(3)-$(DV_SEED)
endef

$(foreach g,$(DV_SAMPLE_AGC_STARTS),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_SAMPLE_AGC_RULE,$(g),$(s),$(b))))))
DV_SAMPLE_TEST += $(foreach g,$(DV_SAMPLE_AGC_STARTS),top-sample_agc$(g)-$(DV_LONG_SIM)-$(DV_LONG_BUILD)-$(DV_SEED))
DV_SAMPLE_SECOND := $(call DV_LONG_SECONDS,sample_overflow sample_pulse sample_capture $(addprefix sample_agc,$(DV_SAMPLE_AGC_STARTS)))

DV_SAMPLE_TARGETS := $(DV_TOP_TARGETS)
DV_TOP_TARGETS := $(DV_SAMPLE_KEEP) $(DV_SAMPLE_TARGETS)

.PHONY: sample
sample: $(DV_SAMPLE_TEST)

TOP_TESTS += $(DV_SAMPLE_TEST) $(DV_SAMPLE_SECOND)
DV_LONG_SECOND += $(DV_SAMPLE_SECOND)

# canceller runs, from analog band files quantized by the driver at the port's gain word

# noise and satellites 2, 3, 4 and 6 at 50 dB-Hz
DV_NOTCH_QUIET := $(DV_OUT)/cases/notch_quiet.bin
$(DV_NOTCH_QUIET): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 250000 --seed 51 --sat prn=2,cn0=50,doppler=-1200,delay=3000 \
	  --sat prn=3,cn0=50,doppler=700,delay=15000 --sat prn=4,cn0=50,doppler=2500,delay=27000 \
	  --sat prn=6,cn0=50,doppler=-3100,delay=39000

# a tone 40 dB above the noise at 1.3 MHz from 0.5 ms on, so that the settle flags fall in the
# probes' first dump, and blanking bursts of 300 samples
DV_NOTCH_BLANK := $(DV_OUT)/cases/notch_blank.bin
$(DV_NOTCH_BLANK): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 290000 --seed 52 --noise 0.0707 --cw freq=1300000,db=40,start=20460 \
	  --pulse period=80000,width=300,start=110000,amplitude=60

# the same tone from 5 ms on, and 7 ms after it
DV_NOTCH_LATE := $(DV_OUT)/cases/notch_late.bin
$(DV_NOTCH_LATE): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 500000 --seed 53 --noise 0.0707 --cw freq=1300000,db=40,start=204600

# satellite 2 at 50 dB-Hz and a jammer 30 dB above the noise sweeping from -3 to +3 MHz over
# the first 7 ms; the noise is set for a gain word near 54 and the jammer for one near 9, both
# inside the gain range
DV_NOTCH_SWEEP := $(DV_OUT)/cases/notch_sweep.bin
$(DV_NOTCH_SWEEP): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 500000 --seed 54 --noise 0.865 \
	  --sat prn=2,cn0=50,doppler=-800,delay=12345,phase=0.2 \
	  --sweep f0=-3000000,f1=3000000,db=30,start=0,stop=286440

# two tones of equal power, together 40 dB above the noise (37 dB each), from 0.5 ms on, 1 MHz
# and 200 kHz apart
DV_NOTCH_TONES_1M := $(DV_OUT)/cases/notch_tones_1m.bin
$(DV_NOTCH_TONES_1M): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 250000 --seed 55 --noise 0.0707 \
	  --cw freq=1800000,db=36.99,start=20460 --cw freq=2800000,db=36.99,start=20460,phase=1.3
DV_NOTCH_TONES_200K := $(DV_OUT)/cases/notch_tones_200k.bin
$(DV_NOTCH_TONES_200K): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 250000 --seed 56 --noise 0.0707 \
	  --cw freq=-4100000,db=36.99,start=20460 --cw freq=-3900000,db=36.99,start=20460,phase=2.1

DV_ARGS_notch_tones_1m = --analog $(DV_NOTCH_TONES_1M) --tone-a 1800000 --tone-b 2800000 --onset 20460 --pull 30000
DV_DEPS_notch_tones_1m = $(DV_NOTCH_TONES_1M)
DV_ARGS_notch_tones_200k = --analog $(DV_NOTCH_TONES_200K) --tone-a -4100000 --tone-b -3900000 --onset 20460 \
  --pull 50000
DV_DEPS_notch_tones_200k = $(DV_NOTCH_TONES_200K)

DV_ARGS_notch_quiet = --analog $(DV_NOTCH_QUIET)
DV_DEPS_notch_quiet = $(DV_NOTCH_QUIET)
DV_ARGS_notch_blank = --analog $(DV_NOTCH_BLANK)
DV_DEPS_notch_blank = $(DV_NOTCH_BLANK)
DV_ARGS_notch_late = --analog $(DV_NOTCH_LATE)
DV_DEPS_notch_late = $(DV_NOTCH_LATE)
DV_ARGS_notch_sweep = --analog $(DV_NOTCH_SWEEP)
DV_DEPS_notch_sweep = $(DV_NOTCH_SWEEP)

DV_SAMPLE_KEEP := $(DV_TOP_TARGETS)
DV_TOP_TARGETS :=
DV_NOTCH_NAMES := notch_quiet notch_blank notch_late notch_sweep notch_tones_1m notch_tones_200k
$(foreach t,$(DV_NOTCH_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))
DV_NOTCH_TARGETS := $(DV_TOP_TARGETS)
DV_TOP_TARGETS := $(DV_SAMPLE_KEEP) $(DV_NOTCH_TARGETS)
DV_NOTCH_TEST := $(foreach t,$(DV_NOTCH_NAMES),top-$(t)-$(DV_LONG_SIM)-$(DV_LONG_BUILD)-$(DV_SEED))

.PHONY: notch
notch: $(DV_NOTCH_TEST)

TOP_TESTS += $(DV_NOTCH_TEST) $(call DV_LONG_SECONDS,$(DV_NOTCH_NAMES))
DV_LONG_SECOND += $(call DV_LONG_SECONDS,$(DV_NOTCH_NAMES))

# target 4: the analog file of trial n (generator seed n) holds the target 1 worked case with a
# CW tone at 1.3 MHz, 40 dB above the noise. make target4 (20 trials, in make test-long, whose
# make test run of the same 20 trials is the acquisition unit's test-acq-target4) and
# target4-full (100, for make coverage), both in Verilator, form each trial's snapshot
# with the front-end, canceller and resampler models, load it by DMA and search it in the RTL,
# about 700,000 core cycles a trial. target4-top (trial 1, in make test) runs the whole path
# through the RTL and checks that the models agree with it. target4-top20 and
# target4-top-full play every trial through the whole top, about nine million core cycles a
# trial, outside make test.
DV_T4_SIM ?= $(DV_LONG_SIM)
DV_T4_BUILD ?= $(DV_LONG_BUILD)
DV_T4_FULL_SIM ?= $(DV_T4_SIM)
DV_T4_TOP_SIM ?= $(DV_LONG_SIM)
DV_T4_TOP_BUILD ?= $(DV_LONG_BUILD)
DV_T4_TOP20_SIM ?= $(DV_T4_TOP_SIM)

$(DV_OUT)/cases/t4-%.bin: dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) analog --out $@ --samples 770000 --seed $* --noise 0.0707 \
	  --sat prn=1,cn0=40,doppler=3200,delay=30459.7 --cw freq=1300000,db=40

.PRECIOUS: $(DV_OUT)/cases/t4-%.bin

# $(call DV_T4_TRIAL_RULES,sim,build,folder,test)
define DV_T4_TRIAL_RULES
$(DV_OUT)/$(3)-$(1)-$(2)/trial-%.log: $(DV_OUT)/cases/t4-%.bin $(call DV_BIN,$(1),$(2))
	@mkdir -p $$(dir $$@) $(DV_COV_DATA); $(call DV_COV_CLEAR,$(3)-$(1)-$(2)-$$*)
	@$(call DV_COV_ENV,$(3)-$(1)-$(2)-$$*) $(call DV_TIMED,$(3)-$(1)-$(2)-$$*) \
	  $(call DV_BIN,$(1),$(2)) --test $(4) --seed $$* --analog $$< $(call DV_RANDOM_STATE,$$*) > $$@.run 2>&1; \
	  echo "exit $$$$?" >> $$@.run; mv $$@.run $$@; \
	  grep -E '^target4: trial' $$@ || echo "target4 trial $$*: no result line"
endef

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_T4_TRIAL_RULES,$(s),$(b),target4,target4_model))\
  $(eval $(call DV_T4_TRIAL_RULES,$(s),$(b),target4top,target4))))

DV_T4_LOGS = $(foreach n,$(4),$(DV_OUT)/$(3)-$(1)-$(2)/trial-$(n).log)

# detection within one sample of the true code phase in at least 95 of 100 trials, scaled to
# the trial count and rounded down (a detection elsewhere is a miss); every trial's notch
# settled within 2 ms; a log without its result or exit line fails
DV_T4_AWK = \
  function close_log() { if (file != "" && (!result || !exited)) { broken++; print name ": " file ": no result or exit line" } } \
  FNR == 1 { close_log(); file = FILENAME; result = 0; exited = 0; trials++ } \
  /^target4: trial / { result = 1; split($$0, f, ", "); \
    d = f[2]; sub(/^detected /, "", d); e = f[5]; sub(/^error /, "", e); \
    s = f[6]; sub(/^settle /, "", s); sub(/ ms$$/, "", s); o = f[10]; sub(/^other failures /, "", o); \
    if (d + 0 == 1) { detected++; if (e + 0 <= 1.0) within++ } \
    if (s + 0 >= 0 && s + 0 <= 2.0) settled++; if (s + 0 > worst) worst = s + 0; if (o + 0 > 0) other++ } \
  /^exit [0-9]+$$/ { exited = 1 } \
  END { close_log(); allowed = int(5 * trials / 100); \
    det_ok = trials - within <= allowed; set_ok = settled == trials; \
    printf "%s detection: %d trials, %d detected within one sample of the true code phase, %d detections elsewhere; target at least 95 in 100 (%d misses allowed): %s\n", \
      name, trials, within, detected - within, allowed, det_ok ? "pass" : "FAIL"; \
    printf "%s settle: %d of %d trials had a notch settled within 2 ms (worst %.3f ms, -1 for never): %s\n", \
      name, settled, trials, worst, set_ok ? "pass" : "FAIL"; \
    printf "%s other checks: %d trials failed another check, %d logs broken: %s\n", \
      name, other, broken, other + broken == 0 ? "pass" : "FAIL"; \
    exit (det_ok && set_ok && other + broken == 0) ? 0 : 1 }

.PHONY: target4 target4-full target4-top target4-top20 target4-top-full
target4: $(call DV_T4_LOGS,$(DV_T4_SIM),$(DV_T4_BUILD),target4,$(shell seq 1 20))
	@awk -v name=target4 -v worst=-1 '$(DV_T4_AWK)' $^

target4-full: $(call DV_T4_LOGS,$(DV_T4_FULL_SIM),$(DV_T4_BUILD),target4,$(shell seq 1 100))
	@awk -v name=target4-full -v worst=-1 '$(DV_T4_AWK)' $^

target4-top20: $(call DV_T4_LOGS,$(DV_T4_TOP20_SIM),$(DV_T4_TOP_BUILD),target4top,$(shell seq 1 20))
	@awk -v name=target4-top20 -v worst=-1 '$(DV_T4_AWK)' $^

target4-top-full: $(call DV_T4_LOGS,$(DV_T4_TOP20_SIM),$(DV_T4_TOP_BUILD),target4top,$(shell seq 1 100))
	@awk -v name=target4-top-full -v worst=-1 '$(DV_T4_AWK)' $^

DV_ARGS_target4_top = --analog $(DV_OUT)/cases/t4-1.bin
DV_DEPS_target4_top = $(DV_OUT)/cases/t4-1.bin
DV_SAMPLE_KEEP := $(DV_TOP_TARGETS)
DV_TOP_TARGETS :=
$(eval $(call DV_TOP_RULE,target4_top,$(DV_T4_TOP_SIM),$(DV_T4_TOP_BUILD),1))
target4-top: $(DV_TOP_TARGETS)
$(eval $(call DV_TOP_RULE,target4_top,$(DV_SECOND_SIM),$(DV_T4_TOP_BUILD),1))
DV_TOP_TARGETS := $(DV_SAMPLE_KEEP) $(DV_TOP_TARGETS)

TOP_TESTS += target4 top-target4_top-$(DV_T4_TOP_SIM)-$(DV_T4_TOP_BUILD)-1 \
  top-target4_top-$(DV_SECOND_SIM)-$(DV_T4_TOP_BUILD)-1
DV_LONG_SECOND += top-target4_top-$(DV_SECOND_SIM)-$(DV_T4_TOP_BUILD)-1
