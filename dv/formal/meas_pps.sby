[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 60
timeout 1500

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -U SYNTHESIS -I include --top kg_meas_pps_prove kg_meas_pps_sched.v kg_meas_pps_queue.v kg_meas_pps_prove.sv
prep -top kg_meas_pps_prove
flatten

[files]
include/kg_defs.vh @ROOT@/rtl/include/kg_defs.vh
@ROOT@/rtl/meas/kg_meas_pps_sched.v
@ROOT@/rtl/meas/kg_meas_pps_queue.v
@ROOT@/dv/formal/kg_meas_pps_prove.sv
