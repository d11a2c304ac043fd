kg_fe_port.v
kg_fe_reader.v
kg_fe_proc.v
kg_fe_hist.v
kg_fe_agc.v
kg_fe_regs.v
kg_fe_pps.v
kg_fe_band.v
