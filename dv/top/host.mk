# host interface and DMA at the top level

DV_HOST_NAMES := host_results host_corerst host_reset_accept host_softrst host_irq host_live

DV_ARGS_host_corerst = --snapshot $(DV_JOB_SNAPSHOT)
DV_DEPS_host_corerst = $(DV_JOB_SNAPSHOT)

# live L1 samples for eight channels: 118 blocks, satellite 5 at 45 dB-Hz
DV_HOST_BAND := $(DV_OUT)/cases/host_band.bin
$(DV_HOST_BAND): dv/gen/kg_gen.py
	@mkdir -p $(dir $@)
	$(DV_GEN) band --out $@ --samples 241664 --seed 15 --sat prn=5,cn0=45,doppler=1500,delay=9112,phase=0.7

DV_ARGS_host_live = --band $(DV_HOST_BAND)
DV_DEPS_host_live = $(DV_HOST_BAND)

DV_HOST_TARGETS := $(foreach t,$(DV_HOST_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),top-$(t)-$(s)-$(b)-$(DV_SEED))))

$(foreach t,$(DV_HOST_NAMES),$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),\
  $(eval $(call DV_TOP_RULE,$(t),$(s),$(b),$(DV_SEED))))))

.PHONY: dv-host
dv-host: $(DV_HOST_TARGETS)

TOP_TESTS += $(DV_HOST_TARGETS)
