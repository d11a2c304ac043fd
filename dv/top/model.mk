# reference model: its parts computed a second time in NumPy, read by the model's own test
DV_MODEL_VECTORS := $(DV_OUT)/model/vectors/done

$(DV_MODEL_VECTORS): dv/model/test/model_vectors.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/test/model_vectors.py --out $(dir $@)

dv-model: $(DV_MODEL_VECTORS)

# top-level tests against the model; the bench is rebuilt when their shared header changes
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_BIN,$(s),$(b)): dv/top/top_model_common.h)))

# live L1 samples for a capture: satellite 11 at 48 dB-Hz and 1,700 Hz, and a pulse every
# 60,000 samples that the blanker takes; the long file covers a capture at 4,096 samples per
# millisecond
DV_MODEL_CAPTURE_BAND := $(DV_OUT)/cases/model_capture_band.bin
DV_MODEL_CAPTURE_LONG := $(DV_OUT)/cases/model_capture_long.bin
DV_MODEL_CAPTURE_GEN = --seed 21 --sat prn=11,cn0=48,doppler=1700,delay=5000,phase=0.4 \
  --pulse period=60000,width=30,start=20000,amplitude=40

$(DV_MODEL_CAPTURE_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 172000 $(DV_MODEL_CAPTURE_GEN)

$(DV_MODEL_CAPTURE_LONG): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 662000 $(DV_MODEL_CAPTURE_GEN)

# live L1 samples for tracking: satellite 17 at 47 dB-Hz and -2,100 Hz, 5.3 ms, with pulses
DV_MODEL_TRACK_BAND := $(DV_OUT)/cases/model_track_band.bin
$(DV_MODEL_TRACK_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 215000 --seed 23 --sat prn=17,cn0=47,doppler=-2100,delay=7000,phase=1.1 \
	  --pulse period=100000,width=25,start=30000,amplitude=40

# live L1 samples for the notches: satellite 17 with a tone 5 dB over the noise from sample
# 20,000 and a second one 2 dB under it from sample 60,000, 4.9 ms; both stand above the
# engage depth of the canceller's reset values, about 1.2 dB over the noise
DV_MODEL_NOTCH_BAND := $(DV_OUT)/cases/model_notch_band.bin
$(DV_MODEL_NOTCH_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 200000 --seed 25 --sat prn=17,cn0=47,doppler=-2100,delay=7000,phase=1.1 \
	  --cw freq=1100000,db=5,start=20000 --cw freq=-2300000,db=3,start=60000

# the large build captures at 16,384 samples per millisecond, the small one at 4,096
DV_ARGS_model_capture = --band $(DV_MODEL_CAPTURE_BAND) --band-long $(DV_MODEL_CAPTURE_LONG)
DV_DEPS_model_capture = $(DV_MODEL_CAPTURE_BAND) $(DV_MODEL_CAPTURE_LONG)
DV_ARGS_model_track = --band $(DV_MODEL_TRACK_BAND)
DV_DEPS_model_track = $(DV_MODEL_TRACK_BAND)
DV_ARGS_model_notch = --band $(DV_MODEL_NOTCH_BAND)
DV_DEPS_model_notch = $(DV_MODEL_NOTCH_BAND)

DV_MODEL_TOP_SAVED := $(DV_TOP_TARGETS)
DV_TOP_TARGETS :=
$(foreach t,model_capture model_track model_notch,$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))
DV_MODEL_TOP_TARGETS := $(DV_TOP_TARGETS)
DV_TOP_TARGETS := $(DV_MODEL_TOP_SAVED)

# make test runs the capture on the large build in Verilator, so that a live capture at
# 16,384 samples per millisecond is checked at the top level, and the tracking and notch runs
# as long tests; make model-top-all runs all three on every simulator and build
.PHONY: model-top model-top-all
DV_MODEL_TOP_TEST := top-model_capture-verilator-large-$(DV_SEED) $(call DV_LONG_RUNS,model_track model_notch)
model-top: $(DV_MODEL_TOP_TEST)
model-top-all: $(DV_MODEL_TOP_TARGETS)

TOP_TESTS += $(DV_MODEL_TOP_TEST)
DV_LONG_SECOND += $(call DV_LONG_SECONDS,model_track model_notch)
