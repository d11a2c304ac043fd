# the correlation-shape monitor on live samples of both bands (L1 alone on the small build),
# outside make test: on L1 a
# second replica of the same code 0.25 chip behind the satellite, in phase and at its carrier
# frequency, and on L5 one 0.2 chip behind that drifts away at 2 chip/s (230 Hz), both 3 dB
# stronger and appearing at 18 ms, after the channels' baseline window; a clean satellite
# beside each. The files hold 70 ms, and the run stops once both distorted channels are flagged;
# one deviation sets DISTORT, to keep the run near 35 ms of band.
DV_TRACK_MON_L1 := $(DV_OUT)/cases/track_mon_l1.bin
DV_TRACK_MON_L5 := $(DV_OUT)/cases/track_mon_l5.bin
DV_TRACK_MON_SAMPLES := 2864400
DV_TRACK_MON_ON := 736560

$(DV_TRACK_MON_L1): dv/gen/kg_gen.py dv/top/mon.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples $(DV_TRACK_MON_SAMPLES) --seed 61 \
	  --sat prn=11,cn0=50,doppler=1800,delay=5000,phase=0.4 --sat prn=23,cn0=50,doppler=-2600,delay=21000,phase=1.7 \
	  --replica of=0,cn0=53,lag=0.25,doppler=0,phase=0,start=$(DV_TRACK_MON_ON)

$(DV_TRACK_MON_L5): dv/gen/kg_gen.py dv/top/mon.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples $(DV_TRACK_MON_SAMPLES) --seed 62 \
	  --sat l5=1234,cn0=50,doppler=1300,delay=7000,phase=0.9 --sat l5=4321,cn0=50,doppler=-2100,delay=26000,phase=2.5 \
	  --replica of=0,cn0=53,lag=0.2,doppler=-230,phase=0,start=$(DV_TRACK_MON_ON)

DV_TRACK_MON_SIM ?= verilator
DV_TRACK_MON_DEVIATIONS ?= 1

# the one-band build runs the L1 half of the same test
define DV_TRACK_MON_RULE
.PHONY: track-mon-top-$(1)
track-mon-top-$(1): $(call DV_BIN,$(DV_TRACK_MON_SIM),$(1)) $(DV_TRACK_MON_L1) $(DV_TRACK_MON_L5)
	$$(call DV_CHECK_RUN,$(call DV_BIN,$(DV_TRACK_MON_SIM),$(1)) --test track_mon --seed $(DV_SEED) \
	  --band $(DV_TRACK_MON_L1) --band5 $(DV_TRACK_MON_L5) --deviations $(DV_TRACK_MON_DEVIATIONS) \
	  $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/track-mon-top-$(1).log,track_mon)
endef

$(foreach b,$(BUILDS),$(eval $(call DV_TRACK_MON_RULE,$(b))))

.PHONY: track-mon-top
track-mon-top: $(addprefix track-mon-top-,$(BUILDS))

# make test's monitor case at the top level: a replica present from the start, caught by the
# band's limits in the first window of 16 dumps. The test forms its own samples (C/A codes at
# 10.23 Mchip/s, dumps of 0.1 ms), so the run covers about 2.5 ms of band.
DV_TRACK_MON_LIMITS_SIM ?= verilator
DV_TRACK_MON_LIMITS_BUILD ?= small

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,track_mon_limits,$(s),$(b),$(DV_SEED)))))

.PHONY: track-mon-limits
track-mon-limits: top-track_mon_limits-$(DV_TRACK_MON_LIMITS_SIM)-$(DV_TRACK_MON_LIMITS_BUILD)-$(DV_SEED)

TOP_TESTS += top-track_mon_limits-$(DV_TRACK_MON_LIMITS_SIM)-$(DV_TRACK_MON_LIMITS_BUILD)-$(DV_SEED)
