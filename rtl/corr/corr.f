+incdir+.
kg_corr_ring.v
kg_corr_ring_arb.v
kg_corr_add32.v
kg_corr_lane_gen.v
kg_corr_sincos.v
kg_corr_lane_acc.v
kg_corr_lane.v
kg_corr_sched.v
kg_corr_mbox.v
kg_corr_latch.v
kg_corr_dumpq.v
kg_corr_regs.v
kg_corr_top.v
