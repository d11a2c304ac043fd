[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80
bmc: mode bmc
bmc: depth 40
timeout 1200

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc bitwuzla

[script]
read_slang -DFORMAL -U SYNTHESIS -I include --top kg_acq_queue_prove kg_lib_ram_1r1w.v kg_acq_queue.v kg_acq_queue_ref.v kg_acq_queue_prove.sv
prep -top kg_acq_queue_prove
flatten

[files]
include/kg_defs.vh @ROOT@/rtl/include/kg_defs.vh
@ROOT@/rtl/lib/kg_lib_ram_1r1w.v
@ROOT@/rtl/acq/kg_acq_queue.v
@ROOT@/dv/formal/kg_acq_queue_ref.v
@ROOT@/dv/formal/kg_acq_queue_prove.sv
