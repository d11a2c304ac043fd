# the steered run: pulses steered onto the code epochs of one L1 channel tracked at 45 dB-Hz,
# from the time and measurement records alone, over 11 pulses at one code period. It needs
# up to 450,000 samples of band 0, so it stays outside make test.
DV_PPS_STEER_BAND := $(DV_OUT)/cases/pps_steer_band.bin
DV_PPS_STEER_SIM ?= sim
DV_PPS_STEER_BUILD ?= small
DV_PPS_STEER_BIN = $(call DV_BIN,$(DV_PPS_STEER_SIM),$(DV_PPS_STEER_BUILD))

$(DV_PPS_STEER_BAND): dv/gen/kg_gen.py dv/top/pps_steer.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) track --out $@ --samples 450000 --seed 71 \
	  --sat prn=14,cn0=45,doppler=2150,delay=5731.25,phase=0.9,data=1,bit_offset=7

.PHONY: pps-steer
pps-steer: $(DV_PPS_STEER_BIN) $(DV_PPS_STEER_BAND)
	$(call DV_CHECK_RUN,$(DV_PPS_STEER_BIN) --test pps_steer --seed $(DV_SEED) --band $(DV_PPS_STEER_BAND) \
	  $(call DV_RANDOM_STATE,$(DV_SEED)),$(DV_OUT)/logs/pps-steer.log,pps_steer)
