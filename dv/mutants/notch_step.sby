[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I include -I large --top kg_ic_notch @NOTCH_FILES@
prep -top kg_ic_notch
flatten

[files]
include/kg_defs.vh @ROOT@/rtl/include/kg_defs.vh
large/kg_build.vh @ROOT@/rtl/include/large/kg_build.vh
notch_step_prove.vh @ROOT@/dv/mutants/notch_step_prove.vh
@NOTCH_PATHS@
