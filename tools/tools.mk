# tool commands, the only place that names the team's synthesis, layout, simulation and
# equivalence tools; the rest of the build uses these variables

# simulation: compile and run a testbench at once, exits non-zero on $error or a failed assertion
SIM_TOOL := poppy sim
SIM ?= $(SIM_TOOL)
SIM_FLAGS ?= --timescale 1ns/1ps
# the simulator's Verilator-compatible front end, for the C++ harness
SIM_VERILATE ?= poppy verilate
# random initial state of the design under test: $(call SIM_RANDOM_STATE,seed,module)
SIM_TWO_STATE = --two-state=random:$(1) --two-state-module $(2)
SIM_RANDOM_STATE = $(call SIM_TWO_STATE,$(1),$(2))

# synthesis
SYNTH ?= gatesyn
SYNTH_LINT = $(SYNTH) lint --rules chip --no-latches
SYNTH_ELAB = $(SYNTH) elab

# place and route, equivalence
PNR_EXE ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck

# open tools
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
SBY ?= sby

# simulator run: $(call sim_run,top,seed,sources and options)
sim_run = $(SIM) $(SIM_FLAGS) --top $(1) --seed $(2) $(3)
# the same from a random initial state of one module: $(call sim_run_random,top,seed,module,sources);
# these runs stay in the simulator when the coverage runner takes the place of SIM
SIM_RANDOM ?= $(SIM)
SIM_RANDOM_FLAGS ?= --timescale 1ns/1ps
sim_run_random = $(SIM_RANDOM) $(SIM_RANDOM_FLAGS) --top $(1) --seed $(2) $(call SIM_TWO_STATE,$(2),$(3)) $(4)

# elaboration by synthesis: no latch, loop, undriven or multiply driven net
.PHONY: elab
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(SYNTH_LINT) --top kg_top -F $(RTL_DIR)/kg_$*.f
