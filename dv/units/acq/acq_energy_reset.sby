[tasks]
prove
no_protocol

[options]
mode prove
no_protocol: expect fail

[engines]
abc pdr

[script]
prove: read_slang --top kg_acq_dwell_energy_prove kg_acq_dwell.v acq_energy_reset_prove.sv
no_protocol: read_slang -DNO_PROTOCOL --top kg_acq_dwell_energy_prove kg_acq_dwell.v acq_energy_reset_prove.sv
prep -top kg_acq_dwell_energy_prove
flatten

[files]
rtl/acq/kg_acq_dwell.v
dv/units/acq/acq_energy_reset_prove.sv
