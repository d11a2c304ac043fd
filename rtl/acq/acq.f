kg_acq_sincos.v
kg_acq_bank.v
kg_acq_mul.v
kg_acq_div.v
kg_acq_regs.v
kg_acq_queue.v
kg_acq_wipe.v
kg_acq_feed.v
kg_acq_pass.v
kg_acq_accum.v
kg_acq_dwell.v
kg_acq_ctrl.v
kg_acq_top.v
