[tasks]
prep
one_band
one_lane
two_bands
lane_abort
band_reset
hand_back
cover

[options]
prep: mode prove
prep: depth 3
one_band: mode bmc
one_band: depth 20
one_lane: mode bmc
one_lane: depth 24
two_bands: mode bmc
two_bands: depth 16
lane_abort: mode bmc
lane_abort: depth 16
band_reset: mode bmc
band_reset: depth 16
hand_back: mode bmc
hand_back: depth 24
cover: mode cover
cover: depth 16
timeout 600

[engines]
prep: smtbmc bitwuzla
one_band: smtbmc --keep-going bitwuzla
one_lane: smtbmc --keep-going bitwuzla
two_bands: smtbmc --keep-going bitwuzla
lane_abort: smtbmc --keep-going bitwuzla
band_reset: smtbmc --keep-going bitwuzla
hand_back: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla

[script]
prep: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G BREAK_RACES=1 -G INDUCTION=1
one_band: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G NB=1
one_lane: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G NB=1 -G NCH=2 -G NLANE=1
two_bands: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G ABORT_RACE=0
lane_abort: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv
band_reset: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G BREAK_RACES=1
hand_back: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G NB=1 -G NCH=2 -G NLANE=1 -G INDUCTION=1
cover: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove @RTL@ kg_corr_jump_env.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv
prep -top kg_corr_sched_prove
flatten

[files]
include/kg_defs.vh @ROOT@/rtl/include/kg_defs.vh
corr/kg_corr_ctx.vh @ROOT@/rtl/corr/kg_corr_ctx.vh
corr/kg_corr_cmd.vh @ROOT@/rtl/corr/kg_corr_cmd.vh
@RTL_FILES@
@ROOT@/dv/formal/kg_corr_jump_env.v
@ROOT@/dv/formal/kg_corr_sched_env.v
@ROOT@/dv/formal/kg_corr_sched_ref.v
@ROOT@/dv/formal/kg_corr_sched_prove.sv

