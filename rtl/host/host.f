kg_host_axil.v
kg_host_regs.v
kg_host_rec_fifo.v
kg_host_dma_wr.v
kg_host_load.v
kg_host_soft_rst.v
kg_host_top.v
