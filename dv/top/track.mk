# target 3 through the top level: 200 ms of live L1 samples with 12 satellites, four at each
# of 35, 40 and 45 dB-Hz, tracked by the 15 Hz PLL on 1 ms dumps, outside make test for its
# 90 million core cycles. The Dopplers lie 1000/12 Hz apart modulo 1 kHz, so that no two
# satellites beat within 83 Hz of a multiple of 1 kHz, where the C/A codes' cross-correlation
# lines would fall inside the loop's bandwidth and add to the thermal jitter
# (target3_xcorr.py predicts the pooled ratios of a list).
DV_TRACK_T3_BAND := $(DV_OUT)/cases/track_target3_band.bin
DV_TRACK_T3_SATS := \
  --sat prn=1,cn0=35,doppler=-5000.0,delay=7919,phase=0.1,data=1,bit_offset=0 \
  --sat prn=2,cn0=40,doppler=-3916.7,delay=15838,phase=1.0,data=1,bit_offset=1 \
  --sat prn=3,cn0=45,doppler=-2833.3,delay=23757,phase=1.9,data=1,bit_offset=2 \
  --sat prn=4,cn0=35,doppler=-1750.0,delay=31676,phase=2.8,data=1,bit_offset=3 \
  --sat prn=5,cn0=40,doppler=-666.7,delay=39595,phase=3.7,data=1,bit_offset=4 \
  --sat prn=6,cn0=45,doppler=416.7,delay=6594,phase=4.6,data=1,bit_offset=5 \
  --sat prn=7,cn0=35,doppler=1500.0,delay=14513,phase=5.5,data=1,bit_offset=6 \
  --sat prn=8,cn0=40,doppler=2583.3,delay=22432,phase=0.12,data=1,bit_offset=7 \
  --sat prn=9,cn0=45,doppler=3666.7,delay=30351,phase=1.02,data=1,bit_offset=8 \
  --sat prn=10,cn0=35,doppler=4750.0,delay=38270,phase=1.92,data=1,bit_offset=9 \
  --sat prn=11,cn0=40,doppler=-4166.7,delay=5269,phase=2.82,data=1,bit_offset=10 \
  --sat prn=12,cn0=45,doppler=4916.7,delay=13188,phase=3.72,data=1,bit_offset=11

$(DV_TRACK_T3_BAND): dv/gen/kg_gen.py dv/top/track.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) track --out $@ --samples 8200000 --seed 33 $(DV_TRACK_T3_SATS)

DV_TRACK_T3_SIM ?= verilator
DV_TRACK_T3_BUILD ?= large

.PHONY: track-target3
track-target3: $(call DV_BIN,$(DV_TRACK_T3_SIM),$(DV_TRACK_T3_BUILD)) $(DV_TRACK_T3_BAND)
	$(call DV_CHECK_RUN,$(call DV_BIN,$(DV_TRACK_T3_SIM),$(DV_TRACK_T3_BUILD)) --test track_target3 --seed $(DV_SEED) \
	  --band $(DV_TRACK_T3_BAND) $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/track-target3.log,track_target3)

# the jitter ratios that thermal noise and the codes' cross-correlation predict for the list
.PHONY: track-target3-xcorr
track-target3-xcorr:
	$(PYTHON) dv/top/target3_xcorr.py $(subst --sat ,--sat=,$(DV_TRACK_T3_SATS))

# the top-level tests of this group share a header that top.mk does not list
$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_BIN,$(s),$(b)): dv/top/top_track_util.h dv/top/kg_top_util.h)))

# correlator, tracking and measurement tests of the main path
DV_TRACK_STARTS_L1 := $(DV_OUT)/cases/track_starts_l1.bin
DV_TRACK_STARTS_L5 := $(DV_OUT)/cases/track_starts_l5.bin
DV_TRACK_EPOCHS_BAND := $(DV_OUT)/cases/track_epochs_band.bin
DV_TRACK_HANDOFF_BAND := $(DV_OUT)/cases/track_handoff_band.bin
DV_TRACK_OVERLAY_BAND := $(DV_OUT)/cases/track_overlay_band.bin

$(DV_TRACK_STARTS_L1): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 110000 --seed 41 --sat prn=1,cn0=45,doppler=-4000,delay=1000,phase=0.5

$(DV_TRACK_STARTS_L5): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 110000 --seed 42

# two satellites on L1 for the epoch latch
$(DV_TRACK_EPOCHS_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 160000 --seed 43 --sat prn=5,cn0=45,doppler=1200,delay=5000,phase=0.4 \
	  --sat prn=12,cn0=42,doppler=-2300,delay=21000,phase=2.0

# 40 ms of PRN 3 at +2,750 Hz and PRN 17 at -1,500 Hz, both at 45 dB-Hz
$(DV_TRACK_HANDOFF_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 1636800 --seed 44 --sat prn=3,cn0=45,doppler=2750,delay=7000,phase=0.9 \
	  --sat prn=17,cn0=45,doppler=-1500,delay=23000,phase=2.2

# one satellite at 50 dB-Hz with a 10-bit overlay, in its period with overlay index 6 at block 4
$(DV_TRACK_OVERLAY_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) track --out $@ --samples 250000 --seed 45 \
	  --sat prn=7,cn0=50,doppler=1000,delay=-251000,phase=0.7,overlay=709,overlay_length=10

DV_ARGS_track_starts = --band $(DV_TRACK_STARTS_L1) --band5 $(DV_TRACK_STARTS_L5)
DV_DEPS_track_starts = $(DV_TRACK_STARTS_L1) $(DV_TRACK_STARTS_L5)
DV_ARGS_track_word11 = --band $(DV_TRACK_EPOCHS_BAND)
DV_DEPS_track_word11 = $(DV_TRACK_EPOCHS_BAND)
DV_ARGS_track_epochs = --band $(DV_TRACK_EPOCHS_BAND)
DV_DEPS_track_epochs = $(DV_TRACK_EPOCHS_BAND)
DV_ARGS_track_overlay = --band $(DV_TRACK_OVERLAY_BAND)
DV_DEPS_track_overlay = $(DV_TRACK_OVERLAY_BAND)
DV_ARGS_track_restart = --band $(DV_TRACK_HANDOFF_BAND)
DV_DEPS_track_restart = $(DV_TRACK_HANDOFF_BAND)
DV_ARGS_track_mailbox = --band $(DV_TRACK_HANDOFF_BAND)
DV_DEPS_track_mailbox = $(DV_TRACK_HANDOFF_BAND)

# short tests on every simulator and build; make test takes its two pairings
DV_TRACK_SHORT := track_starts track_word11 track_epochs track_overlay
DV_TRACK_TOP_BEFORE := $(DV_TOP_TARGETS)
$(foreach t,$(DV_TRACK_SHORT),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))

# the handoff tests run a capture job of 16 ms and up to 18 million core cycles each, so they
# have their own target
DV_TRACK_LONG := track_restart track_mailbox
$(foreach t,$(DV_TRACK_LONG),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))
DV_TOP_TARGETS := $(DV_TRACK_TOP_BEFORE)

DV_TRACK_TESTS := $(foreach t,$(DV_TRACK_SHORT),$(foreach c,$(DV_TEST_CONFIGS),top-$(t)-$(c)-$(DV_SEED)))

.PHONY: track track-handoff
track: $(DV_TRACK_TESTS)
track-handoff: $(foreach t,$(DV_TRACK_LONG),top-$(t)-$(DV_SECOND_SIM)-$(DV_MAINPATH_BUILD)-$(DV_SEED))

TOP_TESTS += $(DV_TRACK_TESTS)
