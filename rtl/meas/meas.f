kg_meas_epoch.v
kg_meas_top.v
