`verilator_config

// resampler: the floor shifts after each multiply and rounding add drop the low bits on purpose
lint_off -rule UNUSEDSIGNAL -file "*rs/kg_rs_mixer.v" -match "*'sum_*_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rs/kg_rs_farrow_poly.v" -match "*'h?_s?'*"
lint_off -rule UNUSEDSIGNAL -file "*rs/kg_rs_farrow_poly.v" -match "*'level_s8'*"
// resampler: the sign bit of the widened sum is dropped because v0 is bounded to 18 bits
lint_off -rule UNUSEDSIGNAL -file "*rs/kg_rs_farrow_poly.v" -match "*'v0_wide_s6'*"
// code generator: reserved descriptor bits are stored for the host but never used by the generator
lint_off -rule UNUSEDSIGNAL -file "*cg/kg_cg_acq_gen.v" -match "*'desc_rd_data'*"
// code generator: phase fraction bits below 2^-14 chip never change a chip index or half-chip bit
lint_off -rule UNUSEDSIGNAL -file "*cg/kg_cg_acq_gen.v" -match "*'phase_q'*"
// code generator: the word count takes the period less one in units of 32 chips
lint_off -rule UNUSEDSIGNAL -file "*cg/kg_cg_acq_gen.v" -match "*'period_less_one'*"
// tracking: the state-word and schedule layout is shared by every stage, and each stage uses its own fields
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'TRK_*"
// tracking: floor shifts after multiplies, normalizations and sums drop the low bits on purpose
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'sum_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'diff_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'amp_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'err_?_c'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'newton_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'seed_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'corr_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'pli_step'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_lock.v" -match "*'log_ratio_f'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_lock.v" -match "*'db_prod_f'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_log2.v" -match "*'aligned'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_reacq.v" -match "*'low_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_reacq.v" -match "*'doppler_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_top.v" -match "*'vec_?'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_loop.v" -match "*'m?_mean'*"
// tracking: only the upper word of the aiding sum is the aiding
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_loop.v" -match "*'aid_sum'*"
// tracking: the means are bounded (m2 below 2^16, m4 below 2^32) by the window length and the 16-bit amplitude
// tracking: only some fields of the dump word, the configuration record and the job registers are used here
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_intake.v" -match "*'dump_word0'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_loop.v" -match "*'cfg_e'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_reacq.v" -match "*'cfg_data'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_reacq.v" -match "*'job_word?'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'band_b'*"
// tracking: small counters and shifts that are bounded below their declared width
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_intake.v" -match "*'mod5'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_intake.v" -match "*'block_shift'*"
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_loop.v" -match "*'root_digit'*"
// tracking: the two-quadrant fold does not depend on bit 31 of the angle
lint_off -rule UNUSEDSIGNAL -file "*trk/kg_trk_disc.v" -match "*'angle'*"
// acquisition: the controller counts the code beats of a transform itself and needs no
// transform marker from the generator
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/kg_acq_top.v" -match "*gen_last*"
// correlator: channel numbers are six bits at every port, the small build holds 16 channels,
// and a number above NCH is refused before it indexes channel state
lint_off -rule WIDTHTRUNC -file "*corr/kg_corr_*.v" -match "*requires * bit index, not 6 bits*"
lint_off -rule UNUSEDSIGNAL -file "*corr/kg_corr_*.v" -match "*chan'?5:4?"
// correlator: the accumulators wrap, so the carry out of their adders is not used
lint_off -rule UNUSEDSIGNAL -file "*corr/kg_corr_lane_acc.v" -match "*'sum_?'*"
// correlator: the carrier high word and the latch's copies of it wrap, and the code mixed rate
// sum stays below 2^32, so the carry out of their adders is not used
lint_off -rule UNUSEDSIGNAL -file "*corr/kg_corr_lane_nco.v" -match "*'*_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*corr/kg_corr_lane_latch.v" -match "*'lat_hi*_sum'*"
// correlator: the context and command layouts are shared by several modules, each using its own fields
lint_off -rule UNUSEDPARAM -file "*corr/kg_corr_*.vh" -match "*"
// reset synchronizers and the engine reset: the last stage drives asynchronous resets while
// the earlier stages shift on the clock, and the check takes the whole stage vector as one signal
lint_off -rule SYNCASYNCNET -file "*lib/kg_lib_sync_reset.v" -match "*sync_q*"
lint_off -rule SYNCASYNCNET -file "*host/kg_host_soft_rst.v" -match "*eng_rst_q*"
// shared definitions: every module includes the whole file and uses only its own part
lint_off -rule UNUSEDPARAM -file "*include/kg_defs.vh" -match "*"
// top level: the host interface decodes the window bits itself, the units get the offset
lint_off -rule UNUSEDSIGNAL -file "*rtl/kg_top.v" -match "*'rb_addr'[15:12]*"
// top level: every consumer follows the timeline generation; the break pulse is kept at the front-end boundary
lint_off -rule UNUSEDSIGNAL -file "*rtl/kg_top.v" -match "*'timeline_break'*"
// canceller: the magnitude logarithm keeps only the four bits below the leading one
lint_off -rule UNUSEDSIGNAL -file "*ic/kg_ic_notch.v" -match "*'wide'*"
// tracking: the unit reads its band count from the build header and leaves the other sizes
lint_off -rule UNUSEDPARAM -file "*include/*/kg_build.vh" -match "*"
