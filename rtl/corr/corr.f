+incdir+.
kg_corr_ring.v
kg_corr_ring_arb.v
kg_corr_rings.v
kg_corr_add32.v
kg_corr_lane_carry.v
kg_corr_lane_chip.v
kg_corr_lane_gen.v
kg_corr_sincos.v
kg_corr_lane_acc.v
kg_corr_lane_latch.v
kg_corr_lane_fetch.v
kg_corr_lane_nco.v
kg_corr_lane.v
kg_corr_first.v
kg_corr_sched_pick.v
kg_corr_sched_svc.v
kg_corr_sched_status.v
kg_corr_sched.v
kg_corr_jump.v
kg_corr_prep.v
kg_corr_mbox.v
kg_corr_latch.v
kg_corr_dumpq.v
kg_corr_regs.v
kg_corr_top.v
