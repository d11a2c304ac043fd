# layout of one synthesized unit; syn/syn.mk passes the unit, its top, netlist and constraints
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# slow corner for timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register-file and RAM tiles of the RAM wrappers
PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 \
  fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
# keeps the router from dropping vias on the macros' M4 pins (syn/pnr_macro_pins.tcl)
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))pnr_macro_pins.tcl
export GDS_ALLOW_EMPTY = fake.*

# design rule check with the routing blockages in place, then per-corner slack, routed nets and
# the check's marker count for the unit table
export PRE_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_check_drc.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
