=========
Test plan
=========

Every feature of the interface specification and of its unit sections is checked by a unit
testbench in ``dv/units/<unit>`` or by a top-level test of ``dv/top``, and every case that a
test must reach has a cover point that shows it happened. A feature is closed when its test
passes, its cover point is hit in that test, and the lines and branches of its RTL are
covered. The requirements set the coverage target at 90% of the RTL's lines and of its
branches, measured by ``make coverage`` (``dv/coverage/README.rst``), with every exclusion
given a reason in ``dv/coverage/exclusions.tsv``.

Tests are named by their make targets. A unit target such as ``test-fe-overflow`` runs one
case of the unit's testbench. Top-level targets are ``top-<test>-<simulator>-<build>-<seed>``
(``signal`` or ``noise`` in place of the seed for ``top-target1``) and are written below as
``top-<test>``. A test or cover point given as "none yet" does not exist.

Cover points come in two kinds. A name in capitals is a register counter or status field of
the unit, which exists in the RTL; the test must read it at the end of its run and require a
non-zero value. A name in lower case is a ``cover property`` or a covergroup bin to be placed
in a bound cover file ``dv/checkers/kg_<unit>_cover.sv``. The cover points written so far
are those of the three tables below, on the ports of ``kg_top`` and the boundary ports of the
host interface, on the corner cases of the requirements inside the units, and on the
correlation-shape monitor. Every other
lower-case name in the unit tables is still to be written, and no test reads the counters
for this purpose yet. Rows R1 to R24 of the design review are listed
below with the unit that holds their fix. Rows R25 to R30 and S1 to S5 give their tests in
doc/design_review.rst.

Cover properties
================

The cover properties are compiled into both builds of the top level, and the unit
testbenches of the acquisition controller, the host interface, the correlator, the canceller
and the shape monitor compile the cover file of their own unit. The Verilator runs of
``make test`` therefore count every property wherever it is hit, and ``make coverage`` and
``make coverage-report`` report each one as hit or missed. A missed cover property fails
both. Their counts are summed over both builds and every testbench.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - cover property
     - file
     - case
   * - top_read_after_reset
     - ``kg_top_cover.sv``
     - a register access in the first cycle after the core reset, which is the second
       clock edge that samples ``rst_n`` high, because an AXI master raises a valid only
       after an edge at which it sees the reset released
   * - top_core_reset_in_traffic
     - ``kg_top_cover.sv``
     - the core reset alone (front-end resets high) while a DMA burst is open
   * - top_soft_reset_in_traffic
     - ``kg_top_cover.sv``
     - a CTRL.SOFT_RST write answered OKAY while a DMA burst is open
   * - top_fe_reset_in_traffic_l1, top_fe_reset_in_traffic_l5
     - ``kg_top_cover.sv``
     - a band reset alone, asserted while its port takes samples
   * - top_access_after_fe_reset_l1, top_access_after_fe_reset_l5
     - ``kg_top_cover.sv``
     - a register access valid at the first core clock edge that samples the band's
       ``fe_rst_n`` high
   * - top_job_push_refused
     - ``kg_top_cover.sv``
     - a JOB_PUSH answered SLVERR (a full queue, or a soft reset under way)
   * - top_result_ring_slverr, top_result_ring_decerr, top_dump_ring_slverr,
       top_dump_ring_decerr, top_meas_ring_slverr, top_meas_ring_decerr
     - ``kg_top_cover.sv``
     - an error response of each kind on a record write of each ring
   * - top_load_error
     - ``kg_top_cover.sv``
     - an error response on a snapshot load beat
   * - top_irq_raised, top_epoch_pulse, top_time_mark_epoch
     - ``kg_top_cover.sv``
     - the interrupt rising, a periodic epoch, an epoch within 64 cycles of a time mark
   * - host_access_after_soft_reset
     - ``kg_host_cover.sv``
     - a register access in the first cycle after the engine reset of a soft reset
   * - host_result_stall
     - ``kg_host_cover.sv``
     - a result held for 64 cycles by the DMA engine, as a full result ring holds it
   * - acq_status_done, acq_status_reject_reuse, acq_status_abort_band, acq_status_flushed,
       acq_status_load_error, acq_status_bad_job, acq_status_abort_no_samples,
       acq_status_abort_soft_reset
     - ``kg_host_cover.sv``
     - a result of each status taken by the host interface
   * - acq_detected, acq_flip_in_chirp_window, acq_peak_at_wrap
     - ``kg_host_cover.sv``
     - a detection, a detection with the data-bit flip flag, a detection whose code phase
       lies within one sample of the transform's wrap
   * - host_load_done, host_load_error
     - ``kg_host_cover.sv``
     - a snapshot load that ends with ``ld_done`` and one that ends with ``ld_err``

The host unit testbench hits every property of ``kg_host_cover.sv`` (``test-host``). Its
result records carry random status, detection and flip fields, and ``test-host-rings`` adds
detections at the code phase wrap of both transform sizes (phases 0, 1, 4,095 and 16,383).
These hits show that the host interface takes such records. The searches that make them are
those of the acquisition tests, and only ``top-acq_wrap`` searches a peak within one sample
of the wrap (``test-acq`` searches one at phase 4,094). The properties of
``kg_top_cover.sv`` are on the ports of ``kg_top`` and can be hit only by top-level tests.

Corner cases
------------

The corner cases of the requirements are shown by the properties below. Each file is bound
into its unit, except ``kg_fe_cover.sv``, which is bound into ``kg_top`` because it needs the
tracking state of the tracking unit, so its two points can be hit only by a top-level test
in Verilator. The points of the other files are also hit by the unit tests of the last
column. Some corner cases are shown by
properties of the table above: each reset alone in mid-traffic and an access in the first
cycle after it (``top_core_reset_in_traffic``, ``top_soft_reset_in_traffic``,
``top_fe_reset_in_traffic_l1`` and ``_l5``, ``top_read_after_reset``,
``host_access_after_soft_reset``, ``top_access_after_fe_reset_l1`` and ``_l5``), SLVERR and
DECERR on each ring, a data-bit flip in the chirp window (``acq_flip_in_chirp_window``) and
a peak at the circular wrap of the code period (``acq_peak_at_wrap``). A push refused during
a soft reset also hits ``top_job_push_refused``, so the full queue has a point of its own.

The search has no flip detector of its own, so a flip inside a coherent millisecond of the
search is seen only where the chirp stage flags it at a boundary whose two milliseconds the
search summed. The second job of ``top-acq_flip_chirp`` searches all sixteen milliseconds for
this reason. A peak in an outermost bin counts only when it is detected, because a noise
peak can land there in any job.

.. list-table::
   :header-rows: 1
   :widths: 28 16 36 20

   * - cover property
     - file
     - case
     - test
   * - acq_peak_in_first_bin
     - ``kg_acq_cover.sv``
     - a detected peak in bin 0 of a search of two or more bins
     - ``top-acq_window_edge``, ``test-acq`` (tone_satellite)
   * - acq_peak_in_last_bin
     - ``kg_acq_cover.sv``
     - a detected peak in bin M-1
     - ``top-acq_window_edge``, ``test-acq`` (search_edge)
   * - acq_flip_in_search_ms
     - ``kg_acq_cover.sv``
     - a detection whose chirp stage flagged a flip at a boundary F with both milliseconds
       beside it searched (window offset + F at most K-1)
     - ``top-acq_flip_chirp``, ``test-acq`` (chirp_flip_all)
   * - acq_detected_raised_bin
     - ``kg_acq_cover.sv``
     - a detection in a search of two or more bins whose peak's bin sum is not the smallest
     - ``top-target1_strong``, ``test-acq``
   * - acq_push_refused_full
     - ``kg_acq_cover.sv``
     - a host push refused because the queue is full (event QUEUE_FULL)
     - ``top-rings``, ``test-acq``
   * - ic_notch_engaged_then_released
     - ``kg_ic_cover.sv``
     - a RELEASE event of a band after an ENGAGE event of the same band
     - ``top-notch_sweep``, ``test-ic-tones``, ``test-ic-sweep`` and four other cases of
       ``test-ic``
   * - fe_gap_while_tracking
     - ``kg_fe_cover.sv``
     - a GAP event (FIFO overflow) while a channel is tracking
     - ``top-sample_overflow``
   * - fe_sat_burst_while_tracking
     - ``kg_fe_cover.sv``
     - eight saturated samples in a row on a band while a channel is tracking
     - ``top-records``
   * - corr_epoch_at_block_start
     - ``kg_corr_cover.sv``
     - an epoch on sample 0 of a block of a band that delivers samples
     - ``top-records``, ``test-corr-epoch-large``
   * - corr_epoch_at_block_end
     - ``kg_corr_cover.sv``
     - an epoch on sample 2,047 of a block of a band that delivers samples
     - ``top-track_word11``, ``test-corr-epoch-large``
   * - corr_epoch_in_context_switch
     - ``kg_corr_cover.sv``
     - an epoch that reaches the correlator while a lane is between the samples of two
       services (lane states DESC, PREP, SYNC, DRAIN and SAVE)
     - ``top-track_word11``, ``test-corr-switch-large``, ``test-corr-switch-small``
   * - host_result_ring_full
     - ``kg_host_cover.sv``
     - a result held while every entry of the result ring is unread
     - ``top-rings``, ``test-host-rings``
   * - host_dump_ring_full_drop, host_meas_ring_full_drop
     - ``kg_host_cover.sv``
     - a dump or measurement record dropped while every entry of its ring is unread
     - ``top-host_live``, ``test-host-rings``

Each test of the table was run in Verilator with seed 1 (``make
top-<test>-verilator-large-1``, and ``top-records`` and ``top-track_word11`` also on the
small build), and every point of the table was hit. The periodic epochs of these tests fall
on or beside a block boundary, where by reasoning they reach the correlator within the
16-cycle hold, before any lane takes the block. The time marks that ``top-track_word11``
raises once a register read has seen channel 0 leave its lane did not hit
``corr_epoch_in_context_switch`` either, so the test also sweeps ten time marks over the
first 72 cycles after a block boundary. The point was hit four times on the large build and
once on the small build, counted over the lanes.

Five properties of the first table that show these corner cases were not hit in the runs of
the tests that exercise them. ``top_read_after_reset`` was missed by ``top-regs``,
``top-resets``, ``top-host_reset_accept`` and ``top-host_corerst``. By reading the
testbench, its register driver raises a waiting request after the first clock edge with
``rst_n`` high, one cycle after the cycle the property asks for. AXI lets a master raise a
valid only at a clock edge after the reset is high, so only a master that breaks that rule
can hit the property as written. It should ask for the access one cycle later. ``top_access_after_fe_reset_l1`` and
``_l5`` were missed by ``top-resets`` and ``top-sample_fe_reset``, and no test times an
access to a band's release. ``top_dump_ring_decerr`` and ``top_meas_ring_slverr`` have no
top-level test, because ``top-host_live`` answers SLVERR on the dump ring and DECERR on the
measurement ring only, and ``top-rings`` and ``top-host_results`` give their errors on the
result ring.

Shape monitor
-------------

The monitor's cover properties are in ``kg_trk_cover.sv``, which is bound into
``kg_trk_top``. The unit testbench ``tb_trk_mon`` compiles the file (``dv/units/trk/mon.mk``),
so the Verilator runs of ``test-trk-mon`` and ``test-trk-mon-timing`` under ``make test``
count the properties, and ``make coverage`` reports them. ``test-trk-mon`` holds the
directed run and the first batch of detection trials. ``test-trk-mon-timing`` changes
MON_SHIFT and MON_NOISE0 around a window's last dump. The only top-level test that turns
the monitor on with a channel tracking is ``track-mon-top``, which is not part of ``make
test``. The rows S1 to S5 are those of the design review, listed with the directed cases in
``dv/README.rst`` (Shape monitor).

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - cover property
     - case
     - test that drives it
   * - trk_mon_window_end
     - a window ends, and its sums go to the queue or are dropped
     - ``test-trk-mon``, ``test-trk-mon-timing``, ``track-mon-top``
   * - trk_mon_entry_waits
     - an entry waits at the head of the queue while another is in service
     - ``test-trk-mon`` (S4, and every round in which several channels end a window)
   * - trk_mon_entry_queued
     - an entry is written to the queue RAM behind another that waits
     - ``test-trk-mon`` (S4, and every round in which several channels end a window)
   * - trk_mon_stale_drop
     - an outcome discarded because its channel was stopped, restarted or given new
       spacings while its entry waited or was served
     - ``test-trk-mon`` (S4 and the notice-timing cases)
   * - trk_mon_overrun
     - a window dropped because the channel's entry still waits
     - ``test-trk-mon`` (overrun case)
   * - trk_mon_weak_window
     - a window whose prompt sum after the noise correction is zero or below
     - ``test-trk-mon`` (the weak-window case of the directed run)
   * - trk_mon_base_valid_set
     - BASE_VALID set by an outcome
     - ``test-trk-mon``, ``test-trk-mon-timing``, ``track-mon-top``
   * - trk_mon_distort_set
     - DISTORT set by an outcome
     - ``test-trk-mon`` (directed run and detection trials), ``track-mon-top``
   * - trk_mon_w1c_meets_set
     - a W1C of the channel's DISTORT bit in the cycle an outcome sets it
     - ``test-trk-mon`` (W1C case)
   * - trk_mon_recfg_skip
     - a dump whose monitor update lowers the skip count that a reconfigure set. The
       property is hit after any reconfigure, with or without new spacings, because the
       cover file sees neither the notice's spacings nor the channel of the dump.
     - ``test-trk-mon`` (the reconfigures of channels 5 and 6, S5, and the notice-timing
       cases with the same spacings)

Top level
=========

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - register reset values of the host window and every unit window
     - ``top-regs``
     - top_read_after_reset
   * - SLVERR on unaligned, undefined and partial accesses
     - ``top-regs``
     - top_slverr_kind (unaligned, window, offset, strobe)
   * - front-end and canceller windows of a band the build lacks: SLVERR at the time of an
       undefined offset, no time-out, no change
     - ``top-regs_absent``
     - none yet
   * - a read and a write accepted in the same cycle, write first
     - ``top-regs``
     - top_read_meets_write
   * - 64-bit values read low word first
     - ``top-regs``
     - top_high_word_latched
   * - each front-end reset alone in mid-traffic: timeline, sample count, BREAK, gain held
     - ``top-resets``
     - top_fe_reset_in_traffic_l1, top_fe_reset_in_traffic_l5
   * - a front-end reset of one to four sample clocks with a start, a reconfigure and a stop
       pending on the band: MISSED, CNT_MISSED, MISSED_CMD
     - ``top-resets_missed``
     - CNT_MISSED
   * - core reset with records in flight, memory reset alongside (R1)
     - ``top-resets``
     - top_core_reset_in_traffic
   * - soft reset while records are written
     - ``top-resets``
     - top_soft_reset_in_traffic
   * - result ring full, wrap, disable, RESTART at the same index (R4)
     - ``top-rings``
     - top_ring_full, top_ring_wrap, STATUS.STOPPED
   * - SLVERR and DECERR on record writes
     - ``top-rings``
     - top_result_ring_slverr, top_result_ring_decerr and the same of the dump and
       measurement rings
   * - full job queue, flush, one result per job
     - ``top-rings``
     - top_job_push_refused, acquisition STATUS.FULL, top_flush_nonempty
   * - dump and measurement records of a tracked channel on live L1 samples
     - ``top-records``, ``top-records_l5``
     - top_dump_record, top_meas_record
   * - dump and measurement rings full, drops, errors and restart
     - ``top-host_live``
     - host DROPS of rings 1 and 2
   * - a load job end to end, result word by word against the model
     - ``top-job``
     - acq_status_done
   * - capture on a band held in reset, reuse rejections (R7, R20)
     - ``top-corners``
     - acq_status_reject_reuse, acq_status_abort_band
   * - random initial state, reset values and one record
     - ``top-random_init``
     - top_random_start
   * - target 1 on a generated 40 dB-Hz snapshot
     - ``top-target1``, ``target1``
     - acq_detected, top_noise_trial
   * - band ports at a clock above 40.92 MHz with bursts
     - ``top-sample_overflow``
     - fe_port_burst
   * - interrupts: sticky bits, enable, clear meeting an event
     - ``top-host_irq``
     - top_irq_raised
   * - target 2 through the top level
     - ``target2``
     - acq_flip_in_chirp_window
   * - target 1 through the sample path: model front end, canceller and resampler on band
       samples, snapshot searched by the RTL
     - ``target1-path``, ``target1-path-full``
     - acq_detected, top_noise_trial
   * - target 1 through the whole top, model and RTL agreeing on one trial
     - ``top-target1_path_top``
     - acq_detected
   * - the target 1 satellite's post-correlation loss after each stage of the sample path
     - ``acq-path-loss``
     - none, a measurement outside make test
   * - target 4: model front end, canceller and resampler, snapshot searched by the RTL
     - ``target4``, ``target4-full``
     - acq_detected
   * - target 4 through the whole top, model and RTL agreeing on one trial
     - ``top-target4_top``, ``target4-top20``, ``target4-top-full``
     - acq_detected
   * - the main path: a capture job with the dwell and a handoff, the channel it starts, its
       dumps and measurement records, then a reuse job whose handoff is refused after a band
       reset
     - ``top-mainpath`` (``make mainpath``)
     - acq_detected
   * - the short main path for the netlist: a capture job of three bins about the truth
       through its handoff to the channel's dumps and six measurement records
     - ``top-mainpath_short`` (``make mainpath-short``, ``make gate-mainpath-short`` on the
       netlist)
     - acq_detected
   * - core reset after two of four W beats and in a load, requests waiting through the
       release (R1)
     - ``top-host_corerst``, ``top-host_reset_accept``
     - top_core_reset_in_traffic, top_read_after_reset
   * - soft reset: drain, unit windows refused while the units are held, one result per
       accepted job in every phase of a job (R23)
     - ``top-host_softrst``, ``top-host_softrst_jobs``
     - top_soft_reset_in_traffic, host_access_after_soft_reset, acq_status_abort_soft_reset
   * - one result per job through a four-entry result ring under random latency, reordered
       IDs and error responses (R4)
     - ``top-host_results``
     - top_result_ring_slverr, top_result_ring_decerr
   * - core and front-end resets released in either order
     - ``top-power_order``
     - none yet
   * - sample path: pulse blanking, a front-end reset with the port busy, a load and its reuse,
       a capture's flags, origin and clip count (R9, R18)
     - ``top-sample_pulse``, ``top-sample_fe_reset``, ``top-sample_load``,
       ``top-sample_capture``
     - top_fe_reset_in_traffic_l1
   * - AGC loop closed through the gain port from gains 24, 36 and 48 (R10)
     - ``top-sample_agc24``, ``top-sample_agc36``, ``top-sample_agc48``
     - none yet
   * - canceller on the band port: quiet band, blanking burst, late tone, sweep, two equal
       tones 1 MHz and 200 kHz apart (R5, R6, R21)
     - ``top-notch_quiet``, ``top-notch_blank``, ``top-notch_late``, ``top-notch_sweep``,
       ``top-notch_tones_1m``, ``top-notch_tones_200k`` (``make notch``)
     - none yet
   * - acquisition corners: fine Doppler far from the bin centre, Doppler beyond the outermost
       bin, a flip in the chirp window and in the coarse search, a peak at the code wrap, a tone
       in the satellite's own bin, a satellite at 55 dB-Hz (R15, R22)
     - ``top-acq_chirp_span``, ``top-acq_window_edge``, ``top-acq_flip_chirp``,
       ``top-acq_flip_coarse``, ``top-acq_wrap``, ``top-acq_raised_bin``,
       ``top-target1_strong``
     - acq_flip_in_chirp_window, acq_peak_at_wrap, acq_detected
   * - a live capture trial of target 2
     - ``top-acq_live`` (``make acq-live``)
     - acq_detected
   * - every channel started for one block, epochs around a stop and a start, record word 11
       and epochs during a context switch, starts inside an overlay (R3)
     - ``top-track_starts``, ``top-track_epochs``, ``top-track_word11``,
       ``top-track_overlay`` (``make track``)
     - top_epoch_pulse, top_time_mark_epoch
   * - a handoff into a restarted channel, and a host command, a handoff and an update meeting
       on one channel (R2, R8)
     - ``top-track_restart``, ``top-track_mailbox`` (``make track-handoff``)
     - none yet
   * - a capture, and closed-loop tracking with and without notches, word by word against the
       models
     - ``top-model_capture``, ``top-model_track``, ``top-model_notch`` (``make model-top``,
       ``make model-top-all``)
     - none yet
   * - target 3 end to end over 200 ms
     - ``track-target3``, ``track-target3-model`` (its band file through the model alone)
     - none yet
   * - one channel at each of -5,000, 0 and +5,000 Hz at 35 and 45 dB-Hz: code phase, code and
       carrier rates, C/N0 and lock flags against the truth, every dump and record against the
       model, over 200 ms and over 40 ms
     - ``track-doppler``, ``track-doppler-short``, ``track-doppler-model`` and
       ``track-doppler-cn0-study`` (the model alone)
     - none yet

Host interface and DMA
======================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - host window reset values, writable and read-only registers, refused writes
     - ``test-host-regs``, ``test-host-large``
     - host_write_refused
   * - undefined offsets, windows and alignment answered without a register bus request
     - ``test-host-regs``
     - host_local_slverr
   * - register bus time-out, RB_TIMEOUTS held at its largest value
     - ``test-host-regs``
     - RB_TIMEOUTS
   * - a late acknowledge answers nothing
     - ``test-host-regs``
     - host_late_ack
   * - address and data in either order, read meeting a write
     - ``test-host-regs``
     - host_aw_before_w, host_w_before_aw, host_read_meets_write
   * - rings: exact outcomes, disabled ring, full result ring stalls the source
     - ``test-host-rings``
     - host_result_stall
   * - wraps, drops and host index updates under random latency and backpressure
     - ``test-host-rings``, ``test-host-random``
     - host_ring_wrap, DROPS
   * - RD_INDEX write meeting a record post
     - none yet
     - host_rd_index_meets_post
   * - error responses on every ring at once
     - ``test-host-errors``
     - host_ring_error (per ring)
   * - core reset in a write burst, in a load, with both directions busy (R1)
     - ``test-host-reset``
     - host_reset_burst_open, host_reset_load_open
   * - soft reset drains the DMA engine, 16-cycle unit reset, requests answered meanwhile
     - ``test-host-softrst``
     - host_soft_reset_drain
   * - soft reset abort step with the result ring full, stopped and disabled (R23)
     - ``test-host-abort``
     - acq_status_abort_soft_reset
   * - interrupt status, enables, clear meeting an event
     - ``test-host-irq``
     - host_irq_clear_meets_event
   * - snapshot load, request during a load, request in the cycle a load ends
     - ``test-host-load``
     - host_load_back_to_back, LOAD_ERR interrupt bit
   * - random start state
     - ``test-host-random``
     - host_random_start

Front-end interface
===================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - sample crossing and processing pipeline, output against the model
     - ``test-fe-pipeline``
     - fe_sample_out
   * - FIFO full, drops, gap markers with their counts
     - ``test-fe-overflow``
     - DROPS, GAPS, fe_marker_with_valid
   * - overlong gap breaks the timeline
     - ``test-fe-overlong``
     - fe_overlong_marker, TIMELINE
   * - front-end reset: FIFO emptied, timeline generation, sample count restarts
     - ``test-fe-fe_reset``
     - fe_band_reset_break
   * - front-end reset of 500 ps, between two core clock edges, breaks the core's timeline
       with the FE side's
     - ``test-fe-fe_reset_short``
     - fe_band_reset_break
   * - core reset: samples dropped, gain word held
     - ``test-fe-core_reset``
     - fe_core_reset_gain_held
   * - random initial state
     - ``test-fe-random_init``
     - fe_random_start
   * - AGC loop at low, nominal and high input level (R10)
     - ``test-fe-agc_low``, ``test-fe-agc_mid``, ``test-fe-agc_high``
     - fe_agc_step_up, fe_agc_step_down, fe_agc_clamp
   * - gain word handshake between unrelated clocks
     - ``test-fe-sync_handshake``
     - sync_handshake_update
   * - saturation flag and SATS (R18)
     - ``test-fe-agc_low``, ``test-fe-agc_mid``, ``test-fe-agc_high``
     - SATS
   * - pulse blanking with hold-off
     - ``test-fe-pipeline``, ``top-sample_pulse``
     - BLANKS, fe_blank_holdoff
   * - DC removal with every shift K, K above 20
     - none yet
     - fe_dc_shift (covergroup of K)
   * - histogram window, START while BUSY
     - ``test-fe-pipeline`` (one window; START while BUSY none yet)
     - HIST_STATUS.DONE, fe_hist_restart
   * - register write meeting a hardware update
     - none yet
     - fe_write_meets_update
   * - dominant CW tone held below full scale (R11)
     - ``test-fe-agc_tone``, ``test-fe-agc_tone40`` (``make test-fe-agc-long``, outside
       ``make test``)
     - none yet
   * - overload and a tone arriving over regulated noise, the fast attack
     - ``test-fe-agc_overload``, ``test-fe-agc_tone_arrival``
     - none yet

Interference canceller
======================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - requantizer codes and scale loop against the model
     - ``test-ic-requant``
     - ic_code_clamped
   * - FREEZE, gap and blank samples hold the scale
     - ``test-ic-requant``
     - ic_scale_held
   * - random initial state
     - ``test-ic-random_init``
     - ic_random_start
   * - notch controls (ENABLE, FREEZE, BYPASS, POLE, STEP) and a band reset in mid-adaptation
     - ``test-ic-controls``
     - none yet
   * - notches, shadow LMS, settle flags, held samples, two tones, sweep, weak signals and a
       late tone (R5, R6, R21)
     - ``test-ic-tones``, ``test-ic-two_tones``, ``test-ic-equal_tones``, ``test-ic-sweep``,
       ``test-ic-weak``, ``test-ic-late_tone``, ``test-ic-held``
     - none yet

Resampler and capture
=====================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - capture at both rates, mixer, prefilter, interpolator and requantizer bit-exact
     - ``test-rs``
     - CAP_DONE_COUNT, rs_rate (covergroup)
   * - snapshot origin, with a carry into the high word (R9)
     - ``test-rs``
     - rs_origin_carry
   * - millisecond flags and CLIP_COUNT
     - ``test-rs``
     - CLIP_COUNT
   * - random initial state
     - ``test-rs`` (second run)
     - rs_random_start
   * - aborts: band reset, generation change, time-out, no such band, superseded (R20)
     - ``test-rs``, ``top-corners``
     - STATUS.ABORT_CAUSE (covergroup of 1 to 5)
   * - load, load error, requests that meet
     - ``test-rs``, ``top-job``, ``test-host-load``
     - LOAD_DONE_COUNT, LOAD_ERR_COUNT, rs_request_meets
   * - snapshot read in a cycle the buffer is written
     - none yet
     - rs_read_meets_write

Code generator
==============

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - LFSR pair codes (C/A, L5), generic taps and short cycles
     - ``test-cg``
     - cg_desc_kind (covergroup of kind and short cycle)
   * - Gold invariant of the generated C/A chips
     - ``test-cg``
     - none needed, checked by the script
   * - acquisition generator at both rates, start phases, beats under ``gen_ready``
     - ``test-cg``
     - cg_gen_rate, cg_gen_stall
   * - a ``gen_start`` while a stream runs
     - ``test-cg``
     - cg_gen_restart
   * - code memory codes (kind 1), overlay, BOC(1,1)
     - ``test-cg``
     - cg_desc_kind, cg_overlay, cg_boc
   * - code memory arbiter under lane load, single lane
     - ``test-cg``
     - cg_arb_all_requesting
   * - descriptor write meeting a lane read, code memory write meeting a read
     - none yet
     - cg_write_meets_read
   * - random initial state
     - ``test-cg`` (random run)
     - cg_random_start

FFT engine
==========

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - both directions, every size, schedules, bit-exact against the fixed-point model
     - ``test-fft-large``, ``test-fft-small``
     - fft_size_direction (covergroup cross)
   * - SQNR against double precision
     - ``test-fft-large``, ``test-fft-small``
     - none needed, checked by the script
   * - gaps in the input, back to back transforms, flush
     - ``test-fft-large``, ``test-fft-small``
     - fft_input_gap, fft_back_to_back, fft_flush
   * - overflow saturation and its flag
     - none yet
     - fft_overflow
   * - reset with a transform in flight from a random start state
     - ``test-fft-large``, ``test-fft-small`` (reset scenario)
     - fft_reset_in_flight
   * - complex multiplier proof
     - none yet
     - none

Acquisition controller
======================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - reset values and refused accesses
     - ``test-acq``
     - acq_write_refused
   * - full queue, SLVERR push, flush (marked jobs, FLUSHING)
     - ``test-acq``
     - STATUS.FULL, acq_flush_nonempty
   * - job checks, invalid job results
     - ``test-acq``
     - acq_invalid_reason (covergroup)
   * - band reset in mid-capture, capture abort results (R14, R20)
     - ``test-acq``
     - acq_status_aborted
   * - reuse mismatches, load error, invalid load (R7)
     - ``test-acq``
     - acq_status (covergroup of 1 to 6)
   * - search of a loaded snapshot, result against the model
     - ``test-acq``
     - acq_status_done
   * - 16,384-point job, refused by the small build
     - ``test-acq``
     - acq_rate_16384
   * - capture and handoff command fields
     - ``test-acq``
     - acq_handoff_status (covergroup of 0 to 5)
   * - reacquisition jobs with the generation check (R17)
     - ``test-acq``
     - acq_reacq_generation_refused
   * - host and tracking pushes in one cycle
     - ``test-acq``
     - acq_push_meets_reacq
   * - reset in mid-job, access in the first cycle after release
     - ``test-acq``
     - acq_reset_in_job
   * - verification dwell, confirm and reject, reuse of search data
     - ``test-acq``, ``test-acq-target1``
     - acq_dwell_confirmed, acq_dwell_reused
   * - target 1 trials (detection, code phase, cycle budget)
     - ``test-acq-target1``, ``target1``
     - acq_detected
   * - stall on a full result ring
     - ``top-rings``
     - acq_result_stall
   * - chirp stage, fine Doppler, bit-flip flag (R13, R15, R24)
     - ``test-acq-chirp``, ``test-acq`` (chirp_dwell, chirp_nodwell, chirp_flip),
       ``test-acq-target1``, ``target2``, ``top-acq_flip_chirp``, ``top-acq_chirp_span``
     - acq_flip_in_chirp_window
   * - per-bin CFAR floor and the refusal of a bin raised by interference, strong satellites
       that raise their own bin (R22)
     - ``test-acq`` (tone_raised, tone_kept, tone_satellite), ``test-acq-levels``,
       ``top-acq_raised_bin``, ``top-target1_strong``, ``make acq-tone-search``
     - acq_detected_raised_bin
   * - soft reset abort in every phase of a job (R23)
     - ``test-acq`` (softrst cases), ``top-host_softrst_jobs``
     - acq_status_abort_soft_reset
   * - dwell, chirp window and second peak exclusion from the job's descriptor period while
       CODE_PERIOD(b) holds another period, on bands 0 and 1
     - ``test-acq`` (period_dwell, period_chirp, period_band1)
     - none yet

Correlator engine
=================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - correlation, NCOs and dumps against the model
     - ``test-corr-basic-*``
     - corr_dump
   * - every channel with random starts, stops, restarts and reconfigurations
     - ``test-corr-stress-*``
     - corr_command_kind (covergroup)
   * - epoch latch at block and pair boundaries, in the epoch hold, too late (R3)
     - ``test-corr-epoch-*``
     - corr_latch_status (covergroup of the five statuses)
   * - handoff, host command and update on one channel in one block (R2)
     - ``test-corr-meet-large``
     - corr_handoff_meets_host
   * - commands for blocks already past, band reset with a start, a reconfigure and a stop
       pending, CHAN_STATUS.MISSED of each (R19)
     - ``test-corr-missed-*``
     - CNT_MISSED, corr_missed_after_reset
   * - a CHAN_STATUS clear of DEADLINE, of every sticky bit or of MISSED, swept from six
       cycles before to ten after a missed handoff on the same channel
     - ``test-corr-clear-*``
     - none yet
   * - a CHAN_STATUS clear of the event's bits, of every sticky bit or of every other bit,
       swept over 17 cycles around a missed handoff, a late NCO update, a block granted past
       its deadline and a band reset of a running channel, with reads around each event. A
       clear of none, one or both of two set bits swept over a start of the channel. Clears
       read back by the next request, and the counters and events of every trial
     - ``test-corr-sticky-*``
     - none yet
   * - a band reset swept over the cycles in which a lane applies a start: the start is
       cleared as missed or applied and then stopped, never both
     - ``test-corr-resetstart-*``
     - none yet
   * - the epoch hold after one block completes and after two, three and four complete at
       once over lost samples, each owed by a channel: the first sample pair of every
       service that begins after the completion, and an epoch raised from 0 to 16 cycles
       after it, latched as the model by every channel that owes its block
     - ``test-corr-hold-*``
     - none yet
   * - which channels an epoch reports when it arrives too late, finds its band idle or in
       reset, or loses its band while its block is awaited: channels whose start waits for
       the epoch's block or a later one, running channels, channels whose stop waits, a
       channel stopped just before, and the other band's channels
     - ``test-corr-latchscope-*``
     - none yet
   * - a band that stops delivering during a collection (R16)
     - ``test-corr-dead-large``
     - corr_band_dead
   * - core reset in mid-traffic
     - ``test-corr-reset-large``
     - corr_reset_in_service
   * - results independent of lane and load, switch time
     - ``test-corr-solo-*``, ``test-corr-loaded-*``
     - corr_all_lanes_busy
   * - deadline misses served without samples
     - ``test-corr-overload-*``
     - CNT_DEADLINE, corr_block_without_samples
   * - reconfigure around the grant cycle
     - ``test-corr-race-*``
     - corr_command_at_grant
   * - late NCO update (bit 29)
     - checked where it occurs in ``test-corr-*``, no case is known to force it
     - CNT_LATE
   * - stale-generation update dropped (R8)
     - ``test-corr-meet-large``
     - corr_update_stale
   * - dump queue overrun
     - ``test-corr-overrun-*``
     - CNT_OVERRUN
   * - invalid descriptor period stops the channel
     - ``test-corr-period-*``, ``test-corr-periodcg-large``
     - corr_bad_period_stop
   * - epochs ignored for a band whose collection is still open
     - ``test-corr-epochign-*``
     - CNT_EPOCH_IGN
   * - a band restart and lost samples carry the gap flag into the dumps
     - ``test-corr-gap-*``
     - none yet
   * - band resets with and after the engine reset, BAND_BROKEN events
     - ``test-corr-startrst-*``, ``test-corr-startrst-large-random``
     - none yet
   * - every channel started for one block with prepared start states, starts inside an
       overlay, starts of running channels around the grant cycle
     - ``test-corr-starts-*``, ``test-corr-overlay-*``, ``test-corr-restart-*``
     - none yet
   * - the code generator on the lane ports
     - ``test-corr-stresscg-large``, ``test-corr-basiccg-small``, ``test-corr-periodcg-large``
     - none yet
   * - random initial state
     - ``test-corr-stress-large-random``, ``test-corr-basic-small-random``
     - corr_random_start

Tracking unit
=============

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - register reset values and refused writes
     - ``test-trk``
     - trk_write_refused
   * - closed loop on model dumps, every update bit-exact
     - ``test-trk``
     - trk_update
   * - target 3 jitter at 35, 40 and 45 dB-Hz
     - ``test-trk``, ``test-trk-jitter`` (20 seeds), ``test-trk-jitter-all`` (100 seeds,
       outside ``make test``)
     - trk_pll_mode
   * - the same testbench in Verilator from a random start, figures equal to the simulator's
     - ``test-trk-verilator``
     - none needed, checked by the make target
   * - pull-in from a 250 Hz error with a four-quadrant FLL
     - ``test-trk``
     - trk_fll_to_pll
   * - slip flag set by a stop, cleared by SLIP_CLEAR
     - ``test-trk``
     - trk_slip_clear
   * - start resets the state, stale dumps are discarded (R8)
     - ``test-trk``
     - STALE
   * - loss of lock, stop through the update slot, reacquisition job
     - ``test-trk``
     - LOSSES, trk_reacq_taken
   * - restart while the reacquisition job waits (R17)
     - ``test-trk``
     - trk_reacq_cancelled
   * - reset in mid-traffic, access right after release
     - ``test-trk`` (random run)
     - trk_reset_in_pipeline
   * - start and stop of one channel in the same cycle
     - none yet
     - trk_start_meets_stop
   * - C/N0 windows with Pc < Pn, with z <= 0, below 0 and with Pc > Pn at an offset of
       10 dB-Hz, CODE_LOCK and loss of lock at thresholds below the offset
     - ``test-trk``, ``dv-model``
     - none yet

Measurement unit
================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - periodic epochs, records with latch statuses 0, 1 and 3
     - ``test-meas-periodic``, ``test-meas-small``
     - the test's counts of each status
   * - refused periodic and time-mark epochs
     - ``test-meas-refused``
     - REFUSED
   * - time-mark epochs, a mark after a periodic epoch
     - ``test-meas-timemark``
     - TM_COUNT
   * - dead band, latch status 4 (R16)
     - ``test-meas-dead_band``
     - the test's count of status 4
   * - band reset, latch status 2
     - ``test-meas-band_reset``
     - the test's count of status 2
   * - collection time-out
     - ``test-meas-timeout``
     - TIMEOUTS
   * - core reset in a collection
     - ``test-meas-core_reset``
     - meas_reset_in_collection
   * - random initial state
     - ``test-meas-random_init``
     - meas_random_start
   * - measurement ring full, records dropped
     - ``top-host_live``
     - host DROPS of ring 2

Time transfer
-------------

The time transfer is checked by ``tb_pps`` (``dv/units/meas``), which drives band 0's
front-end interface (``kg_fe_band``) and the measurement unit together, at band 0's port,
the register bus and the time queue's ``time_ready``, and compares every time record, every
register answer, ``pps_irq`` and every hand-over with the reference model
(``dv/model/kg_model_pps.cpp``). Beside the model it keeps its own account of the FE side
from the specification: the index of every accepted sample, the level that ``pps_out`` must
have after each ``fe_clk[0]`` edge, and the timestamp of every time mark. The same testbench
built with ``PPS_SCHED`` replaces band 0's front end by a stream whose count jumps between
the points where the schedule acts, and answers for the FE side itself. Those runs reach
thousands of pulses in a few hundred thousand cycles, while a pulse at the smallest period
takes about 100,000 core cycles sample by sample, so ``make test`` runs 60 pulses with their
edges and ``test-meas-pps-pulses-1000`` runs 1,000 outside it. ``test-meas-pps`` runs the
other targets of the table and the model's own directed cases (``test-meas-pps-model``).

The 2 s runs at the smallest period, at 1 s (40,920,000 samples) and at the largest period
(2^26 - 1), each with a random fraction, run at schedule level. This is exact because the
schedule's arithmetic depends only on the sample indices at which it evaluates, not on the
samples between them. Every record is written to a log and checked by
``dv/units/meas/pps_rational.py``, which forms START + k PERIOD with Python's fractions.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - pulses at random periods (8,192 to 11,192 samples) with fractions, random steps of
       up to a period either way, period and width writes aimed at the freeze, widths next to
       the period, refused values; every edge at the ``fe_clk[0]`` edge that accepts the
       pulse's index and every fall W samples later, every record bit-exact
     - ``test-meas-pps-pulses`` (60 pulses), ``test-meas-pps-pulses-1000`` (outside
       ``make test``), ``test-meas-pps-sched`` (1,000 pulses at schedule level, with breaks
       and late reports)
     - PULSES, MISSES, the run's counts of writes answered in the freeze cycle and in
       cycles d+1 to d+8, meas_pps_write_at_sample
   * - 2 s at three periods against exact rational arithmetic
     - ``test-meas-pps-rational``
     - the script's count of pulses per period
   * - pulses across the 48-bit wrap with no miss, an arm far in the past (one miss, a
       disarm, TIME_ERR)
     - ``test-meas-pps-wrap``, arms in the past in ``test-meas-pps-pulses``
     - TIME_ERR, MISSES
   * - pulse epochs at the pulse's index, measurement records with word 3 bit 17
     - ``test-meas-pps-pulses``, ``test-meas-pps-sched``, ``top-pps``
     - EPOCH_COUNT
   * - time marks with the front end delivering every cycle, at random and in bursts at
       eight times the clock, each timestamp at the specified index, overruns at the FE side
     - ``test-meas-pps-marks``, ``test-meas-pps-sparse``, ``test-meas-pps-burst``
     - MARKS, OVERRUNS, meas_pps_mark, meas_pps_fe_overrun
   * - the time queue held full: a freeze that finds no entry (disarm, TIME_ERR), marks that
       find none
     - ``test-meas-pps-queue``
     - OVERRUNS, meas_pps_record_held
   * - band 0's reset and the core reset alone, with a hand-over in flight, in mid-pulse and
       with a report in flight, an access in the first cycle after release; a timeline break
       between a freeze and its edge; a pulse reported late after a lag of a block
     - ``test-meas-pps-resets``
     - meas_pps_break_in_hand, meas_pps_report_late
   * - pulses, edges and records through the DMA engine, a time mark in the block of a pulse
       epoch, pulse epochs with their measurement records, a host that stops reading a ring
       of eight entries, and an error response on one entry with the restart
     - ``top-pps`` (small build in the simulator; ``top-pps-verilator-large-1`` outside
       ``make test``)
     - meas_pps_hand, meas_pps_report_fired, meas_pps_irq
   * - the hand-over holds its pulse, one hand-over per flight, a flight ends only with its
       record, the queue never overflows and time_valid follows the records made
     - ``formal-meas-pps`` (bounded, and its cover task)
     - the proof's own cover task

The cover properties of the table are in ``kg_meas_pps_cover.sv``, bound into
``kg_meas_top`` on its ports only. ``tb_pps`` compiles the file, so its Verilator runs under
``make test`` count them. The bounded proof puts the schedule and the time queue under an
environment that keeps band 0's count consecutive while a pulse is in flight and lets it jump
otherwise, which stands for a long run of samples between pulses. Its depth of 40 cycles
holds about two flights. It is not proved by induction, and the crossings of ``kg_fe_pps``
are outside it, so the FE side's half of the hand-over and of the report is checked in
simulation only. The 48-bit wrap, the 2 s runs and the 1,000 pulses of ``test-meas-pps-sched``
do not exercise the FE side. Rows P1 to P5 of the design review are checked as follows: P1
by ``test-meas-pps-queue`` and ``top-pps``, P2 by the steps and widths of
``test-meas-pps-pulses`` and ``test-meas-pps-sched``, P3 by ``test-meas-pps-resets`` and the
breaks of ``test-meas-pps-sched``, P4 by ``top-pps``, whose time mark falls in the block of a
pulse epoch after CTRL.PERIODIC was refused in pulse-epoch mode, and P5 by
``test-meas-pps-wrap``.

Shared blocks and proofs
========================

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - CORDIC bit-exact against its fixed-point model and within the error bounds, reset from
       a random state
     - ``test-cordic``
     - none needed, checked by the script
   * - reset values that no port shows, by equivalence of the two versions of the line with a
       control that must be seen
     - ``test-fe-equiv-*``, ``test-ic-equiv-full_word``, ``test-corr-equiv``,
       ``test-acq-energy-proof`` (``test-fe-equiv-clocks`` with free clocks, outside ``make
       test``)
     - none needed, proof
   * - job queue and scheduler rules, the scheduler's round-robin order included, bounded and
       by induction, and the planted faults they must catch
     - ``make formal``, ``make formal-planted``
     - the proofs' own cover tasks
   * - correlator cases built in Verilator, checked as in the simulator
     - ``test-corr-verilator`` (outside ``make test``)
     - none needed, checked by the script
