kg_cg_lfsr.v
kg_cg_desc_table.v
kg_cg_mem_arb.v
kg_cg_fill.v
kg_cg_stream.v
kg_cg_acq_gen.v
kg_cg_top.v
