kg_meas_epoch.v
kg_meas_pps_regs.v
kg_meas_pps_sched.v
kg_meas_pps_queue.v
kg_meas_top.v
