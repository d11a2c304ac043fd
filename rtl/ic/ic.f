kg_ic_notch_stage.v
kg_ic_requant.v
kg_ic_regs.v
kg_ic_band.v
