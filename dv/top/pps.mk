# the time transfer at the top level: pulses at the smallest period through pps_out and the
# DMA engine, pulse epochs on a started channel, a time mark, a host that stops reading the
# measurement ring and an error response on one of its entries. make test runs it on the
# small build in the simulator.
DV_ARGS_pps = --band $(DV_RECORDS_BAND)
DV_DEPS_pps = $(DV_RECORDS_BAND)

$(foreach s,$(DV_SIMS),$(foreach b,$(BUILDS),$(eval $(call DV_TOP_RULE,pps,$(s),$(b),$(DV_SEED)))))

TOP_TESTS += top-pps-sim-small-$(DV_SEED)
