# one-line RTL mutants; a unit joins MUTANT_UNITS in the landing where its own tests pass
MUTANT_UNITS ?= host fft rs cg trk fe ic acq meas corr
MUTANT_TIMEOUT ?= 900
empty :=
space := $(empty) $(empty)
YOSYS ?= yosys
YOSYS_ABC ?= yosys-abc

# a row listed in equivalent.tsv runs the make targets of its proof in its copy, not its test
mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: no unit listed"; exit 1; }
	$(PYTHON) dv/mutants/mutate.py run $(MUTANT_UNITS) --build $(abspath $(BUILD))/mutants \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --waivers dv/mutants/waivers.tsv --equivalent dv/mutants/equivalent.tsv

# proofs of the survivors listed in equivalent.tsv that no unit test target runs: a changed
# reset value is overwritten within a bound of cycles after the reset, before it is read, and
# each proof has a control whose change must be seen
MUTANT_PROOF = $(PYTHON) dv/mutants/reset_proof.py --yosys $(YOSYS) --abc $(YOSYS_ABC) \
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

# row 33: the normalized step is written with g_valid and read only in the stage that d_valid
# enables (the two lines under if (d_valid) of kg_ic_notch.v); an induction on a copy of the
# notch with the check included shows that d_valid follows a write after every reset. The
# control sets d_valid without g_valid and must fail.
MUTANT_IC_FILES := $(addprefix rtl/ic/,$(shell sed -e 's/\/\/.*//' rtl/ic/ic.f))
SBY ?= sby

define mutant_step_proof
	@rm -rf $(MUTANT_PROOF_BUILD)/$(1) && mkdir -p $(MUTANT_PROOF_BUILD)/$(1)
	@sed -e '/^endmodule/i `include "notch_step_prove.vh"' $(2) rtl/ic/kg_ic_notch.v \
	  > $(MUTANT_PROOF_BUILD)/$(1)/kg_ic_notch.v
	@sed -e 's#@NOTCH_FILES@#$(notdir $(MUTANT_IC_FILES))#' \
	  -e 's#@NOTCH_PATHS@#$(subst $(space),,$(foreach file,$(abspath $(filter-out \
	  rtl/ic/kg_ic_notch.v,$(MUTANT_IC_FILES)) $(MUTANT_PROOF_BUILD)/$(1)/kg_ic_notch.v),$(file)\n))#' \
	  -e 's#@ROOT@#$(abspath .)#g' dv/mutants/notch_step.sby > $(MUTANT_PROOF_BUILD)/$(1)/notch_step.sby
	@$(SBY) -f -d $(MUTANT_PROOF_BUILD)/$(1)/proof $(MUTANT_PROOF_BUILD)/$(1)/notch_step.sby \
	  > $(MUTANT_PROOF_BUILD)/$(1).log 2>&1; \
	status=$$(grep -o "DONE ([A-Z]*" $(MUTANT_PROOF_BUILD)/$(1).log | tail -1 | cut -c7-); \
	if [ "$$status" = "$(3)" ]; then \
	  echo "mutant_$(1): induction $$status as required, depth 4"; echo "mutant_$(1): 1 passed, 0 failed"; \
	else \
	  echo "mutant_$(1): induction $${status:-no result}, $(3) required (see $(MUTANT_PROOF_BUILD)/$(1).log)"; \
	  echo "mutant_$(1): 0 passed, 1 failed"; exit 1; \
	fi
endef

mutant-proof-33:
	$(call mutant_step_proof,33,,PASS)

mutant-proof-33_seen:
	$(call mutant_step_proof,33_seen,-e 's/d_valid <= g_valid \& ~clear;/d_valid <= ~clear;/',FAIL)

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
