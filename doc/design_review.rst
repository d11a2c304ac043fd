=============
Design review
=============

Each row gives a case that the architecture must survive (operations meeting on the same
state, full queues, errors and resets in mid-operation, and the budgets), its severity, the
fix in the design and the test that covers it. A row whose test does not exist yet says so.
Rows S1 to S5 are the cases of the correlation-shape monitor, and their fixes are rules of
the interface's section "Correlation-shape monitor", cited by subsection. Rows P1 to P5 are
the cases of the time transfer, whose fixes are rules of the measurement unit's section "Time
transfer". Rows C1 to C10 are the faults that a review of release 1.0 and of its test flow
found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A core reset alone while an AXI read is accepted but unanswered, or after two of the
       four W beats of a burst, hangs the bus or lets the next burst complete the old one.
     - high
     - The core reset is the ARESETn of both AXI interfaces. A soft reset drains the DMA
       engine (accepted bursts finish, every response is awaited) before the engines reset.
     - test-host (reset: core reset in mid-burst and mid-read with the memory model reset, access in the first cycle after release; softrst: soft reset in mid-burst); top-level resets, host_corerst (after two of four W beats and in mid-load), host_softrst and host_reset_accept tests
   * - R2
     - Host reconfigure, tracking update and tracking stop land in one mailbox entry, so a
       stop is overwritten and a later handoff starts a channel that still runs.
     - high
     - Two mailbox slots with one writer each. The command slot has a pending bit and
       refuses a command while busy. A lane clears only the sequence it consumed.
     - test-corr (meet-large: host command, handoff and tracking update on one channel in one block; race: commands around the grant cycle; restart-large and restart-small); top-level track_mailbox test (make track-handoff)
   * - R3
     - An epoch collection waits for a channel that stopped at the epoch's block or started
       one block later, and never closes. A time mark during a collection overwrites latches.
     - high
     - The owed set is fixed when the epoch's block completes, and every owed service
       reports a latch or a not-latched status. One epoch is collected at a time, later ones
       are refused and counted, and the period is at least four blocks.
     - test-meas (refused, timemark, band_reset) and test-corr (epoch-large, epoch-small); top-level track_epochs test (a stop at the epoch's block, a start one block later, a time mark during a collection)
   * - R4
     - A result record gets SLVERR, the ring stops and the record is lost, so a job has no
       result.
     - high
     - The result record is kept, the index does not move, the acquisition controller
       stalls, and the record is written again at the same index after a restart.
     - test-host (errors: SLVERR and DECERR on each ring, restart, exactly one result per job); top-level rings and host_results tests
   * - R5
     - A blanking burst makes a settled notch see zeros, so it decays and the tone reaches
       the ring afterwards in blocks with clear flags.
     - medium-high
     - On flagged samples the notches hold coefficients, estimators and counts and pass the
       zero. Samples after an engage carry a settle flag.
     - test-ic (held: a 2,048-sample blanking burst against a settled notch); top-level notch_blank test
   * - R6
     - Both notches freeze on noise at start-up and a tone that appears later is never
       measured, so it never engages.
     - high
     - A shadow LMS per notch adapts while it is bypassed and its coefficient is loaded on
       engage.
     - test-ic (late_tone, sweep); top-level notch_late and notch_sweep tests (make notch)
   * - R7
     - A reacquisition capture of L5 between a capture job and its reuse jobs makes the
       reuse jobs search L5 data as L1 without an error.
     - medium
     - The snapshot keeps the filling job's tag, band, rate, timeline generation and a valid
       bit. A reuse job names its expected tag and is rejected on any mismatch.
       Reacquisition jobs always capture.
     - test-acq (reuse rejected on tag and on band) and test-rs (metadata and valid bit); top-level sample_load test
   * - R8
     - A channel that lost one satellite is handed another while the tracking unit still
       holds the old loop state, and the NCO is pulled far off.
     - medium
     - Every start increments the channel's generation, writes its configuration record and
       resets its tracking state. Stale dumps and updates are dropped.
     - test-trk (start resets the channel state, stale dumps discarded) and test-corr (generations on start and stop, restart-large); top-level track_restart test (make track-handoff)
   * - R9
     - Mapping snapshot samples to band samples without the prefilter delay puts a handoff's
       code phase 0.11 chip off.
     - low
     - The mapping subtracts the resampler's fixed group delay for each rate.
     - test-rs (rs_delay: a tone keeps its phase at the mapped band sample at both rates); top-level sample_capture and model_capture tests (origin and snapshot against the model)
   * - R10
     - Blanking every saturated code and leaving them out of the histogram makes the AGC
       raise the gain without limit, and every block is flagged.
     - high
     - The histogram counts raw codes, the AGC regulates an inner level, pulse blanking has
       its own threshold and saturation its own flag.
     - test-fe (agc_low, agc_mid, agc_high from three starting gains; saturation rate from the gain history; agc_overload); top-level sample_agc24, sample_agc36 and sample_agc48 tests
   * - R11
     - A CW tone 40 dB above the noise stops the noise dithering the 4-bit quantizer, a loss
       of 9 to 12 dB that no digital stage recovers.
     - high
     - No digital fix exists. The AGC holds a dominant tone just below full scale, target 4
       runs as specified and a miss is listed with its figure.
     - make target4 (20 trials, in make test) and make target4-full (100 trials); the miss is listed in the README
   * - R12
     - Twenty seeds of every statistical target plus 200 ms of end-to-end tracking is
       billions of cycles, and one channel's jitter estimate spreads by about 20%.
     - high
     - Seeds run in parallel, the end-to-end jitter run pools channels at each level, the
       simulator's rate is measured, and what does not fit has its own target.
     - make simrate; target runs in parallel (test-acq-target1, test-trk-jitter, target1, target4); the pooled 200 ms run is make track-target3, outside make test
   * - R13
     - Three engine passes at 60 dB each leave the chirp path near 55 dB, and zero-padded
       inputs lose more under a fixed scaling.
     - medium
     - 65 dB per pass and a per-transform stage-scaling schedule. The whole chirp path is
       checked against a chirp z-transform.
     - test-fft (65 dB per transform, zero-padded inputs); test-acq-chirp (three passes against SciPy's czt, random and zero-padded inputs)
   * - R14
     - A band reset after a job's capture still lets the job hand off with phases carried
       across the break.
     - medium
     - The handoff is refused when the band's timeline generation changed since the
       capture, and the result says so.
     - test-acq (handoff refused on a timeline change)
   * - R15
     - A data-bit flip inside the 10 ms chirp window moves the fine Doppler about 70 Hz with
       no flag.
     - medium
     - The chirp stage detects the flip and flags the result.
     - test-acq (chirp_flip) and test-acq-chirp (flip_10ms); top-level acq_flip_chirp test
   * - R16
     - With L5 held in reset or its clock stopped, the L5 block holding an epoch never
       completes, the collection never closes and every later L1 epoch is refused.
     - high
     - A band in reset, or silent for a programmed time, closes its part of the collection
       at once and reports its channels as not latched with a band-dead status.
     - test-corr (dead-large: a dead L5 band while L1 keeps latching) and test-meas (dead_band, timeout)
   * - R17
     - A reacquisition job queued for a channel that the host has since restarted on
       another satellite takes the channel over when it finally runs.
     - high
     - Stops increment the generation too. Reacquisition jobs carry the channel's
       generation and the handoff is refused when it no longer matches.
     - test-trk (reacquisition job keeps the old generation across a host restart) and test-acq (reacquisition jobs with a matching and a stale generation)
   * - R18
     - A saturated sample that is not blanked leaves its block's flag word clear, so the
       dump is used as clean.
     - high
     - Saturation is its own bit in the block flag word, the dump flags and the snapshot's
       per-millisecond flags.
     - test-fe (pipeline: saturation flag on every saturated code) and test-corr (basic: a saturation flag on one sample of a block reaches the dump flags, checked against the model)
   * - R19
     - A pending start command survives a band reset, or names a block already past, and
       either starts with a stale phase or keeps the slot busy for a long time.
     - medium
     - Each command keeps the band's timeline generation. A stale or past command is
       cleared without starting the channel and reported as missed.
     - test-corr (missed-large, missed-small: a command for a past block and a band reset with a start pending)
   * - R20
     - A capture started while its band is held in reset, or silent, waits for ever and
       blocks every later job.
     - high
     - A capture aborts with its one result whenever its band is in reset, including at the
       job's start, or delivers no sample within a programmed time.
     - test-rs (abort with the band in reset at the start, reset during a capture, silent band time-out) and test-acq (abort without samples)
   * - R21
     - Two CW tones of equal power, together 40 dB over the noise. A notch that removes one of
       them sees its output power fall by only 2 to 3 dB, because the other tone remains,
       so neither notch engages.
     - high
     - Notch 1 filters the shadow output of notch 0, so the cascade removes both tones while
       notch 0 is still released. Each notch engages on what its filter removes against the
       residual floor of the cascade.
     - test-ic (equal_tones: 1 MHz and 200 kHz apart, settle times, release when one tone
       vanishes); top-level notch_tones_1m and notch_tones_200k tests against the model
   * - R22
     - A CW tone 40 dB over the noise leaves converter products and residue lines that raise
       the correlation surface of a few bins. Their largest cells pass the CFAR test away
       from the satellite, and a wrong code phase is handed off.
     - high
     - Each bin's best cell is weighed against its own bin sum, so the CFAR threshold is the
       mean of the peak's bin (row R25). A bin whose sum exceeds the smallest bin sum so far
       by more than 2^7 times its best cell is left out, and the chosen bin is refused on the
       same test against the smallest sum of all.
     - test-acq (tone_raised, tone_kept, tone_satellite); top-level acq_raised_bin test;
       make acq-tone-search (100 target 4 snapshots from the models: none detected away from
       the satellite); make target4
   * - R23
     - A soft reset resets the acquisition controller, so queued jobs, the running job and an
       abandoned load end without a result.
     - high
     - The soft reset starts with an abort step. Every accepted job ends with one result of
       status 7 in queue order before the DMA engine drains, and the step waits while the
       result ring is stopped, disabled or full.
     - test-acq (a soft reset in each phase of a job), test-host (abort with the result ring
       full, stopped and disabled); top-level host_softrst and host_softrst_jobs tests
   * - R24
     - The chirp stage's data-bit flip test flags a flip on a window without one when the
       wipe-off delay is one sample off, and on noise, so the fine Doppler moves by tens of
       hertz.
     - medium
     - The flip decision compares each step with a threshold formed from the other steps of
       the window, with no divider. The steps are taken at code period boundaries (row R29).
     - test-acq-chirp (flips on every millisecond boundary, windows without a flip);
       make acq-flip-margin after make test-acq-target1-100 (no flag in 297 windows at the
       job's delay and one sample either side)
   * - R25
     - A satellite of about 54 to 56 dB-Hz raises its own bin sum by a quarter through its
       main lobe and code sidelobes, so the refusal against the quietest bin drops it as
       interference, and a satellite in a bin raised by a residual tone is dropped with no
       other bin searched.
     - high
     - The CFAR floor is set per bin. Each bin's best cell is compared with the held bin's by
       cross-multiplication with the bin sums, and the CFAR test and the noise floor word
       use the peak's own bin.
     - make test-acq-levels (50, 55 and 60 dB-Hz, detected at code phase 1,000); top-level
       target1_strong (55 dB-Hz) and acq_raised_bin; make test-acq-target1 and
       test-acq-target1-100
   * - R26
     - A dominant tone near full scale saturates the converter. Saturated samples passed the
       notches unfiltered like blanked ones, but a saturated sample holds the tone, so the
       tone leaks through on every one and a tone at full scale leaves no satellite signal.
     - high
     - An engaged notch subtracts its estimate from a saturated sample and holds its
       adaptation on it. The flag travels on to the requantizer and the snapshot.
     - test-ic (saturated: a settled notch on a tone at 1.05 and 1.2 times full scale, against
       the model); make acq-tone-loss (tone peaks from 0.9 to 2 times full scale, subtraction
       against erasure); make target4
   * - R27
     - Target 1 was judged on generator snapshots loaded by DMA. The product's own front end,
       canceller and resampler were assumed to lose about 0.5 dB, and a model study found only
       72 of 100 satellite peaks near the CFAR factor through them.
     - medium
     - No design defect was found. The path loses 0.61 dB (converter 0.15, prefilter 0.26,
       interpolator 0.08, requantizer 0.11), and the 72 of 100 came from that study's noise
       level, 32.7 dB below the level the AGC regulates. Target 1 is now also measured
       through the path.
     - make acq-path-loss; make target1-path (20 + 20, in make test), make target1-path-full
       (100 + 100, in make coverage) and target1_path_top through the whole top
   * - R28
     - Two channels at 35 dB-Hz read C/N0 of 30.0 and 31.0 dB-Hz and left CODE_LOCK clear.
       The moment estimator scaled the prompt magnitude only downward, so at the top level's
       dump amplitudes its second moment held single digits and the estimate fell on a
       lattice 2 to 3 dB apart.
     - medium
     - The window's moment reference follows the magnitude of its first dump, up as well as
       down, so the second moment keeps its resolution.
     - test-trk (three channels at -5,000, 0 and +5,000 Hz with small dumps, every window
       within 1 dB of the moments in double precision); make track-doppler-model and
       track-target3-model; make track-doppler-short (six channels at +-5 kHz and 0 Hz against
       the model)
   * - R29
     - The flip test summed whole milliseconds, so a flip inside a millisecond was split
       between two sums. At 40 dB-Hz 340 of 400 flips were found and 13 of 400 noise windows
       were flagged.
     - medium
     - The window is summed over segments split at the code periods of the found delay, so
       every flip falls between two sums, and a flagged flip is corrected from its boundary on.
     - make acq-flip-study (400 windows each, boundaries 1 to 10, random code phases);
       test-acq-chirp (a flip at every boundary, code phases at both ends); make
       acq-flip-margin
   * - R30
     - An index that can leave its array (the RAM wrappers' bank, lane and tile address
       selects, the code memory arbiter, the bit-edge histogram, the loop coefficients, the
       host's ring registers, the dwell's lag list, the chirp stage's flip sums and alternate
       samples, the correlator's channel, band and lane selects at 16 channels) reads x in simulation and any value in the netlist, so the
       equivalence proofs had to take an x as any value.
     - medium
     - Every such select covers every value of its index by construction, through padding,
       a select by comparison or no select at a single entry.
     - make test-ram-bound, make ram-map-check, test-cg, test-trk, test-corr (first and last
       channel); make equiv-unit-cg, equiv-unit-fft, equiv-unit-trk, equiv-unit-corr and
       equiv-unit-acq with the strict x rule
   * - S1
     - In PLL mode the monitor counts dumps before phase lock, so the windows that form a
       detection trial's baseline can be taken while the carrier loop still pulls in. A
       trial that does not log the phase-lock indicator cannot show how much of the
       baseline came from before the lock.
     - medium
     - Phase lock and the loop mode do not decide whether a dump counts (Counted dumps).
       Each tap enters as its power, which the carrier phase does not change, and a
       frequency error scales the five taps alike. The detection trials log the dumps
       counted while PHASE_LOCK read clear, and how many of them in PLL mode.
     - make test-trk-mon and test-trk-mon-100 (the S1 line of each batch of 20 trials: 26,662
       dumps counted while PHASE_LOCK read clear in the first batch, 12,702 of them in PLL
       mode, and every trial flagged before 0.5 chip)
   * - S2
     - The noise adds the same power to every tap, so a fade raises the noise share of each
       window and moves the metrics (RATIO and WRATIO toward 1). Fades of 3 dB lasting a
       few seconds would then be taken as deviations and flag clean channels.
     - high
     - Each ended window is corrected by MON_NOISE_b 2^W before its metrics are formed
       (Window ends and the queue). MON_NOISE_b is the band's noise power per tap and dump,
       never a channel's C/N0 estimate, so a clean channel's metrics depend on the spacings
       and the filtering alone and a fade does not move them (Setting the noise figure).
     - make trk-mon-false (20 trials of 20 s at 40 dB-Hz with two 3 dB fades of 2 to 4 s
       each, with the register settings of the detection trials); make trk-mon-study on
       the model alone
   * - S3
     - Blanking and gaps leave flags on the dumps of every channel of a band. If flagged
       dumps did not count, a channel under pulsed interference would seldom or never
       complete a window and its monitor would fall silent.
     - medium
     - Gap, saturation and blank flags do not stop a dump from counting, because they remove
       the same samples from every tap (Counted dumps). Only the settle flag, the
       deadline-miss bit, a code period count of 1 and the two dumps skipped after a
       reconfigure keep a dump out, and a deadline miss discards the window in progress.
     - make trk-mon-directed (S3: blank, gap and saturation flags in the windows of one
       channel, which ends the same windows as a plain channel, a settle dump and a
       deadline-miss dump on two others, every channel's window count at the end, and
       stat_mon against the model in every cycle)
   * - S4
     - A channel is restarted while the entry of its last window waits in the queue. The
       old generation's metrics would then replace the new channel's latest metrics, enter
       its baseline and count as its window.
     - high
     - Every entry carries the channel's generation and configuration count at its window
       end. An entry whose channel does not track when it is taken, whose generation or
       configuration count differs, or whose channel gets a start, a stop or a spacing
       change before its outcome takes effect is stale, and is dropped and counted in
       MON_STALE with no other effect (Window ends and the queue).
     - make trk-mon-directed (S4: one channel restarted while its entry waits in the queue
       behind those of other channels, MON_STALE counts it, and the new generation's state
       and baseline read zero; a stop, a start and new spacings in the cycle before the take
       of an entry, in the take cycle, in the outcome cycle and in the cycle after); cover
       point trk_mon_stale_drop
   * - S5
     - A reconfigure of the tap offsets changes every metric of the channel. A window
       summed across it mixes both spacings, and the baseline, deviation count and DISTORT
       of the old spacings would be compared with windows of the new ones.
     - high
     - A reconfigure notice clears the window and skips the next two dumps. When its
       spacings differ from the stored ones, it also clears the metric state, baseline and
       DISTORT as a start does, increments the configuration count, so that a waiting entry
       is stale, and stores the new spacings (Clearing).
     - make trk-mon-directed (S5: new spacings on a channel with DISTORT, its baseline and
       its interrupt set clear all three and the state, and the next window is counted
       from zero; new spacings and the same spacings on two further channels)
   * - P1
     - Pulse epochs on 64 channels, and the host stops reading the measurement ring. The
       next time record would be dropped like a measurement record, so a pulse that fired
       has no record. An error response would lose the record in hand the same way.
     - high
     - Time records wait in a queue of their own and are never dropped. An entry is
       reserved at each freeze, and a freeze with no free entry disarms and sets TIME_ERR.
       A full ring holds them, and after an error response the record is written again at
       the same index once the ring restarts (Time records).
     - make test-meas-pps-queue (the queue full at a freeze); top-level pps test (the ring
       held full, an error response and a restart, one record per frozen pulse); bound
       checker kg_meas_pps_checker; make formal-meas-pps (bounded to 26 cycles)
   * - P2
     - P = 8,192.5 and W = 8,192, or a step of -25,000,000 at a 1 s period with a
       half-second width, or a step of -8,000 at the smallest period. Two pulses reach the
       FE side closer than the width or the lead, an edge is lost while its record says
       fired, or a second handover overwrites a pulse still held.
     - high
     - A width not below the integer period is refused with SLVERR. At each freeze a pulse
       less than four blocks or not more than the width beyond the last pulse handed over
       (kept across a disarm and an arm) is missed with reason 1, and the schedule goes on
       (Pulse schedule).
     - make test-meas-pps-pulses (random periods, steps of almost a period either way,
       widths next to the period, writes in the freeze cycle, every edge against the
       model); make test-meas-pps-sched (1,000 pulses at schedule level);
       make test-meas-pps-pulses-1000 (1,000 pulses with edges, outside make test)
   * - P3
     - A front-end reset of band 0 while a handover is crossing. The reset FE side takes
       the stale request on the new timeline and fires a pulse with no schedule behind it,
       and its report gives a second record. A timeline break or a report crossing a core
       reset does the same.
     - medium
     - The crossings are cleared by a reset of either domain. Transfers carry the count of
       band 0's timeline breaks, which both sides keep and a reset clears, and a transfer
       with another count is dropped (Crossings). A front-end reset shorter than a core
       cycle is caught in the core by a reset synchronizer, so it always reaches band_rst.
     - make test-meas-pps-resets (each reset alone with a handover or a report in flight,
       an access after release, a break between a freeze and its edge); the breaks of make
       test-meas-pps-sched; make test-fe (fe_reset_short)
   * - P4
     - A 1 PPS steered to UTC drives the time-mark input with the mark epoch on, while
       pulse epochs run on the same seconds. Mark and pulse fall in one block and one of
       the two epochs is refused every second.
     - medium
     - Pulse-epoch mode excludes the periodic and the time-mark epochs, and a write that
       would enable both is refused. Marks keep their FE timestamps (Pulse epochs).
     - top-level pps test (a mark in the block of a pulse epoch); make pps-steer (pulse
       epochs steered onto a channel's code epochs, outside make test)
   * - P5
     - A pulse just below 2^48 whose successor wraps, or an arm at time 0 after a day of
       running. Every later pulse is found already passed, and miss records flood the ring.
     - medium
     - Times are compared by the sign of the 48-bit difference. When a passed pulse's
       successor has passed too, the schedule disarms with TIME_ERR instead of walking
       through the past (Pulse schedule).
     - make test-meas-pps-wrap (a run across the wrap with no miss, an arm far in the past
       with one miss, a disarm and TIME_ERR)
   * - C1
     - The test list left whole cases out of make test (five paired top-level tests, target
       4's 20 trials, the strong target 1 levels, the main path and every single-band
       top-level test), so a fault in the block's main path would pass CI.
     - high
     - Every test case, corner case and statistical target's 20 seeds runs in make test at
       least once; make test-long holds only second runs of the same cases in another
       build or simulator (Makefile, TEST_LONG). The test step then needs about twice the
       CPU time that two cores give it, and this is a listed miss.
     - make test; dv/README.rst, Run time (the two-core run and the eight-core run)
   * - C2
     - The coverage report over make test missed 14 of the 57 cover properties and was a
       listed failure.
     - medium
     - The long single-band and the longer paired top-level tests run in make test in
       Verilator on the small build, which counts coverage, and short unit cases hit the
       acquisition flip, epoch-in-switch and ring-wrap cover points.
     - make coverage-report over make test (CI's coverage step)
   * - C3
     - A known-failure row could excuse a step that failed by load, and a row that named a
       target excused any failure inside it.
     - high
     - The load rule and the formal row are gone. A row names the exact failing items, and
       a second failing seed, a second surviving mutant or another failed check in a listed
       target fails CI.
     - dv/ci_judge.py on every CI run; its cases on made-up logs (dv/README.rst, CI judge)
   * - C4
     - The whole large build missed the 2,222 ps clock in single-stage 16x16 products
       (the tracking loop's moment square, the chirp peak's squares).
     - medium
     - The square is formed over phases 8 and 9, the chirp peak and dwell squares are two
       registered partial products (one cycle each), the chirp front's segment adders and
       the search peak's excess operands start from registers, and the carrier rate
       difference takes phases 13 and 14. The remaining misses are listed.
     - make synth, make synth-unit-trk, make synth-unit-acq (README, Known issues)
   * - C5
     - Mutant row 44 (the reset value of the monitor's serve_chan) survived with no
       finished proof.
     - low
     - serve_chan is written at every take and read only while serve_busy is set, which a
       finished proof by x propagation shows.
     - make mutant-proof-44 and its control mutant-proof-44_seen; make mutants (row 44
       proved equivalent)
   * - C6
     - No test in make test read measurement record words 12 to 14 with the monitor
       running, and a stop with a reconfigure in one cycle and a B lowered during learning
       had no stated outcome.
     - medium
     - A stop and a reconfigure in one cycle both apply. A MON_CTRL write that changes B
       while a channel tracks with BASE_VALID clear is refused with an error
       (Baseline and deviations).
     - top-level track_mon_limits test (in make test: DISTORT, the interrupt and words 12
       to 14 of every record against the model); make test-trk-mon (the stop and
       reconfigure cases, the refused and taken B changes); make test-trk
   * - C7
     - The router's count missed four check_drc markers between the power stripes and the
       macro pin-edge blockages in corr and trk.
     - low
     - The pin-edge blockages keep the wide-metal spacing from the power grid on M5, and
       the layout sign-off runs check_drc, so a marker fails it.
     - make pnr-corr, make pnr-trk (check_drc in the sign-off), make equiv-pnr-corr,
       make equiv-pnr-trk
   * - C8
     - The short main path read a C/N0 of 36.6 dB-Hz against 45 over its first window
       after the handoff.
     - low
     - Not a defect: the first dump after a start covers part of a code period, and the
       estimator reads its prompt's spread as noise, as the model does bit for bit. The
       estimate is valid from the second window (First window after a start).
     - make mainpath-short (the C/N0 judged from the second window)
   * - C9
     - The gate-level main path never finished.
     - low
     - It is not required. make gate-top is the top-level test on the netlist.
     - make gate-top, make gate-reset
   * - C10
     - make coverage was never run whole on a release.
     - low
     - Not fixed: its 100-seed runs take longer than a release cycle allowed (listed).
     - none
