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

# layout of every unit from its own synthesis, at the slow and fast corners; units past 40,000
# cells are laid out at the reduced sizes below, which the README lists
PNR_UNITS = $(SYN_UNITS)
PNR_PARAMS_cg = NLANE=1
PNR_PARAMS_trk = NCH=16
PNR_PARAMS_fft = LOG2_MAX=12
PNR_PARAMS_acq = NB=1 NCH=16 FFT_LOG2_MAX=12
PNR_PARAMS_corr = NB=1 NCH=16 NLANE=1
$(foreach unit,$(PNR_UNITS),$(eval PNR_PARAMS_$(unit) ?= $(SYN_PARAMS_$(unit))))
PNR_OUT = $(SYN_OUT)/pnr
PNR_CORES ?= 3

.PHONY: pnr pnr-table $(addprefix pnr-,$(PNR_UNITS))

pnr:
	$(MAKE) -k -j2 $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	  $(PYTHON) syn/pnr_table.py $(PNR_OUT) $(PNR_UNITS) && test $$status -eq 0

pnr-table:
	$(PYTHON) syn/pnr_table.py $(PNR_OUT) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(SYN_OUT)/lists/%.f
	@$(call synth_run,$(SYN_TOP_$*),$(PNR_OUT)/$*/syn,syn/kg_unit.sdc,$<,$(PNR_PARAMS_$*),stages=$(PNR_OUT)/$*/stages)
	@$(call pnr_run,$*,$(SYN_TOP_$*),$(PNR_OUT)/$*,$(PNR_OUT)/$*/syn/$(SYN_TOP_$*).v,$(CURDIR)/syn/kg_unit.sdc)
	$(PYTHON) syn/pnr_table.py $(PNR_OUT) $*

# equivalence of one unit's netlist with its RTL
SYN_CLOCKS_fe = clk fe_clk
EQ_UNITS = $(SYN_UNITS)
# no unit reads an array past its end, so every proof takes the strict x rule, under which no x
# of the reference may take any value (EQ_X_<unit>=auto on the command line relaxes it)

.PHONY: $(addprefix equiv-unit-,$(EQ_UNITS))

$(addprefix equiv-unit-,$(EQ_UNITS)): equiv-unit-%: $(SYN_OUT)/lists/%.f
	@$(call equiv_run,$(SYN_TOP_$*),$(SYN_OUT)/eq/$*,$(CURDIR)/syn/kg_unit.sdc,$<,$(SYN_PARAMS_$*),$(or $(SYN_CLOCKS_$*),clk),$(EQ_X_$*))

# equivalence of one unit's routed netlist with its RTL at the size it was laid out
.PHONY: $(addprefix equiv-pnr-,$(PNR_UNITS))

$(addprefix equiv-pnr-,$(PNR_UNITS)): equiv-pnr-%: $(SYN_OUT)/lists/%.f
	@$(call equiv_prove,$(SYN_TOP_$*),$(SYN_OUT)/eq-pnr/$*,$<,$(PNR_PARAMS_$*),$(or $(SYN_CLOCKS_$*),clk),$(call pnr_netlist,$*,$(PNR_OUT)/$*),$(PNR_OUT)/$*/stages,$(EQ_X_$*))

# gate level: the small build's whole top, synthesized, under the top-level testbench and from X
GATE_OUT = $(SYN_OUT)/gate
GATE_NETLIST = $(GATE_OUT)/syn/kg_top.v

.PHONY: gate-synth

gate-synth: $(GATE_NETLIST)

GATE_CELL_MODELS = $(sort $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(SYN_PLATFORM)/verilog/stdcell/empty.v
GATE_INCLUDES = +incdir+$(RTL_DIR)/include +incdir+$(RTL_DIR)/include/small
GATE_RESET_TB = dv/gate/kg_gate_reset_tb.sv

.PHONY: gate-reset gate-reset-rtl

# the netlist from X: timing checks off, so a flop holds X until its reset or data clears it
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_OUT)/logs
	$(call DV_CHECK_RUN,$(call sim_run,kg_gate_reset_tb,1,-nospecify $(GATE_INCLUDES) \
	  $(GATE_RESET_TB) $(GATE_NETLIST) $(GATE_CELL_MODELS) -F $(RTL_DIR)/lib/models/models.f),\
	  $(GATE_OUT)/logs/gate-reset.log,gate_reset)

# the same bench on the RTL of the small build, four states and no random start
gate-reset-rtl:
	$(call DV_CHECK_RUN,$(call sim_run,kg_gate_reset_tb,1,$(GATE_RESET_TB) -F $(FILELIST_small)),\
	  $(GATE_OUT)/logs/gate-reset-rtl.log,gate_reset)

$(GATE_NETLIST): $(DV_RTL) syn/kg_top.sdc
	@$(call synth_run,kg_top,$(GATE_OUT)/syn,syn/kg_top.sdc,$(FILELIST_small))

# the top-level testbench on the netlist, through the simulator's Verilator front end
GATE_BENCH = $(GATE_OUT)/bench/kg_top_bench
GATE_TOP_TEST = regs

.PHONY: gate-top

$(GATE_BENCH): $(GATE_NETLIST) $(DV_HARNESS_CPP) $(DV_MODEL_CPP) $(DV_TOP_CPP) $(DV_HEADERS)
	@mkdir -p $(dir $@)
	$(SIM_VERILATE) $(call DV_VFLAGS,small) -Mdir $(dir $@) -o kg_top_bench $(GATE_INCLUDES) \
	  $(GATE_NETLIST) $(GATE_CELL_MODELS) -F $(RTL_DIR)/lib/models/models.f \
	  $(abspath $(DV_HARNESS_CPP) $(DV_MODEL_CPP) $(DV_TOP_CPP)) > $(GATE_OUT)/bench.log 2>&1 \
	  || { grep -m 20 -E '%(Error|Warning)' $(GATE_OUT)/bench.log; exit 1; }

gate-top: $(GATE_BENCH)
	$(call DV_CHECK_RUN,$(GATE_BENCH) --test $(GATE_TOP_TEST) --seed 1 $(call DV_RANDOM_STATE,1),\
	  $(GATE_OUT)/logs/gate-top-$(GATE_TOP_TEST).log,$(GATE_TOP_TEST))

# the main path on the netlist: a capture job through its handoff to the tracked channel's dumps
# and measurement records, the top-level test mainpath on its band file (about eleven million
# core cycles). gate-simrate gives the netlist's core cycles per second on a short run, to size
# the main path's run beforehand.
GATE_MAINPATH_TIMEOUT ?= 86400
GATE_SIMRATE_CYCLES ?= 20000

.PHONY: gate-mainpath gate-simrate

gate-mainpath: DV_TIMEOUT = $(GATE_MAINPATH_TIMEOUT)
gate-mainpath: $(GATE_BENCH) $(DV_MAINPATH_BAND)
	$(call DV_CHECK_RUN,$(GATE_BENCH) --test mainpath --seed 1 --band $(DV_MAINPATH_BAND) \
	  $(call DV_RANDOM_STATE,1),$(GATE_OUT)/logs/gate-mainpath.log,mainpath)

# the short main path on the netlist, the same bench: one capture job of three bins through its
# handoff and six measurement records (make mainpath-short runs it on the RTL first)
.PHONY: gate-mainpath-short

gate-mainpath-short: DV_TIMEOUT = $(GATE_MAINPATH_TIMEOUT)
gate-mainpath-short: $(GATE_BENCH) $(DV_MAINPATH_SHORT_BAND)
	$(call DV_CHECK_RUN,$(GATE_BENCH) --test mainpath_short --seed 1 --band $(DV_MAINPATH_SHORT_BAND) \
	  $(call DV_RANDOM_STATE,1),$(GATE_OUT)/logs/gate-mainpath-short.log,mainpath_short)

gate-simrate: $(GATE_BENCH)
	$(call DV_CHECK_RUN,$(GATE_BENCH) --test simrate --cycles $(GATE_SIMRATE_CYCLES) \
	  $(call DV_RANDOM_STATE,1),$(GATE_OUT)/logs/gate-simrate.log,simrate)
	@grep -E '^simrate: [0-9]+ bands' $(GATE_OUT)/logs/gate-simrate.log
