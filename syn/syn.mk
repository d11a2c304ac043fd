# synthesis at the slow corner of ASAP7 (SS, RVT, NLDM) with the platform's register-file and
# RAM macros; figures go to $(BUILD)/syn
include tools/synth.mk

SYN_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR = $(SYN_PLATFORM)/lib/NLDM
SYN_CELL_LIBS = \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 \
  fakeram7_256x32
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS = $(foreach macro,$(SYN_MACROS),$(SYN_PLATFORM)/lef/$(macro).lef)
SYN_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
SYN_LEFS = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(SYN_MACRO_LEFS)
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# unit tops with the sizes of the large build
SYN_UNITS = fe ic rs cg fft acq corr trk meas host
SYN_TOP_fe = kg_fe_band
SYN_TOP_ic = kg_ic_band
SYN_TOP_rs = kg_rs_top
SYN_TOP_cg = kg_cg_top
SYN_TOP_fft = kg_fft_engine
SYN_TOP_acq = kg_acq_top
SYN_TOP_corr = kg_corr_top
SYN_TOP_trk = kg_trk_top
SYN_TOP_meas = kg_meas_top
SYN_TOP_host = kg_host_top
SYN_PARAMS_fe = BAND=0
SYN_PARAMS_ic = BAND=0
SYN_PARAMS_rs = NB=2 FFT_LOG2_MAX=14
SYN_PARAMS_cg = NLANE=4
SYN_PARAMS_fft = LOG2_MAX=14
SYN_PARAMS_acq = NB=2 NCH=64 FFT_LOG2_MAX=14
SYN_PARAMS_corr = NB=2 NCH=64 NLANE=4
SYN_PARAMS_trk = NCH=64
SYN_PARAMS_meas = NB=2 NCH=64
SYN_PARAMS_host =

# units whose modules another unit instances
SYN_USES_corr = cg

SYN_OUT = $(BUILD)/syn

.PHONY: synth synth-units ram-map-check $(addprefix synth-unit-,$(SYN_UNITS))

synth:
	@$(call synth_run,kg_top,$(SYN_OUT)/kg_top,syn/kg_top.sdc,$(FILELIST_large))
	@$(call synth_summary,$(SYN_OUT)/kg_top)

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

# each unit with the shared blocks alone, so one unit that does not parse stops no other
$(SYN_OUT)/lists/%.f: syn/syn.mk
	@mkdir -p $(dir $@)
	@printf '%s\n' '+incdir+$(CURDIR)/$(RTL_DIR)/include' \
	  '+incdir+$(CURDIR)/$(RTL_DIR)/include/large' '-F $(CURDIR)/$(RTL_DIR)/lib/lib.f' \
	  $(foreach unit,$(SYN_USES_$*) $*,'-F $(CURDIR)/$(RTL_DIR)/$(unit)/$(unit).f') > $@

$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%: $(SYN_OUT)/lists/%.f
	@$(call synth_run,$(SYN_TOP_$*),$(SYN_OUT)/$*,syn/kg_unit.sdc,$<,$(SYN_PARAMS_$*))
	@$(call synth_summary,$(SYN_OUT)/$*)

# the macro tiling of the RAM wrappers against a reference array, in both views
RAM_CHECK_SOURCES = syn/ram_check/kg_ram_check_tb.sv syn/ram_check/kg_ram_check_1r1w.sv \
  syn/ram_check/kg_ram_check_sp.sv $(RTL_DIR)/lib/kg_lib_ram_1r1w.v $(RTL_DIR)/lib/kg_lib_ram_sp.v

ram-map-check:
	@mkdir -p $(SYN_OUT)/ram_check
	$(call sim_run,kg_ram_check_tb,1,$(RAM_CHECK_SOURCES)) > $(SYN_OUT)/ram_check/flop.log 2>&1; \
	  status=$$?; tail -3 $(SYN_OUT)/ram_check/flop.log; test $$status -eq 0
	grep -q 'ram_check_flop: [0-9]* passed, 0 failed' $(SYN_OUT)/ram_check/flop.log
	$(call sim_run,kg_ram_check_tb,1,$(RAM_CHECK_SOURCES) -D SYNTHESIS \
	  -F $(RTL_DIR)/lib/models/models.f) > $(SYN_OUT)/ram_check/macro.log 2>&1; \
	  status=$$?; tail -3 $(SYN_OUT)/ram_check/macro.log; test $$status -eq 0
	grep -q 'ram_check_macro: [0-9]* passed, 0 failed' $(SYN_OUT)/ram_check/macro.log

# layout of small units from their synthesized netlists, at the slow and fast corners
PNR_UNITS = fe ic meas host
PNR_CORES ?= 4

.PHONY: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: synth-unit-%
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYN_OUT)/pnr/$* OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  PNR_UNIT=$* PNR_TOP=$(SYN_TOP_$*) PNR_NETLIST=$(SYN_OUT)/$*/$(SYN_TOP_$*).v \
	  PNR_SDC=$(CURDIR)/syn/kg_unit.sdc

# equivalence of one unit's netlist with its RTL
SYN_CLOCKS_fe = clk fe_clk
EQ_UNITS = $(SYN_UNITS)

.PHONY: $(addprefix equiv-unit-,$(EQ_UNITS))

$(addprefix equiv-unit-,$(EQ_UNITS)): equiv-unit-%: $(SYN_OUT)/lists/%.f
	@$(call equiv_run,$(SYN_TOP_$*),$(SYN_OUT)/eq/$*,$(CURDIR)/syn/kg_unit.sdc,$<,$(SYN_PARAMS_$*),$(or $(SYN_CLOCKS_$*),clk))
