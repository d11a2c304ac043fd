[tasks]
one_band
two_bands
lane_abort
band_reset
cover

[options]
one_band: mode bmc
one_band: depth 20
two_bands: mode bmc
two_bands: depth 20
lane_abort: mode bmc
lane_abort: depth 20
band_reset: mode bmc
band_reset: depth 20
cover: mode cover
cover: depth 24

[engines]
cover: smtbmc bitwuzla
~cover: smtbmc --keep-going bitwuzla

[script]
one_band: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove kg_lib_ram_1r1w.v kg_corr_sched_pick.v kg_corr_sched.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G NB=1
two_bands: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove kg_lib_ram_1r1w.v kg_corr_sched_pick.v kg_corr_sched.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G ABORT_RACE=0
lane_abort: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove kg_lib_ram_1r1w.v kg_corr_sched_pick.v kg_corr_sched.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv
cover: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove kg_lib_ram_1r1w.v kg_corr_sched_pick.v kg_corr_sched.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv
band_reset: read_slang -DFORMAL -U SYNTHESIS -I include -I corr --top kg_corr_sched_prove kg_lib_ram_1r1w.v kg_corr_sched_pick.v kg_corr_sched.v kg_corr_sched_env.v kg_corr_sched_ref.v kg_corr_sched_prove.sv -G BREAK_RACES=1
prep -top kg_corr_sched_prove
flatten

[files]
include/kg_defs.vh rtl/include/kg_defs.vh
corr/kg_corr_ctx.vh rtl/corr/kg_corr_ctx.vh
corr/kg_corr_cmd.vh rtl/corr/kg_corr_cmd.vh
rtl/lib/kg_lib_ram_1r1w.v
rtl/corr/kg_corr_sched_pick.v
rtl/corr/kg_corr_sched.v
dv/formal/kg_corr_sched_env.v
dv/formal/kg_corr_sched_ref.v
dv/formal/kg_corr_sched_prove.sv
