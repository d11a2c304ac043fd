# host interface and DMA at the top level

DV_HOST_NAMES := host_results host_corerst host_reset_accept host_softrst host_softrst_jobs host_irq host_live

DV_ARGS_host_corerst = --snapshot $(DV_JOB_SNAPSHOT)
DV_DEPS_host_corerst = $(DV_JOB_SNAPSHOT)

# 16 ms at 4,096 samples per millisecond, so that the search, the dwell and the chirp stage of
# the soft reset test's load jobs read loaded samples only
DV_HOST_SOFTRST_SNAPSHOT := $(DV_OUT)/cases/host_softrst_snapshot.bin
$(DV_HOST_SOFTRST_SNAPSHOT): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) snapshot --out $@ --rate 4096 --ms 16 --seed 52 --sat prn=3,cn0=48,doppler=120,delay=2100

DV_ARGS_host_softrst_jobs = --snapshot $(DV_HOST_SOFTRST_SNAPSHOT)
DV_DEPS_host_softrst_jobs = $(DV_HOST_SOFTRST_SNAPSHOT)

# live L1 samples for eight channels: 131 blocks, satellite 5 at 45 dB-Hz, long enough for a
# second error round on the dumps of the sixth code period
DV_HOST_BAND := $(DV_OUT)/cases/host_band.bin
$(DV_HOST_BAND): dv/gen/kg_gen.py dv/top/host.mk
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 268288 --seed 15 --sat prn=5,cn0=45,doppler=1500,delay=9112,phase=0.7

DV_ARGS_host_live = --band $(DV_HOST_BAND)
DV_DEPS_host_live = $(DV_HOST_BAND)

DV_HOST_TARGETS := $(foreach t,$(DV_HOST_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),top-$(t)-$(s)-$(b)-$(DV_SEED))))

$(foreach t,$(DV_HOST_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))

.PHONY: dv-host
dv-host: $(DV_HOST_TARGETS)

TOP_TESTS += $(call DV_IN_TEST,$(DV_HOST_TARGETS))
