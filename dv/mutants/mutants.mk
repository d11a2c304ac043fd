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

MUTANT_PROOF_NAMES := 33 33_seen 39 39_seen 41 41_seen 44 44_seen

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

# rows 41 and 44: the two versions of the line in a miter of sequential equivalence, with the
# RAM wrappers read as flops
MUTANT_EQUIV = $(PYTHON) dv/units/fe/reset_equiv.py --yosys $(YOSYS) --abc $(YOSYS_ABC) --one-clock \
  --flop-rams --incdir rtl/include --incdir rtl/include/large --incdir rtl/trk --reset rst_n
MUTANT_FRAME_FILES := rtl/lib/kg_lib_ram_1r1w.v rtl/trk/kg_trk_mon.v

# row 41: upd_chan is read only in the cycle after ph 15 and chan_f holds through a frame, so
# loading it in the other cycles of the frame leaves the same value there. The monitor runs at
# four channels inside kg_trk_mon_frame.v, which drives ph and chan_f as the tracking top
# does. The control lets chan_f change in any cycle (HELD = 0), and must see the change.
mutant-proof-41 mutant-proof-41_seen: mutant-proof-%:
	@mkdir -p $(MUTANT_PROOF_BUILD)/$*
	sed -e 's/parameter integer HELD = 1;/parameter integer HELD = $(if $(findstring seen,$*),0,1);/' \
	  dv/mutants/kg_trk_mon_frame.v > $(MUTANT_PROOF_BUILD)/$*/kg_trk_mon_frame.v
	@printf '%s\n' $(abspath $(MUTANT_FRAME_FILES)) $(abspath $(MUTANT_PROOF_BUILD))/$*/kg_trk_mon_frame.v \
	  > $(MUTANT_PROOF_BUILD)/$*/files.f
	$(MUTANT_EQUIV) --name mutant_$* --top kg_trk_mon_frame --flist $(MUTANT_PROOF_BUILD)/$*/files.f \
	  --file $(abspath rtl/trk/kg_trk_mon.v) --after "upd_slot <= (ph == TRK_PH_LAST) && wb_ok;" \
	  --a "if (ph == TRK_PH_LAST) begin" --b "if (ph != TRK_PH_LAST) begin" $(if $(findstring seen,$*),--expect-seen) \
	  $(MUTANT_PROOF_BUILD)/$*/proof > $(MUTANT_PROOF_BUILD)/$*.txt 2>&1 \
	  || { cat $(MUTANT_PROOF_BUILD)/$*.txt; exit 1; }
	@cat $(MUTANT_PROOF_BUILD)/$*.txt

# row 44: serve_chan is written at every take, which starts the service, and is read only while
# the service runs (serve_busy). A copy of the base stage at four channels, through a wrapper that
# only sets NCH, with the reset value of serve_chan unknown, must keep every output and every
# other register known, and serve_chan known while serve_busy is set. The control sets the flag
# of the channel in serve_chan outside an outcome too, and must fail, which a bounded check of
# four steps shows.
MUTANT_SERVE = --top kg_trk_mon_base_seen --flop-rams --incdir rtl/trk \
  --file $(abspath rtl/trk/kg_trk_mon_base.v) --a "serve_chan    <= {KG_CH_W{1'b0}};" \
  --b "serve_chan    <= {KG_CH_W{1'b1}};" --unknown "serve_chan    <= {KG_CH_W{1'bx}};" \
  --target u_dut.serve_chan --read-while u_dut.serve_busy

mutant-proof-44 mutant-proof-44_seen: mutant-proof-%:
	@mkdir -p $(MUTANT_PROOF_BUILD)/$*
	$(PYTHON) dv/units/corr/corr_equiv_wrap.py --file rtl/trk/kg_trk_mon_base.v --module kg_trk_mon_base \
	  --port stale_event --valid "1'b1" --param NCH=4 --source rtl/lib/kg_lib_ram_1r1w.v \
	  --source rtl/trk/kg_trk_mon_div.v $(MUTANT_PROOF_BUILD)/$*
	$(MUTANT_PROOF) --name mutant_$* $(MUTANT_SERVE) --flist $(MUTANT_PROOF_BUILD)/$*/files.f \
	  $(if $(findstring seen,$*),--depth 4 --expect-seen \
	  --edit "if (outcome_ok && (serve_chan == c[KG_CH_W-1:0])) begin" "if (serve_chan == c[KG_CH_W-1:0]) begin", \
	  --depth 2) \
	  $(MUTANT_PROOF_BUILD)/$*/proof > $(MUTANT_PROOF_BUILD)/$*.txt 2>&1 \
	  || { cat $(MUTANT_PROOF_BUILD)/$*.txt; exit 1; }
	@cat $(MUTANT_PROOF_BUILD)/$*.txt
