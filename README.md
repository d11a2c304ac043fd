# Kriens-GNSS

Kriens-GNSS is a dual-band GNSS baseband block in Verilog-2005: two 40.92 Msps front-end
ports (L1 and L5), time-shared tracking channels on correlator lanes, an FFT acquisition
engine, and an AXI4-Lite register port with an AXI4 DMA master that writes acquisition
results, correlator dumps and measurement records to memory. It targets ASAP7 at a
450.12 MHz core clock.

```
 fe L1 --[cdc fifo]--> fe --> ic --+--> ring L1 --+
 fe L5 --[cdc fifo]--> fe --> ic --+--> ring L5 --+--> lanes --> dumps --> trk
                                   |              ^ mailbox        |       |
                                   +--> rs --> snapshot --> acq <--> fft   |
                                                            | handoff      |
                       cg (acquisition and lanes) ----------+              |
 meas (epoch latch from the lanes) ------------------> host/dma <---------+
   ^ pulse schedule, time records
   | pulse and time-mark crossings
 fe L1 side: timeline count --> pps_out, time-mark timestamps
```

## Release 1.0 and later work

This is release 1.0 with the first two features of the later work: the correlation-shape
monitor for spoofing detection and PPS time transfer. Both builds hold every unit and
feature of the specification at the top level. Every unit but the FFT engine was laid out
again in this release with every net routed, no router DRC violation, no design rule marker
and positive setup and hold slack at the slow and fast corners, and every routed netlist is
proved equal to the RTL it was laid out from with no x of the RTL taken as any value
(Layout, which names that RTL), the front end's proofs without the checks of glitches and
crossings. The measured results below name the make target that measured each figure, and
the known issues list every missed target or check with its figure and reason: target 4's
detection under the tone, target 3's jitter at 35 dB-Hz on one seed in 20, the ideal-clock
slack of the whole build in synthesis, target 3 end to end not run again to its end,
`make coverage` not run whole, and `.ci/run`, which does not fit two cores now that `make
test` holds every test case. No known fault
corrupts data or hangs the block.

## Builds

| build | bands | channels | lanes | largest transform | file list |
|---|---|---|---|---|---|
| large | L1, L5 | 64 | 4 | 16,384 | rtl/kg_large.f |
| small | L1 | 16 | 1 | 4,096 | rtl/kg_small.f |

## Use

| command | what it does |
|---|---|
| `make test` | every test case of the test plan, every corner case and every statistical target's 20 seeds at least once (the test command CI runs): the directed unit testbenches in Verilator with coverage, the 20 seeds of the statistical unit targets and the unit proofs in the simulator, and the top-level tests, the long single-band and longer paired ones on the small build in Verilator; `make test-<unit>` runs one unit testbench in the simulator |
| `make test-long` | second runs of cases that `make test` already runs, in the other simulator or build (Makefile, TEST_LONG): the long single-band tests on the small build in the simulator, the longer paired tests on the large build in Verilator and on the small build in the simulator, target 4's 20 trials through the whole top (the acquisition unit's `make test-acq-target4` runs them in `make test`), and the small build's run of the 64 starts |
| `make lint` | Verilator -Wall and slang (its default warnings, as errors) on both builds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line RTL mutants of dv/mutants/mutants.tsv, each against its test |
| `make formal` | SymbiYosys proofs of the job queue and the scheduler |
| `make coverage`, `make coverage-report` | `make test`, `make test-long` and the 100-seed trials of targets 1 to 4, then line, branch and cover-property coverage; the report alone judges the data `make test` left (CI's coverage step) |
| `make synth`, `make synth-unit-<unit>` | synthesis at the ASAP7 slow corner, figures in build/syn |
| `make pnr`, `make pnr-<unit>`, `make pnr-table` | synthesis and layout of every unit, or of one, under the OpenROAD flow at the slow and fast corners, and the table of their reports |
| `make equiv-unit-<unit>`, `make equiv-pnr-<unit>` | equivalence of a unit's synthesized or routed netlist with its RTL |
| `make gate-reset`, `make gate-top` | the small build's synthesized top started from X through reset, and under the register test |
| `make simrate` | simulated core cycles per second of each build's top level |
| `make target1`, `make target2`, `make target1-full`, `make target2-full`, `make target4-full` | the 20- and 100-trial runs of targets 1 and 2 through the whole top, and target 4's 100 trials, outside `make test` |
| `make target4-top20`, `make target4-top-full` | target 4's 20 and 100 trials through the whole top level, outside `make test` |
| `make track-target3`, `make track-handoff`, `make acq-live`, `make model-top-all` | long top-level runs outside `make test`: target 3 over 200 ms, handoffs into restarted and contended channels, a live chirp trial, the model comparisons on the simulator and the small build |
| `make acq-tone-loss`, `make acq-tone-search` | the satellite's loss under the target 4 tone over a sweep of the tone's level, and the search model on 100 target 4 snapshots, both from the front-end, canceller and resampler models |
| `make acq-flip-margin`, `make acq-flip-study` | the chirp flip test on the windows of the 100 target 1 trials, and on windows of its own seeds with and without flips |
| `make track-target3-xcorr` | the jitter ratios that thermal noise and the codes' cross-correlation predict for the target 3 satellite list |
| `make target1-path`, `make target1-path-full`, `make target1-path-top`, `make acq-path-loss` | target 1's 20 + 20 and 100 + 100 trials from band samples through the front-end, canceller and resampler models into the RTL search (trial 1 through the whole top in `make test-long`, the 20 + 20 alone, the 100 + 100 in `make coverage`), and the satellite's loss after each stage of the path |
| `make track-doppler-short`, `make track-doppler`, `make track-doppler-model`, `make track-target3-model`, `make track-doppler-cn0-study` | six channels at -5,000, 0 and +5,000 Hz at 35 and 45 dB-Hz through the top level over 40 and 200 ms, the same and the target 3 list through the model alone, and the C/N0 estimate of one satellite over ten seeds against the moments in double precision, outside `make test` |
| `make mainpath-short`, `make gate-mainpath-short` | a capture job of three bins through its handoff to six measurement records, on the RTL and on the netlist |
| `make formal-planted`, `make test-ram-bound` | the planted faults of the proofs, each on a copy of its RTL; every word of the RAM wrappers in both views |
| `make test-meas-pps`, `make test-meas-pps-pulses-1000`, `make formal-meas-pps`, `make pps-steer` | the time transfer's testbench of band 0's front end and the measurement unit against its model (in `make test`), 1,000 pulses with every edge checked, the bounded proof of the time queue and handover (in `make formal`), and pulses steered onto a tracked L1 channel's code epochs from records alone at the top level |
| `make track-mon-limits`, `make test-acq-target4` | the shape monitor's top-level case in `make test` (a replica present from the start caught by the band's limits), and target 4's 20 trials in the acquisition unit |

`.ci/run` installs the system and Python packages the tests use and runs lint, elab,
`make test`, coverage, formal and mutants, each under `make -k` with a time-out. A failed
target passes only when dv/known_failures.tsv lists it for its step, a result line with
failed checks only when a listed failed target prints it, and a listed target that passes
fails the run unless its row says a time-out under load makes it fail. The log ends with the wall and CPU
time of every step and every test run, and with one line `N passed, N failed` counting the
steps. Which tool runs
each step is given in tools/README.rst. The interface is specified in doc/interface.rst,
the design in doc/design.rst, the review in doc/design_review.rst and the test plan in
doc/test_plan.rst. The register header is sw/include/kg_regs.h.

## Features

- Front end per band: CDC FIFO with gap markers and a true 48-bit sample count, timeline
  generations, raw-code histogram, pulse blanking with hold-off, saturation flag, DC
  removal, AGC loop driving the 6-bit gain word, one gain step per window with a fast
  attack of sixteen steps after an overloaded window.
- Canceller: two cascaded complex LMS notches per band (one-pole, one-zero, normalized
  step) that adapt as their own shadow while released, the second on the shadow output of
  the first, so that two tones of equal power are taken one by each. A notch engages and
  releases with hysteresis on what its filter removes against the residual floor of the
  cascade, holds its adaptation on flagged samples, subtracts its estimate from saturated
  ones, flags settling samples and reports frequency, depth and state. A requantizer gives
  4-bit ring codes with a power-tracking scale.
- Resampler and capture: carrier mixer, moving-sum prefilter and Farrow interpolator to
  4.096 or 16.384 Msps with an exact band-sample mapping, a 65,536-sample snapshot buffer
  with per-millisecond flags and metadata, capture abort on a reset or silent band, load
  from memory.
- Code generator: 64 descriptors of two programmable LFSRs with phase selects and short
  cycles, a 16,384-chip code memory, overlay and BOC(1,1), a four-sample acquisition
  generator and lane ports. No code table is built in.
- FFT engine: four-lane radix-2^2 delay-feedback pipeline, 4,096 and 16,384 points,
  forward and inverse, stage-scaling schedule and block exponent.
- Acquisition: 32-entry job queue, capture, reuse and load sources, coarse search by
  circular correlation over Doppler bins, non-coherent sums, a CFAR floor per Doppler bin
  (each bin's best cell weighed against its own bin sum by cross-multiplication, no
  divider) with bins raised by interference left out, peak and second peak, verification
  dwell, chirp stage (code and carrier wipe-off over 10 ms, CORDIC chirps, three
  4,096-point engine passes, outputs read from offset N-1, interpolated fine Doppler,
  data-bit flip detection and correction on segments split at the code periods of the
  found delay), result records and handoff with exact phase propagation from the fine
  Doppler. Every accepted job yields one result, a soft reset included.
- Correlator: per-band sample rings, round-robin scheduler with deadline detection, start
  states prepared by an LFSR jump before the first service, lanes of two samples per cycle
  with five complex taps, context switch in 15 cycles, channel mailbox with command and
  update slots, generations, overlay phase at a start, dump queue and the epoch latch with
  the code period count.
- Tracking: FLL-assisted third-order PLL and carrier-aided DLL with a shared CORDIC, C/N0
  by moments referenced to each window's first dump, lock estimators, bit-edge histogram,
  loss of lock and reacquisition jobs.
- Correlation-shape monitor in the tracking unit, for spoofing detection: per channel, the
  powers of the five taps summed over windows of 2^W counted dumps, the band's noise power
  removed, four metrics (wide asymmetry, early-late asymmetry, ratio and wide ratio) formed
  by a shared sequential divider, a baseline from the first 2^B windows and then a slow
  average, deviations against tolerances and per-band limits, and a sticky DISTORT flag
  after N deviations in a row, with its interrupt. Ended windows wait in a queue tagged with
  the channel's generation, stale ones are dropped and counted, and a window that ends while
  its channel's entry waits is counted as an overrun. Measurement record words 12 to 14
  carry the latest metrics and the baseline and DISTORT flags.
- Measurement: periodic and time-mark epochs, latch collection with time-out, records.
- PPS time transfer: a steered pulse output (`pps_out`, on `fe_clk[0]`) whose edges are
  exact to one sample of band 0, with the quantization error of each pulse reported, from a
  schedule of 48 + 32-bit pulse times, a 26 + 32-bit period and a one-shot signed step;
  time marks timestamped on band 0's sample clock; time records (type 4) in the measurement
  ring that are never dropped; and a pulse-epoch mode that latches every channel at each
  pulse. Band 0's front-end domain keeps a timeline count equal to the core's, and the
  crossings carry a timeline tag and are cleared by a reset of either domain.
- Host: AXI4-Lite registers and interrupts, three DMA record rings with drop counts, error
  stop and restart, snapshot load, soft reset that first ends every accepted job with its
  result and then drains the DMA engine.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| target 1, detection (20 seeds, unit) | >= 98 of 100 | 20 of 20, code phase within one sample | `make test-acq-target1` |
| target 1, false alarms (20 seeds, unit) | <= 1 of 100 | 0 of 20 | `make test-acq-target1` |
| target 1, 100 + 100 trials (unit) | >= 98, <= 1 | 99 of 100 detected, 1 of 100 false alarms (per-bin floor, run before the peak's products were split for timing and before the segment flip test) | `make test-acq-target1-100` |
| target 1, cycles per job with the chirp stage | < 800,000 | 645,576 to 675,009 (20); 642,050 to 674,982 (100, as above, and before the second peak's exclusion left the job's setup, which took 67 cycles from every job) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 1 through the sample path: band samples through the front-end, canceller and resampler models into the RTL search (20 + 20, small build) | >= 98, <= 1 of 100 | 20 of 20 within one sample, 0 of 20 false alarms, worst 668,845 cycles, every result word by word against the model | `make target1-path` |
| the same, 100 + 100 | >= 98, <= 1 | 100 of 100 within one sample, 1 of 100 false alarms, worst 668,896 cycles | `make target1-path-full` |
| target 1 through the sample path and the whole top, trial 1 (small build) | agreement | result, CLIP_COUNT, AGC_GAIN and NOTCH_STATUS word for word with the models | `make target1-path-top` |
| sample path implementation loss, 20 trials at 40 dB-Hz | | 0.61 dB (converter 0.15, prefilter 0.26, interpolator 0.08, requantizer 0.11), snapshot within 0.03 samples of the truth | `make acq-path-loss` |
| target 1's case at 50, 55 and 60 dB-Hz (unit) | detected within one sample | 3 of 3 at code phase 1,000, peak 89.8, 231.1 and 433.8 times its bin's mean | `make test-acq-levels` |
| target 1's case at 55 dB-Hz through the top level (small build) | detected within one sample | at 1,000, 668,754 cycles, word by word against the model | `make test-long` (large build), `make test` (small build) (target1_strong) |
| target 1 through the top level, 16 ms snapshots loaded by DMA (20 + 20, large build, earlier release) | >= 98, <= 1 of 100 | 20 of 20 detected, 0 of 20 false alarms, worst 680,153 cycles | `make target1` |
| target 2, fine Doppler RMS error (unit, 20 and 100 trials) | <= 25 Hz | 3.27 Hz, largest 6.37 Hz (20), 4.29 Hz (99 detections, as above) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 2 through the sample path (20 trials) | <= 25 Hz | 4.85 Hz, worst 12.93 Hz | `make target1-path` |
| target 2 through the top level (20 trials, earlier release) | <= 25 Hz | 3.19 Hz, worst 5.96 Hz | `make target2` |
| chirp flip test at 40 dB-Hz, 400 windows without a flip and 400 with one at boundaries 1 to 10, random code phases | <= 1 in 100 flagged, >= 95 in 100 found | 1 of 400 flagged, 385 of 400 found and corrected | `make acq-flip-study` |
| chirp flip test on the windows of the 99 detected target 1 trials, wiped at the job's delay and one sample either side | | 0 of 99 flagged at the delay and one sample early, 1 of 99 one sample late | `make acq-flip-margin` |
| chirp path SQNR against SciPy's czt, three passes | >= 60 dB | 74.6 dB worst (10 ms), 83.5 dB (4 ms) | `make test-acq-chirp` |
| target 3, jitter ratio to the formula (2 s, 20 seeds, pooled) | within 25% | 1.092 (35 dB-Hz, seed 19 at 1.349), 0.992 (40), 0.999 (45) | `make test-trk-jitter` |
| target 3, the same over 100 seeds (unit) | within 25% | 97 of 100 at 35 dB-Hz (pooled 1.072), 100 of 100 at 40 and 45 (0.997, 1.008) (Known issues) | `make test-trk-jitter-all` |
| C/N0 with small dumps at -5,000, 0 and +5,000 Hz, 35 dB-Hz (unit) | | every 32-dump window within 0.15 dB of the moments in double precision | `make test-trk` |
| six channels at -5,000, 0 and +5,000 Hz at 35 and 45 dB-Hz, 40 ms through the top level (small build) | dumps and records equal to the model | all equal; mean code error within 0.005 chips | `make track-doppler-short` |
| the same six channels over 200 ms, and the target 3 list of 12 satellites, through the model | C/N0 within 3 dB, CODE_LOCK set | 33.73 to 45.27 dB-Hz with CODE_LOCK and PHASE_LOCK on all six; 34.71 to 44.97 dB-Hz with CODE_LOCK on all 12 | `make track-doppler-model`, `make track-target3-model` |
| target 3 end to end, 200 ms of live L1 samples, 12 satellites (small build, earlier release) | within 25% | 0.886 (35 dB-Hz), 0.953 (40), 0.941 (45) (Known issues) | `make track-target3 DV_TRACK_T3_BUILD=small` |
| target 4, notch settling after the tone's onset (20 trials, model canceller) | <= 2 ms | 0.076 ms worst | `make target4` |
| target 4, detection with the tone (20 trials, model front end, the acquisition unit's RTL) | >= 95 of 100 | 0 of 20 within one sample (code phases 1,281 to 3,587), every record equal to the search model | `make test-acq-target4` |
| target 4, detection with the tone (20 trials, model front end, RTL search on the small build) | >= 95 of 100 | 0 of 20 within one sample, none elsewhere | `make target4` |
| target 4, detections away from the satellite (100 model trials) | none | 0 of 100; 69 to 72 of the 77 bins left out per trial, the peak's bin refused in 60 | `make acq-tone-search` |
| target 4, the satellite's post-correlation loss under the tone (20 model trials) | | 15.0 dB with the AGC at its reset values; 11.5, 13.4 and 24.1 dB with the tone's peak at 0.9, 0.95 and 1.0 times full scale at a fixed gain | `make acq-tone-loss` |
| target 4, trial 1 through the whole top against the model (small build) | agreement | result word by word, notch and requantizer registers, gain timing; settle 0.058 ms | `make target4-top` |
| a settled notch on a tone at 1.05 and 1.2 times full scale, 74.6% and 96.0% of the samples saturated | | output on saturated samples 21.7 and 16.3 dB below the input, within the converter's own error | `make test-ic` (saturated) |
| two tones of equal power, together 40 dB over the noise, settling of both notches (small build) | <= 2 ms | 0.070 ms (1 MHz apart), 0.070 ms (200 kHz apart) | `make notch` (notch_tones_1m, notch_tones_200k) |
| notch settling for a 40 dB tone that appears after 5 ms of noise (small build) | <= 2 ms | 0.27 ms (11,081 samples), residue 3.1 dB over the floor | `make notch` (notch_late) |
| one result per job across soft resets (26 soft resets over random jobs, each build) | every tag once | each of 141 and 152 tags in exactly one record, 120 and 122 of them with status 7, and every job of a full queue (33) | `make test-long` (large build), `make test` (small build) (host_softrst_jobs) |
| shape monitor: DISTORT before the replicas are 0.5 chip apart, 45 dB-Hz, a replica 3 dB stronger drifting at 0.1 chip/s (unit testbench, model dumps, 20 trials) | >= 19 of 20 | 20 of 20, at 0.333 to 0.384 chip | `make test-trk-mon` |
| the same, 100 trials | >= 95 of 100 | 100 of 100, at 0.333 to 0.384 chip | `make test-trk-mon-100` |
| shape monitor false flags, 20 trials of 20 s at each of 35, 40 and 45 dB-Hz and 20 at 40 dB-Hz with 3 dB fades | none | none in 80 trials | `make trk-mon-false` |
| shape monitor metrics, flags, registers and interrupt against the model, directed cases and the cycles where requests meet | every check | 9,919 and 8,057 checks, none failed, every register answer two cycles after its request | `make cov-unit-test-trk-mon`, `make cov-unit-test-trk-mon-timing` |
| shape monitor line and branch coverage, the four kg_trk_mon files, from the unit testbench's runs alone | >= 90% | 98.6% of lines, 98.8% of branches, its ten cover properties hit | `make cov-unit-test-trk-mon cov-unit-test-trk-mon-timing` (dv/README.rst, Shape monitor) |
| shape monitor on live samples at the top level: L1 channel 3 with a replica 3 dB stronger at a fixed 0.25 chip, L5 channel 33 with one drifting at 2 chip/s, clean channels 4 and 34, W = 4, N = 1, records through the DMA engine and the interrupt against the monitor model | DISTORT on the distorted channels only, with its interrupt | small build (L1): channel 3 flagged at 33.135 ms of band, channel 4 clean, 68 of 68 records, 1,511 register reads and 773 interrupt checkpoints against the model, 152 checks passed; large build: channels 3 and 33 flagged at 33.135 and 33.185 ms, 4 and 34 clean, 136 of 136 records, 1,523 register reads and 773 interrupt checkpoints against the model, 272 checks passed | `make track-mon-top-small`, `make track-mon-top-large` |
| time transfer: pulses at random periods with fractions, random steps of almost a period either way and period writes, writes in the freeze cycle and in the eight cycles after it, widths next to the period, against the model | every edge in its FE cycle, every record bit exact | 60 pulses with edges in `make test` (62 fired, 3 spacing and 1 passed misses, 13 pulse epochs, 0 failed); 1,003 fired, 112 spacing and 67 passed misses in the 1,000-pulse run, 0 failed | `make test-meas-pps-pulses`, `make test-meas-pps-pulses-1000` |
| time transfer at the schedule level: 1,000 pulses with breaks and late reports, the 2 s runs at a 1 s period against exact rational arithmetic, and the 48-bit wrap | every record exact | 1,361 records bit exact; 9,995 records within 0 samples of the rational times (8,192.66, 1 s and 2^26 - 1 periods); 38 pulses across the wrap with no miss, and an arm far in the past gives one miss, a disarm and TIME_ERR | `make test-meas-pps-sched`, `make test-meas-pps-rational`, `make test-meas-pps-wrap` |
| time marks at random FE cycles, the front end delivering every cycle and in bursts | each timestamp at its specified index, overruns counted | 4,074 marks exact; 933 marks dropped at the FE side and 933 counted | `make test-meas-pps-marks`, `make test-meas-pps-burst` |
| time transfer through the top level (small build): pulses at a short period, their edges and records through the DMA engine with the ring held full, an error response and a restart, a time mark in a pulse epoch's block | one record per frozen pulse, every check | 223 checks passed, 11 pulses, 12 time records | `make test` (top-pps) |
| pulses steered from records onto the code epochs of a tracked L1 channel at 45 dB-Hz | 10 consecutive pulses within two samples of the truth | pulses 1 to 10 within 0.038 samples, pulse 0 placed blind | `make pps-steer` |
| shape monitor at the top level in `make test`: a replica 3 dB stronger present from the start, band limits, W = 4 (small build) | DISTORT, interrupt and words 12 to 14 against the model | channel 3 flagged at 1.853 ms, channel 4 clean, 20 of 20 records exact, 106 checks | `make track-mon-limits` |
| FFT SQNR against double precision | >= 65 dB per transform | 84.6 dB worst (16,384 points) | `make test-fft` |
| correlator context switch, also into a first service | 16 cycles | 15 cycles | `make test-corr` |
| 64 starts in one block | no deadline miss | none on both bands | `make track` (track_starts) |
| simulated core cycles per second in the simulator, large and small build (earlier release) | | 10,965 and 14,159, measured while other jobs ran on the machine | `make simrate` |
| line and branch coverage of the RTL, both builds, over the Verilator runs of `make test`, and every cover property hit | >= 90% each, every property | 98.7% of lines and 98.3% of branches, every unit at least 90.1% of lines and 96.4% of branches, all 67 cover properties hit, in the eight-core run of `.ci/run` on commit e34fe39; `make coverage` with the 100-seed trials was not run whole (Known issues) | `make coverage-report` |
| one-line RTL mutants | every mutant killed, proved equivalent or waived | 37 killed, 9 proved equivalent and 2 waived of 48 rows, rows 46 to 53 on the time transfer's lines, in the eight-core run of `.ci/run` on commit e34fe39 | `make mutants` |
| formal checks: job queue, scheduler with the start preparation and its round-robin order, and the time queue and handover | pass | 16 of 16 in the eight-core run of `.ci/run` on commit e34fe39 (37 s); 14 of 14 scheduler and queue checks at two jobs on two cores in 217 s (two-core run of 469a1bb), the slowest task 256 s at a load average of 20 to 26 | `make formal` |
| planted faults in copies of the queue and the scheduler (deliberate test faults) | every one caught by its proof and its simulator run | 9 of 10 on this RTL: the round-robin fault is caught by its simulator run only (Known issues) | `make formal-planted` |
| `.ci/run` | <= 120 min on two and on eight cores | 1,988 s (33 minutes) on eight cores on commit 694337b, test step 1,720 s and 10,669 CPU s, its only failures the listed `test-trk-jitter` and `test-acq-target4`, coverage 98.8% of lines and 98.4% of branches; not run on two cores on this RTL, whose 11,897 CPU s in all give at least 99 minutes there (Known issues, dv/README.rst, Run time) | `.ci/run` |

Setup slack with ideal clocks at the slow corner, against the 2,222 ps core period, per unit
at full size (`make synth-unit-<unit>`, `make synth-units`): acquisition +8.0 ps, code
generator +89.9 ps, correlator +38.0 ps (+40.6 ps with seed 1) and tracking +86.0 ps on this RTL, measurement
+151.2 ps and host +207.2 ps on the time transfer's RTL, front end +478.1 ps on the time
transfer's RTL before its reset change, and on release 1.0's RTL, which these units keep,
canceller +161.3 ps, resampler +153.8 ps and FFT engine +185.6 ps. Synthesis aims at ideal
clocks at the ports and 7% inside the period between registers, and each run's figures.txt
names its seed, these settings and a hash of the sources it read (tools/README.rst). The
same sources, settings and seed give the same netlist, so a figure belongs to the RTL it
names. A change anywhere in a flat design draws its cells anew, so each figure above is
that of one seed. The correlator keeps one-hot copies of its granted, restored, dumped and
commanded channels beside the encoded ones, so that no channel register of high fan-out
heads a path. In this release the
tracking loop's moment square takes two phases as two partial products, the chirp peak's and
the dwell's squares are two registered partial products (one cycle more each, which the
acquisition section's cycle counts give), the chirp front's segment adders and the search
peak's excess operands start from registers, and the carrier rate difference takes two
phases. The whole large build (`make synth`) has 909,854 cells on this RTL and misses by
49.5 ps with ideal clocks (Known issues). On release 1.0's RTL with the shape
monitor the same target gave 893,677 cells and -71.3 ps.

### Layout

Each unit is synthesized and laid out on its own by `make pnr-<unit>` from syn/config.mk and
syn/kg_unit.sdc: the 2,222 ps core clock, the 24,438 ps sample clock of the front end, and
on every port a maximum delay of 30% and a minimum delay of 5% of its clock's period.
Between the front end's two clocks the data path of the FIFO storage into the core, of the
Gray pointer bits both ways and of the handshake words into the core is bounded to 2,222 ps,
that of the gain and pulse words into the sample side to 24,438 ps, and every other path
between the clocks is cut, as is every hold check across them (per band in syn/kg_top.sdc
too). The worst of these paths, from the FIFO storage into the core's reader, has +1,322.6
ps at WC and +1,781.7 ps at BC (`make pnr-fe`, 6_crossing.rpt). Slack is read on extracted
parasitics at the slow (WC) and fast (BC) corners. A unit past 40,000 cells is laid out at a
reduced size. The figures below are those of `make pnr-table`
(syn/pnr_table.py). The last column gives the commit whose RTL each row was laid out from.
Since a4fabbc the resampler and canceller have changed only by localparams added to
kg_defs.vh, since 80229f9 the tracking unit likewise, and the host interface not at all
since the time transfer's RTL of b8c8d21. The front end's RTL is unchanged since f3c432b and
was laid out again under the crossing bounds. The top level (kg_top.v and its register
answers for absent bands) has no layout of its own: it is synthesized whole by `make synth`
and, at the small build's sizes, run as a netlist by `make gate-top`. The FFT engine keeps its layout of release 1.0, made before the design rule
check joined the sign-off, so its row has no marker count. Cells are the placed standard
cells and macros without fill, and area is in square micrometres. Every routed netlist is
proved equal to the RTL it was laid out from by `make equiv-pnr-<unit>` with the strict x
rule, under which no x of the RTL may take any value. The front end's proofs leave out
glitches on clocks and resets and the paths between its two clocks (Known issues).

| unit | size laid out | cells | area | utilization | setup WC | hold WC | setup BC | hold BC | routed nets | router DRC | check_drc markers | routed netlist equal to RTL | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| fe | full (one band) | 13,957 | 1,989.6 | 48.4% | +688.3 ps | +49.0 ps | +1,272.2 ps | +13.4 ps | 13,568 of 13,568 | 0 | 0 | proved | f4ad527 |
| ic | full (one band) | 38,457 | 5,623.4 | 47.9% | +320.9 ps | +51.1 ps | +944.1 ps | +18.0 ps | 41,455 of 41,455 | 0 | 0 | proved | a4fabbc |
| rs | full (NB=2, 16,384 points) | 27,592 | 29,991.6 | 45.9% | +386.4 ps | +42.8 ps | +1,031.2 ps | +13.6 ps | 22,630 of 22,630 | 0 | 0 | proved | a4fabbc |
| cg | NLANE=1 | 94,363 | 13,480.9 | 51.8% | +481.0 ps | +46.5 ps | +1,040.1 ps | +17.3 ps | 91,901 of 91,901 | 0 | 0 | proved | 0c453c1 |
| fft | 4,096 points | 260,811 | 40,985.0 | 47.0% | +437.5 ps | +51.5 ps | +1,099.1 ps | +15.0 ps | 278,642 of 278,642 | 0 | not counted | proved | release 1.0 |
| acq | NB=1, NCH=16, 4,096 points | 173,949 | 65,539.1 | 47.6% | +103.2 ps | +33.0 ps | +560.1 ps | +7.3 ps | 177,721 of 177,721 | 0 | 0 | proved | 0c453c1 |
| corr | NB=1, NCH=16, NLANE=1 | 118,879 | 20,991.2 | 50.6% | +167.4 ps | +22.6 ps | +901.3 ps | +12.1 ps | 116,578 of 116,578 | 0 | 0 | proved | 802af63 |
| trk | NCH=16 | 119,399 | 17,625.8 | 48.8% | +271.5 ps | +41.6 ps | +572.9 ps | +13.6 ps | 119,581 of 119,581 | 0 | 0 | proved | 80229f9 |
| meas | full (NB=2, NCH=64) | 22,565 | 3,131.0 | 50.6% | +304.3 ps | +38.6 ps | +804.7 ps | +17.7 ps | 22,364 of 22,364 | 0 | 0 | proved | f3c432b |
| host | full | 59,718 | 7,725.6 | 55.7% | +745.6 ps | +50.2 ps | +1,174.3 ps | +21.8 ps | 60,740 of 60,740 | 0 | 0 | proved | b8c8d21 |

The host is laid out whole, and its layout run (`make pnr-host`) synthesizes it to 41,261
cells. At full size the code generator synthesizes to 99,003 cells (`make synth-unit-cg`,
this RTL). At the sizes laid out the tracking unit has 101,832 cells after synthesis, the
code generator 71,298, the acquisition controller 119,922, the correlator 87,927, the front
end 12,006, the measurement unit 17,783 and the FFT engine 233,703 (`make pnr-<unit>`). The code generator stays past
40,000 cells at one lane because its 64 descriptors of 256 bits are held in registers. At
NCH=16 the monitor's window RAM holds 16 words of 215 bits, under the 4,096 bits from which
the RAM wrapper takes macros, so synthesis builds it from flip-flops, and the layout at
NCH=16 overstates the monitor's share of the full-size unit's area. The FFT engine's layout
was synthesized before the synthesis settings of the timing paragraph, the others with them,
and the layout's own timing is what signs off. The layout blocks M5 along each register-file
macro's signal pins (syn/pnr_macro_pins.tcl), because an access via dropped on a pin reaches
the macro's own M4 supply rail. Each blockage is cut back from the power grid's M5 shapes by
the layer's 72 nm wide-metal spacing, so that no design rule marker lies between a blockage
and a stripe. The design rule check runs on every final layout with the blockages in place
(syn/pnr_check_drc.tcl), and a marker fails the sign-off. The flow runs with one job,
because its stage constraints have no rules of their own (tools/synth.mk).

The small build's synthesized top (`make gate-synth`, 645,557 cells, +20.4 ps with ideal
clocks), started from X with no initial values and timing checks off (`make gate-reset`),
drives no bus valid or ready in reset, every control output (epoch pulse, interrupt, gain
word, AXI valids and readies) is known in each of the 400 cycles after release, and the gain
word reads 32. The register test passes its 875 checks on this netlist (`make gate-top`).
`make gate-top` is the top-level test on the netlist that a release needs. No gate-level
run of the main path is required. `make gate-mainpath` and `make gate-mainpath-short` (about
11 and 10 million core cycles, 2.8 and 2.6 hours at the netlist's 1,081 core cycles per
second from `make gate-simrate`) stay as optional long runs, and neither has run to its end.

## Known issues

Each line gives the issue and its reason. Failing make targets are also listed in
dv/known_failures.tsv, which CI reads.

- Target 4 is missed: in the 20 trials of `make test-acq-target4` (the acquisition unit, in
  `make test`) and of `make target4` (through the top, in `make test-long`) every notch
  settled within 0.076 ms of the tone's onset, but no trial detected the satellite within one sample of its code
  phase. The satellite's post-correlation SNR under the tone is 15.0 dB below that of the
  same trials without it (`make acq-tone-loss`). In the same run the AGC holds the tone's
  peak at 0.62 to 0.74 of full scale, where few samples saturate. The loss falls to 9.8 dB
  in that target's sweep at fixed gains only where the tone's peak lands on one of the
  converter's decision levels, each about 2% wide against a 6% gain step, so no AGC level
  holds the tone there. The architecture expects this at 4-bit samples, because a tone 40 dB
  above the noise no longer lets the noise dither the quantizer (review row R11). The figure
  comes from snapshots formed by the front-end, canceller and resampler models and searched
  by the RTL; `make target4-top` shows on trial 1 that the RTL path gives the models' result
  word for word. The 100 trials of `make target4-full` and the whole-top runs `make
  target4-top20` and `make target4-top-full` were not run in this release.
- A tone whose peak reaches about 1.24 times full scale saturates every sample, so no notch
  can adapt to it. At 1.2 times full scale no notch engaged in 20 trials and the satellite
  lost more than 33.9 dB (`make acq-tone-loss`). From 0.975 to 1.1 times full scale the loss
  is 21.2 to 24.3 dB with the notch's estimate subtracted from saturated samples. Erasing
  them instead, a rule that only the snapshot tool of `make acq-tone-loss` applies and the
  canceller does not have, measured lower at four of those six levels in that target, by up
  to 3.7 dB and within the noise of the measurement. It lost more at 0.9 to 0.95, where the
  loss is least, so the subtraction was kept.
- Under the target 4 tone, no detection away from the satellite rests on the dwell: 14 of
  100 peaks in bins that were not left out passed the CFAR test at the full factor, the
  largest at 7.04 times its bin's mean, and the dwell confirmed none (`make
  acq-tone-search`). A satellite whose own bin a tone raises by more than 2^7 times its peak
  above the quietest bin is refused; the top-level acq_raised_bin case stands at 107 of 128
  and the unit tone_raised case at 136. Without the tone, the bin of a peak on the
  satellite stood at most 51.4 times the peak above the quietest bin (`make
  acq-tone-search`). The model runs from which the margin of 2^7 was chosen are not
  recorded, and no make target repeats them. The second peak (word 6) is taken over every
  bin and can exceed the peak of word 5, which is weighed against its own bin.
- `make formal-planted` catches 9 of its 10 planted faults. Since the epoch hold covers every
  block of a completion, the round-robin fault (`sched_round_robin`) fails the simulator run
  but no bounded proof within its depth (dv/formal/README.rst, Planted faults). The proofs'
  deadline counts accept one count more than the late blocks in a cycle in which a band
  breaks and no service is sent, because a service dropped at its band's break keeps the
  miss counted at its grant, and the exact rule did not pass induction (dv/formal/README.rst,
  Not proved).
- The bin choice and refusal are implemented bit for bit only in the C++ model and checked
  against the RTL word by word (acq_raised_bin, target1_strong, job, target 4). The NumPy
  model of the unit bench implements them in floating point.
- The sample path loses 0.61 dB against the 0.5 dB that the budget assumed (`make
  acq-path-loss`), mostly in the specified moving-sum prefilter (0.26 dB). In the same
  target the requantizer's reset scale puts the snapshot at 3.8 levels for the AGC's reset
  level, against about 5 in the resampler section's rule of thumb. With a scale of 0x2B8
  (`make acq-path-loss DV_PATH_LOSS_ARGS='--scale 0x2b8'`) the requantizer loses 0.04 dB
  less. The trials of `make acq-tone-search` without the tone play noise of 0.0707 level
  units, 32.7 dB below the 3.07 level units that `make acq-path-loss` plays near the level
  the AGC regulates. That costs the satellite more than the path loss above, so their 60 of
  100 detections do not measure target 1. No make target measures the extra loss, and the
  3.1 dB once given for it names no run, so it is left out.
- Target 3 is missed at 35 dB-Hz: 19 of 20 seeds are within 25% of the thermal-noise formula
  in `make test-trk-jitter` (seed 19 at 1.349, its C/N0 estimate 32.53 dB-Hz), 97 of 100 in
  `make test-trk-jitter-all` on this RTL (seeds 19, 33 and 85 at 1.349, 1.273 and 1.467,
  pooled 1.072; 100 of 100 at 40 and 45 dB-Hz, pooled 0.997 and 1.008), where seeds 19 and
  74 also miss the C/N0 check of 2 dB at 35 dB-Hz. `make
  trk-jitter-study` gives the same figures with an exact arctangent and a pooled 0.999 with
  a linear discriminator, so the excess comes from the arctangent discriminator at a 5 dB
  dump SNR, not from the fixed-point arithmetic.
- The C/N0 moments now take their reference from the window's first dump, so that small
  dumps keep their resolution (review row R28). A window whose first dump is much weaker
  than the rest saturates the later dumps and reads high, which can happen just after a
  start. A model run whose target is not recorded read 45 dB-Hz windows up to about 0.9 dB
  low, and no make target is known to repeat it.
- Target 3 end to end was not run again to its end on this release. Before the C/N0 change,
  `make track-target3 DV_TRACK_T3_BUILD=small` (12 satellites over 200 ms) met its jitter
  criterion at every level, but the two channels at 35 dB-Hz with the largest Dopplers read
  C/N0 estimates of 30.0 and 31.0 dB-Hz and left CODE_LOCK clear. The model alone gives
  those readings on the same band file, and with the C/N0 change it reads 34.71 and 34.84
  dB-Hz with CODE_LOCK set on all 12 channels (`make track-target3-model`). A run of `make
  track-target3 DV_TRACK_T3_BUILD=small` on this RTL had reached 120 of 200 ms after 80
  minutes on a loaded machine when it was stopped for this release, so no figure of it is
  given. A run of `make track-target3` on the large build, its default, started on the RTL
  before the C/N0 change, was stopped at about 70 of 200 ms for the same reason. `make
  track-doppler` (six channels at -5,000, 0 and +5,000 Hz over 200 ms on the RTL) was not
  run; its short variant `make track-doppler-short` passes and stays outside `make test` for
  the CI time on two cores.
- Timing: the whole large build misses by 49.5 ps with ideal clocks on this RTL (`make
  synth`, seed 0, 909,854 cells, -444.3 ps in all over 48 endpoints), the worst in the time
  transfer's schedule (`u_meas.u_pps_sched.time1_c_q` from `time0_c_q`), then 43 endpoints in
  the tracking unit (39 in the shape monitor's divider, four in the loop's aiding products),
  two more in the time transfer's schedule, one in the FFT engine's twiddle
  lookup (-40.1 ps) and one in the correlator, the scheduler's next block of a channel from
  the restored channel number (`u_corr.u_sched.next_q[25][14]` from `r1_chan[4]`, -0.3 ps).
  The synthesis estimate of the layout misses by 2 ps on the same run. The flat build moves
  by more than the miss between draws and with any change: the RTL before this release's
  correlator changes gave -57.4 ps, at the correlator's dump queue from the tracking unit's
  lock stage, where no endpoint is now among the 200 worst (all above +107 ps). Every unit
  meets on its own, and every layout meets at both corners. Earlier releases made two attempts at the whole build (the tracking
  unit's split products and the squares), and no further RTL change was made for the
  tracking, measurement and FFT paths in this release.
- The flip test finds flips at the window's first and last code period boundary less often:
  35 of 40 and 32 of 40 at 40 dB-Hz, against 318 of 320 at the inner boundaries (`make
  acq-flip-study`). The step across an end boundary is formed with a partial period, and a
  flip a few hundred samples from the window's edge cannot be told from noise at that level.
  With the code wiped one sample off the found delay, it flags 4 (early) and 12 (late) of
  400 windows without a flip, and 8 of 400 windows of noise alone (`make acq-flip-study`). In the 4 ms window of the
  16,384 rate it misses 2 of the 45 dB-Hz flip cases of its unit bench (reported as known by
  `make test-acq-chirp`), and no flip study was run at that rate.
- The chirp stage keeps its own rotation-only CORDIC. With the library CORDIC in its place
  the chirp tests pass bit for bit, but the acquisition unit missed timing by 13.0 ps on the
  dwell's energy sum (`make synth-unit-acq`, an earlier release).
- Two equal tones 200 kHz apart each take one notch, but each notch is pulled 6 to 26 kHz
  toward the other tone, so the pair is suppressed by 11.7 dB against 22.1 dB at 1 MHz apart
  (`make test-ic`, equal_tones). A single tone can engage notch 1 briefly while notch 0 is
  still settling. Sweeps faster than 20 MHz/ms are not tested.
- The soft reset's exception for a job in its handoff step is covered by the unit bench only
  (`make test-acq`); the top-level test host_softrst_jobs runs load jobs. The specification
  gives no cycle at which the abort step ends, and host_softrst assumes two cycles after the
  last result record's response.
- The time transfer's proof (`make formal-meas-pps`) is bounded to 26 cycles, which holds
  about two pulses in flight, and is not an induction. It leaves out the crossings of
  kg_fe_pps, so the FE half of the handover and the report is checked in simulation only,
  and its properties are not run in the simulator. A planted fault in the time queue was
  caught once by hand, and no make target repeats that.
- The scheduler proofs are bounded at depths 16 to 24 (`make formal`). The three rules of
  the start preparation are proved unbounded by induction and, from reset, to depth 24 by
  the hand_back task, which reaches a hand-back. The round-robin order does not judge a
  channel owed a grant for fewer than three cycles (four after a release). The preparation's
  47-cycle bound is not checked.
- `make coverage` was not run whole on this RTL. Its 100-seed runs (target 3 at three
  levels, target 4, the shape monitor, target 1 through the sample path and the acquisition
  unit's 100 + 100) take longer than this release allowed. A run started on the tree before
  this release's changes was stopped in target 1 through the sample path, and its report was
  not made.
- The unit testbenches of the front end, resampler, code generator, FFT engine, tracking
  loops and measurement unit compile no cover file, and the random-start runs of every unit
  stay in the simulator and count no coverage. The host bench's records are formed by the
  testbench, so its hits on the acquisition cover points show only that the host passes such
  records on, and only the top-level `acq_wrap` test searches a real peak at the wrap.
- The time transfer's 1,000 pulses with every edge checked run only in `make
  test-meas-pps-pulses-1000` (122 million core cycles, 401 CPU s), outside `make test`.
  `make test` runs 60 pulses with their edges and 1,000 at the schedule level, where the
  testbench stands in for the FE side.
- A soft reset empties the measurement unit's time queue and drops a pulse in flight without
  a record, as the specification states, and no test drives a soft reset with time records
  queued. A second freeze while a handover still waits would overwrite it, which only the
  spacing rule excludes, so a band count that jumps without a band reset could cause it.
  Marks overrun at the FE side only with an FE clock faster than the nominal one, so only the
  unit testbench's bursts drive that count.
- The steered run (`make pps-steer`, outside `make test`) uses a period of one code period
  (40,920 samples), not the shortest the specification allows, because only then can every
  pulse sit on a code epoch. It took 756.6 CPU s.
- `make equiv-unit-acq` gave no answer within its 1,800-second budget on this release's
  acquisition RTL under a load average of 46, and was not run again. The routed acquisition
  netlist is proved equal to its RTL (`make equiv-pnr-acq`, Layout).
- The FFT engine's layout predates the design rule check in the sign-off, so `make
  pnr-table` finds no marker count for it and exits 2 until `make pnr-fft` is run again. Its
  RTL is unchanged since release 1.0.
- kg_corr_top.v holds 775 lines, mostly instance wiring.
- A stop or reconfigure that names a channel scheduled on the other band is accepted, since
  the command checks refuse only a start of that kind. A reset of the band the command names
  then clears it as missed even while a lane applies it on the channel's own band, and a
  reset of the channel's band leaves it pending. The specification does not say which band
  such a command belongs to.
- The epoch latch section does not say which channels a band reset or an idle band reports
  once the epoch's block has completed and the lanes are serving it. The block then keeps the
  owed set. A reset reports KG_LATCH_BAND_RESET for the owed channels not yet latched and
  nothing for a channel whose start waits for a later block, and a band that goes idle does
  not close the collection, so every owed channel is latched. The block also raises event 3
  when an epoch finds its band in reset, which the events table does not list. The latchscope
  cases of `make test-corr` print these outcomes and check only what every reading shares.
  Before the block completes, and for an epoch that arrives too late, the block follows the
  section's wording: every channel scheduled on the band reports, starts still pending for a
  later block included, and a channel stopped before does not. A late epoch therefore reports
  KG_LATCH_DEADLINE for a channel started after the epoch's block and nothing for one that ran
  through the epoch sample and stopped before the epoch arrived.
- The correlator checker's rule for a late epoch or a dead band (check_latches in
  dv/units/corr/corr_test.py) counts only channels whose start block is at most one past the
  epoch's block and leaves out a channel whose stop waits for the epoch's block, although the
  specification and the block report both. No case checked by that rule has such a channel,
  and the latchscope cases check them with a rule of their own.
- The handoff takes CODE_PERIOD(b), as the acquisition section specifies, so a job whose
  descriptor period differs from it hands off at a code phase formed with CODE_PERIOD(b).
- The sweeps of a CHAN_STATUS clear (`make test-corr`, clear and sticky cases) find the
  cycle in which a clear meets each event from the run itself, within the bounds that the
  register bus timing sets, because the specification gives neither cycle at the ports, and
  no event other than a band reset is driven in the cycle of a channel's start.
- The crossing bounds of syn/kg_unit.sdc and syn/kg_top.sdc name the flat netlist's
  register names, so a hierarchical netlist fails the constraints' check rather than
  matching, and the unit constraints need band 0's pulse logic.
- Synthesis at the small build's sizes warns at about 44 array reads in kg_corr_sched.v,
  kg_corr_mbox.v and kg_corr_latch.v that their index is wider than the array at one band
  and one lane. The small build's top (`make gate-synth`) and the correlator's layout
  (`make pnr-corr`, NB=1, NCH=16, NLANE=1) are synthesized at those sizes, and the record
  does not say from which of their logs the count was read. Each of these indices is forced
  to zero by a parameter select at that size, so none can pass the end, and the strict
  equivalence proofs of the correlator hold, but the arrays are not padded to a power of two
  and the warnings stay.
- The shape monitor's unit testbench forms each tap from the code's ideal triangle, so the
  front end's filtering that the dumps of the detection and false-flag trials should pass
  through is not modelled. The block has no band-limiting filter ahead of the correlator,
  and the DC removal, the 4-bit ring codes, the carrier table and the code sampled at 40
  samples per chip are left out of the generator (dv/README.rst, Shape monitor). Only the
  top-level test `make track-mon-top` plays live samples through the real front end.
- `.ci/run` is not shown to fit its 120 minutes on two cores. `make test` runs every test
  case of the test plan, every corner case and every statistical target's 20 seeds at least
  once. The eight-core run of commit e34fe39 took 1,803 s with its test step at 10,968 CPU
  s and 11,958 CPU s in all, which is at least 100 minutes on two cores, and no two-core run
  was made on this RTL. An earlier eight-core run, with layouts beside it, counted about
  23,000 CPU s for the test step, and a two-core run of the test list (commit 469a1bb, cores
  0 and 1, the other six cores loaded) stopped at the step's 6,000-second time-out after
  11,370 CPU seconds, its whole run 117 minutes with formal at 217 s and the mutants at 776 s. Most of the
  time goes to the single-band top-level tests, about 76 million core cycles, of which each
  live capture on the small build takes 7.2 million for its 16 ms snapshot. The main path
  alone took 1,431 CPU seconds. A capture that fills only the milliseconds a job reads would
  shorten four of them by half, and it is not built. The tests `acq_live`, `track_restart`
  and `track_mailbox` (handoffs into restarted and contended channels, about 18 million core
  cycles each) run only under their own targets (`make acq-live`, `make track-handoff`).
- kg_trk_top.v holds 797 lines, mostly instance wiring.
- A MON_CTRL write that changes B is refused while any channel tracks without a baseline,
  even with the monitor off, so the host sets B before it starts channels. No test drives
  the refusal in the one cycle of a channel's `upd_stop`, and no cover property counts the
  refusal. The rule that an entry's outcome uses the B of its decide step, 27 cycles
  before, is checked by the model test only.
- The shape monitor compares a reconfigure's spacings with every channel's stored spacings
  in two places (64 comparators of 10 bits each at full size), where one read of the
  channel's spacings and one compare would do. The layout at NCH=16 meets its clock with
  them.
- Mutant rows 9, 18, 19, 29, 30, 33, 39, 41 and 44 survive their tests and are proved
  equivalent; `make mutants` runs each one's proof and its control in place of its test
  (dv/mutants/equivalent.tsv). Row 29's proof holds for the scheduler at NCH=4 and NLANE=2
  only, rows 41's and 44's for the shape monitor at four channels, and row 44's rests on x
  propagation being conservative, with the monitor's other undefined bits read as 0. Row 9's
  proof has no control, and row 33's proof relies on the x propagation of the synthesis tool
  being conservative, with the notch's inputs taken as known. Rows 3 and 32 are waived as
  equivalent by reasoning, with no proof run (dv/mutants/waivers.tsv). Row 36 left the table
  with its line, the chirp front's millisecond group test. Rows 46 to 53 were drawn on the
  time transfer's new lines, and row 49, the STATUS field that the time transfer rewrote, is
  caught by `test-meas` rather than by the time transfer's own tests.
- The C/N0 of a start's first window is biased low because its first dump spans only part of
  a code period, and the specification gives the estimate as valid from the second window.
  The short main path read 36.61 dB-Hz against 45 over its first window, equal to the model,
  and 46.58 over its second (the test binary on a band of 1.2 million samples). The first
  window still sets CODE_LOCK and counts towards loss of lock, so with LOSS_WINDOWS = 1 a
  first window alone could stop a channel. Leaving the first dump out of the window, as the
  shape monitor does, would mend it, and is not built.
- The front end's free-clock equivalence proof of the count reset value gave no answer after
  68 minutes on one run (`make test-fe-equiv-clocks`, outside `make test`).
- The front end's equivalence proofs (`make equiv-unit-fe`, `make equiv-pnr-fe`) run with the
  checker's rule against glitches off, because the unit has two clocks, so they leave out
  glitches on clocks and resets and the paths between the clocks. With the rule on, the
  checker gave no answer on the synthesized or the routed netlist. With registers matched
  freely it declines a design of several clocks. With registers paired one to one it found
  RTL registers that synthesis drops or merges without a partner (the unread low bit of the
  AGC's saturation total, the constant top bit of the output flags and others), also where
  synthesis was told to keep registers by name or to keep constant and equal ones. With crossings judged at best
  effort it found the last stage of a reset synchronizer (the gain word's in the synthesized
  netlist, the FIFO write side's in the routed one) without a partner of its own. Each try
  ended in under two minutes.
- The RAM wrappers' two views differ at an address at or past the array's depth (the flop
  view reads x, the macro view zero or a wrapped word); every caller keeps its addresses
  below the depth. The correlator takes the low bits of a channel number as its index, so an
  out-of-range number aliases onto a low channel, and only the mailbox's and the registers'
  refusals keep such a number out. `make test-ram-bound` is not in `make test`.
- The acquisition handoff takes the carrier phase at the snapshot origin as zero, and the
  FFT engine's latency in the large build (4,155 cycles, given in the FFT section and
  checked by `make test-fft-large`) exceeds one transform, so four spectrum slots are used
  per 4,096-point job. A handoff start takes overlay phase 0.
