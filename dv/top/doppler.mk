# tracking at the largest Dopplers: one channel at each of -5,000, 0 and +5,000 Hz at 35 and at
# 45 dB-Hz, started from the truth by the host, through the top level over 200 ms and a short
# 40 ms run, and through the model's lanes and tracking arithmetic over the same files
DV_DOPPLER_SATS := \
  --sat prn=1,cn0=35,doppler=-5000,delay=7919,phase=0.1,data=1,bit_offset=0 \
  --sat prn=4,cn0=35,doppler=0,delay=15838,phase=1.0,data=1,bit_offset=3 \
  --sat prn=10,cn0=35,doppler=5000,delay=23757,phase=1.9,data=1,bit_offset=6 \
  --sat prn=3,cn0=45,doppler=-5000,delay=31676,phase=2.8,data=1,bit_offset=9 \
  --sat prn=6,cn0=45,doppler=0,delay=39595,phase=3.7,data=1,bit_offset=12 \
  --sat prn=12,cn0=45,doppler=5000,delay=6594,phase=4.6,data=1,bit_offset=15
DV_DOPPLER_BAND := $(DV_OUT)/cases/track_doppler_band.bin
DV_DOPPLER_SHORT_BAND := $(DV_OUT)/cases/track_doppler_short_band.bin

$(DV_DOPPLER_BAND): dv/gen/kg_gen.py dv/top/doppler.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) track --out $@ --samples 8200000 --seed 61 $(DV_DOPPLER_SATS)

$(DV_DOPPLER_SHORT_BAND): dv/gen/kg_gen.py dv/top/doppler.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) track --out $@ --samples 1660000 --seed 62 $(DV_DOPPLER_SATS)

DV_DOPPLER_SIM ?= $(DV_LONG_SIM)
DV_DOPPLER_BUILD ?= $(DV_LONG_BUILD)
DV_DOPPLER_BIN = $(call DV_BIN,$(DV_DOPPLER_SIM),$(DV_DOPPLER_BUILD))

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_BIN,$(s),$(b)): dv/top/track_doppler.h)))

# the C/N0 window is 128 dumps over 200 ms and 32 dumps over 40 ms, so that a window ends
.PHONY: track-doppler track-doppler-short track-doppler-model
track-doppler: $(DV_DOPPLER_BIN) $(DV_DOPPLER_BAND)
	$(call DV_CHECK_RUN,$(DV_DOPPLER_BIN) --test track_doppler --seed $(DV_SEED) --band $(DV_DOPPLER_BAND) \
	  --cn0-log2 7 $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/track-doppler.log,track_doppler)

track-doppler-short: $(DV_DOPPLER_BIN) $(DV_DOPPLER_SHORT_BAND)
	$(call DV_CHECK_RUN,$(DV_DOPPLER_BIN) --test track_doppler --seed $(DV_SEED) --band $(DV_DOPPLER_SHORT_BAND) \
	  --cn0-log2 5 --short $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/track-doppler-short.log,track_doppler)

# the short run takes about 1,000 CPU seconds, which make test on two cores has no room for, so
# it stays a target of its own

# the model alone, in seconds
DV_DOPPLER_MODEL := $(DV_OUT)/model/track_doppler_model

$(DV_DOPPLER_MODEL): dv/top/doppler/track_doppler_model.cpp dv/top/track_doppler.h $(DV_MODEL_CPP) \
  $(wildcard dv/model/*.h) sw/include/kg_regs.h
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/model -Idv/top -Isw/include $(filter %.cpp,$^) -o $@

track-doppler-model: $(DV_DOPPLER_MODEL) $(DV_DOPPLER_BAND) $(DV_DOPPLER_SHORT_BAND)
	$(call DV_CHECK_RUN,$(DV_DOPPLER_MODEL) --band $(DV_DOPPLER_SHORT_BAND) --cn0-log2 5 --short,$(DV_OUT)/logs/track-doppler-model-short.log,track_doppler_model)
	$(call DV_CHECK_RUN,$(DV_DOPPLER_MODEL) --band $(DV_DOPPLER_BAND) --cn0-log2 7,$(DV_OUT)/logs/track-doppler-model.log,track_doppler_model)

# one satellite at 35 dB-Hz alone at each Doppler over ten seeds, the estimate against the
# moments in double precision
.PHONY: track-doppler-cn0-study
track-doppler-cn0-study: $(DV_DOPPLER_MODEL)
	$(PYTHON) dv/top/doppler/cn0_study.py --model $(DV_DOPPLER_MODEL) --generator dv/gen/kg_gen.py

# the band file of track-target3 through the model alone, with that test's starts and loops
# (track.mk, read after this file, holds its rule)
.PHONY: track-target3-model
track-target3-model: $(DV_DOPPLER_MODEL) $(DV_OUT)/cases/track_target3_band.bin
	$(call DV_CHECK_RUN,$(DV_DOPPLER_MODEL) --band $(DV_OUT)/cases/track_target3_band.bin --cn0-log2 7,$(DV_OUT)/logs/track-target3-model.log,track_doppler_model)
