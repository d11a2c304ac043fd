kg_lib_ram_1r1w.v
kg_lib_ram_sp.v
kg_lib_sync_bit.v
kg_lib_sync_reset.v
kg_lib_sync_handshake.v
kg_lib_cdc_fifo.v
kg_lib_cordic.v
