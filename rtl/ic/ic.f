kg_ic_sum.v
kg_ic_cordic.v
kg_ic_products.v
kg_ic_notch.v
kg_ic_floor.v
kg_ic_freq.v
kg_ic_requant.v
kg_ic_regs.v
kg_ic_band.v
