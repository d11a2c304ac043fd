kg_acq_sincos.v
kg_acq_bank.v
kg_acq_mul.v
kg_acq_div.v
kg_acq_regs.v
kg_acq_queue.v
kg_acq_wipe.v
kg_acq_spec_mul.v
kg_acq_feed.v
kg_acq_sum4.v
kg_acq_pass.v
kg_acq_peak.v
kg_acq_accum.v
kg_acq_dwell.v
kg_acq_chirp_front.v
kg_acq_chirp_flip.v
kg_acq_chirp_cordic.v
kg_acq_chirp_mul.v
kg_acq_chirp_peak.v
kg_acq_chirp.v
kg_acq_check.v
kg_acq_arith.v
kg_acq_handoff.v
kg_acq_result.v
kg_acq_seq.v
kg_acq_ctrl.v
kg_acq_top.v
