# one-line RTL mutants; a unit joins MUTANT_UNITS in the landing where its own tests pass
MUTANT_UNITS ?= host fft rs cg trk fe ic acq meas corr
MUTANT_TIMEOUT ?= 900
# ids of a subset of the units' rows, for example MUTANT_ROWS="40 41"; empty runs them all
MUTANT_ROWS ?=
YOSYS ?= yosys
YOSYS_ABC ?= yosys-abc
SBY ?= sby

# a row listed in equivalent.tsv runs the make targets of its proof, not its test
mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: no unit listed"; exit 1; }
	$(PYTHON) dv/mutants/mutate.py run $(MUTANT_UNITS) --build $(abspath $(BUILD))/mutants \
	  $(if $(strip $(MUTANT_ROWS)),--rows "$(strip $(MUTANT_ROWS))") --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --waivers dv/mutants/waivers.tsv --equivalent dv/mutants/equivalent.tsv

# proofs of the survivors listed in equivalent.tsv that no unit test target runs: a changed
# reset value is overwritten within a bound of cycles after the reset, or is never seen
# before its first write, and each proof has a control whose change must be seen
MUTANT_PROOF = $(PYTHON) dv/mutants/reset_proof.py --yosys $(YOSYS) --abc $(YOSYS_ABC) --sby $(SBY) \
  --incdir rtl/include --incdir rtl/include/large --incdir rtl/corr --reset rst_n
MUTANT_PROOF_BUILD = $(BUILD)/mutants/proofs
# the lane and its submodules, from the correlator's file list
MUTANT_LANE_FILES := rtl/cg/kg_cg_lfsr.v $(addprefix rtl/corr/,$(filter kg_corr_add32.v \
  kg_corr_sincos.v kg_corr_lane%.v,$(shell sed -e 's/\/\/.*//' rtl/corr/corr.f)))
MUTANT_NOTCH = --top kg_ic_notch --flist rtl/ic/ic.f --file rtl/ic/kg_ic_notch.v
MUTANT_LANE = --top kg_corr_lane --flist $(abspath $(MUTANT_PROOF_BUILD))/lane.f \
  --file $(abspath rtl/corr/kg_corr_lane.v)

MUTANT_PROOF_NAMES := 33 33_seen 39 39_seen

.PHONY: mutant-proofs $(addprefix mutant-proof-,$(MUTANT_PROOF_NAMES))

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOF_NAMES))

$(MUTANT_PROOF_BUILD)/lane.f: rtl/corr/corr.f dv/mutants/mutants.mk
	@mkdir -p $(MUTANT_PROOF_BUILD)
	@printf '%s\n' $(abspath $(MUTANT_LANE_FILES)) > $@

# row 33: the normalized step is written with g_valid and may keep its reset value for any
# time. A copy of the notch with that reset value unknown must keep every output and every
# other register known, and the step known once written. The control reads the step in the
# next stage whether d_valid is set or not, and must fail.
MUTANT_STEP = --name mutant_$(1) $(MUTANT_NOTCH) \
  --a "d_delta_i <= {DELTA_W{1'b0}};" --b "d_delta_i <= {DELTA_W{1'b1}};" \
  --unknown "d_delta_i <= {DELTA_W{1'bx}};" --target d_delta_i --written-by g_valid --depth 4

mutant-proof-33 mutant-proof-33_seen: mutant-proof-%:
	@mkdir -p $(MUTANT_PROOF_BUILD)
	$(MUTANT_PROOF) $(call MUTANT_STEP,$*) $(if $(findstring seen,$*),--expect-seen \
	  --edit "if (d_valid) begin" "if (1'b1) begin") \
	  $(MUTANT_PROOF_BUILD)/$* > $(MUTANT_PROOF_BUILD)/$*.txt 2>&1 \
	  || { cat $(MUTANT_PROOF_BUILD)/$*.txt; exit 1; }
	@cat $(MUTANT_PROOF_BUILD)/$*.txt

# row 39: the pair register is written in every cycle, and its stages carry a valid bit
mutant-proof-39: $(MUTANT_PROOF_BUILD)/lane.f
	$(MUTANT_PROOF) --name mutant_39 $(MUTANT_LANE) --settle 4 \
	  --a "pair_epoch0_q  <= 1'b0;" --b "pair_epoch0_q  <= 1'b1;" \
	  $(MUTANT_PROOF_BUILD)/39 > $(MUTANT_PROOF_BUILD)/39.txt 2>&1 \
	  || { cat $(MUTANT_PROOF_BUILD)/39.txt; exit 1; }
	@cat $(MUTANT_PROOF_BUILD)/39.txt

# the control inverts the pair's epoch flag
mutant-proof-39_seen: $(MUTANT_PROOF_BUILD)/lane.f
	$(MUTANT_PROOF) --name mutant_39_seen $(MUTANT_LANE) --settle 4 --expect-seen \
	  --a "pair_epoch0_q  <= epoch0_q;" --b "pair_epoch0_q  <= ~epoch0_q;" \
	  $(MUTANT_PROOF_BUILD)/39_seen > $(MUTANT_PROOF_BUILD)/39_seen.txt 2>&1 \
	  || { cat $(MUTANT_PROOF_BUILD)/39_seen.txt; exit 1; }
	@cat $(MUTANT_PROOF_BUILD)/39_seen.txt
