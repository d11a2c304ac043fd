# synthesis commands for syn/syn.mk

SYNTH_SCRIPT ?= tools/synth.tcl
SYNTH_THREADS ?= 4
# endpoints listed by slack in endpoints.rpt
SYNTH_ENDPOINTS ?= 200
# Figures of the layout estimate that synthesis aims at, as name:value words. The timing
# figures are read with ideal clocks, and by default the estimate credits every input port
# with the depth of a clock tree, so a unit's port paths were built for time that the figure
# does not give them; latency:0 aims at ideal clocks at the ports as well. The estimate times
# wide nets as buffered trees and the figures time them as they stand, up to about 150 ps
# apart, so paths between registers are aimed 7% inside the period (derate:0.07).
SYNTH_ESTIMATE ?= latency:0 derate:0.07
# the draw of the synthesis; the same sources, settings and draw give the same netlist
SYNTH_SEED ?= 0

# one top: $(call synth_run,top,out folder,constraints,file lists,parameters,further words)
# A constraint that fails to apply (SDC-002) or a port left without a clock (SDC-006) fails
# the run, because the timing figures would then be incomplete.
synth_run = mkdir -p $(2) && rm -f $(2)/figures.txt && \
  $(SYNTH) --run-record $(2)/run.json $(SYNTH_SCRIPT) top=$(1) out=$(2) sdc=$(3) root=$(CURDIR) \
    $(addprefix list=,$(4)) $(addprefix param=,$(5)) $(addprefix lib=,$(SYN_LIBS)) \
    $(addprefix lef=,$(SYN_LEFS)) $(addprefix dont_use=,$(SYN_DONT_USE)) \
    threads=$(SYNTH_THREADS) endpoints=$(SYNTH_ENDPOINTS) $(addprefix estimate=,$(SYNTH_ESTIMATE)) \
    seed=$(SYNTH_SEED) $(6) > $(2)/synth.log 2>&1 \
  || { grep -E '^ERROR' $(2)/synth.log | head -20; echo "synthesis of $(1) failed, see $(2)/synth.log"; exit 1; }; \
  if grep -E '\[SDC-00[26]\]' $(2)/synth.log; then echo "constraints of $(1) not applied"; exit 1; fi; \
  test -s $(2)/figures.txt && \
  { test -s $(2)/sources.txt || { echo "no source list in $(2)"; exit 1; }; } && \
  printf 'rtl_sha256=%s\n' "$$(cd $(2)/sources && sort -u ../sources.txt | xargs sha256sum | \
    sha256sum | cut -c1-16)" >> $(2)/figures.txt && \
  cat $(2)/figures.txt

# timing summary of a run, as the note of the whole design gives it
synth_summary = grep -E '\[FLOW-04[0-2]\]' $(1)/synth.log && grep -q '\[FLOW-040\]' $(1)/synth.log

# equivalence of a unit's netlist with its RTL, macros compared at their pins:
# $(call equiv_run,top,folder,constraints,file list,parameters,clocks,x rule) synthesizes the
# netlist first, $(call equiv_prove,top,folder,file list,parameters,clocks,netlist,stages,x rule)
# takes a routed one with the stages of its synthesis.
# The checker refuses inputs in its working folder, so they lie in in/ below it. Only exit 0
# passes: 2 (no answer) fails like 1 (not equivalent).
# The x rule is free unless given: the netlist must then agree whatever an x of the reference
# holds. Under auto an x of the reference may be any value where the reference's findings name
# x, undriven nets or case pragmas (a read past the end of an array, for one), since the
# netlist takes any value there; the log lists those findings.
EQCHECK_WALL_S ?= 1800
equiv_run = rm -rf $(2) && mkdir -p $(2)/in && \
  $(call synth_run,$(1),$(2)/in/syn,$(3),$(4),$(5),stages=$(2)/in/stages) && \
  $(call equiv_check,$(1),$(2),$(4),$(5),$(6),in/syn/$(1).v,$(7))
equiv_prove = rm -rf $(2) && mkdir -p $(2)/in && \
  { test -s $(6) || { echo "no routed netlist $(6)"; exit 1; }; } && \
  cp $(6) $(2)/in/routed.v && cp -r $(7) $(2)/in/stages && \
  $(call equiv_check,$(1),$(2),$(3),$(4),$(5),in/routed.v,$(8))
equiv_x_findings = grep -E '^(x|undriven|full_case|parallel_case) ' $(1)/in/ref.findings
equiv_check = $(SYNTH) ref --top $(1) $(addprefix --lib ,$(SYN_LIBS)) $(addprefix -G ,$(4)) -F $(3) \
    -o $(2)/in/ref.v --findings $(2)/in/ref.findings > $(2)/ref.log 2>&1 \
  || { tail -20 $(2)/ref.log; exit 1; }; \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['$(6)', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYN_LIBS),'$(lib)'))]"; \
    echo "mode: replace"; \
    $(if $(filter auto,$(7)),if $(call equiv_x_findings,$(2)) > /dev/null; \
      then echo "golden_x: dont_care"; else echo "golden_x: free"; fi;,echo "golden_x: free";) \
    echo "coarse_cells: true"; \
    echo "clock: [$(subst $(eval) ,$(comma) ,$(5))]"; \
    $(if $(word 2,$(5)),echo "control_rule: off";) \
    echo "hints: ['in/stages']"; \
    echo "report_json: 'eqcheck.json'"; \
    echo "budget_wall_s: $(EQCHECK_WALL_S)"; } > $(2)/job.yaml && \
  $(if $(filter auto,$(7)),{ ! grep -q 'golden_x: dont_care' $(2)/job.yaml || \
    { echo "$(1): an x of the reference may be any value by these findings:"; \
      $(call equiv_x_findings,$(2)) | head -8; }; } &&) \
  cd $(2) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
  tail -5 eqcheck.log; echo "equivalence of $(1): exit $$status"; test $$status -eq 0

# layout of one synthesized unit under the stock flow, with the router as its OpenROAD:
# $(call pnr_run,unit,top,folder,netlist,constraints); the flow's results, reports and logs
# lie below the folder. The flow runs with one job: its stage constraints (2_1_floorplan.sdc,
# 5_1_grt.sdc) have no rules of their own and exist only once their stage has run, so a flow
# that shares the job server of make pnr, or of make -j pnr-<unit>, stops before its first step.
PNR_FLOW_VARIABLES = DESIGN_CONFIG=$(CURDIR)/syn/config.mk OPENROAD_EXE=$(PNR_EXE)
pnr_run = mkdir -p $(3) && \
  $(MAKE) -j1 -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARIABLES) WORK_HOME=$(abspath $(3)) NUM_CORES=$(PNR_CORES) \
    PNR_UNIT=$(1) PNR_TOP=$(2) PNR_NETLIST=$(abspath $(4)) PNR_SDC=$(5) > $(3)/flow.log 2>&1 \
  || { tail -30 $(3)/flow.log; echo "layout of $(2) failed, see $(3)/flow.log"; exit 1; }
pnr_netlist = $(abspath $(2))/results/asap7/$(1)/base/6_final.v
comma := ,

# the RAM wrappers instance the platform macros under synthesis, so the elaboration check reads
# their models as trusted cells
SYNTH_LINT += $(addprefix --ours ,$(sort $(wildcard $(RTL_DIR)/lib/models/*.v)))
