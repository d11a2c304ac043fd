+incdir+.
kg_trk_add64.v
kg_trk_log2.v
kg_trk_regs.v
kg_trk_disc.v
kg_trk_loop.v
kg_trk_lock.v
kg_trk_reacq.v
kg_trk_intake.v
kg_trk_chan.v
kg_trk_mon_div.v
kg_trk_mon.v
kg_trk_mon_queue.v
kg_trk_mon_base.v
kg_trk_top.v
