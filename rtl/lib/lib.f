kg_lib_ram_1r1w.v
kg_lib_ram_sp.v
kg_lib_sync_bit.v
kg_lib_sync_reset.v
