kg_rs_sine_rom.v
kg_rs_mixer.v
kg_rs_prefilter.v
kg_rs_farrow_mul.v
kg_rs_farrow_poly.v
kg_rs_farrow.v
kg_rs_pack.v
kg_rs_snap.v
kg_rs_ctrl.v
kg_rs_regs.v
kg_rs_top.v
