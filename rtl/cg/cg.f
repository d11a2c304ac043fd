kg_cg_lfsr.v
