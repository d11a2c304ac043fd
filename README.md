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
```

## Release 1.0

This is release 1.0. Both builds hold every unit and feature of the specification at the
top level, and every unit is laid out clean at the slow and fast corners (Layout). The
measured results below name the make target that measured each figure, and the known
issues list every missed target or check with its figure and reason: target 4's detection
under the tone, target 3's jitter at 35 dB-Hz on one seed in 20 and two low C/N0 readings
end to end, the correlator's and the whole build's ideal-clock slack, the gate-level main
path that did not finish, and coverage not measured again after the last test changes. No
known fault corrupts data or hangs the block.

## Builds

| build | bands | channels | lanes | largest transform | file list |
|---|---|---|---|---|---|
| large | L1, L5 | 64 | 4 | 16,384 | rtl/kg_large.f |
| small | L1 | 16 | 1 | 4,096 | rtl/kg_small.f |

## Use

| command | what it does |
|---|---|
| `make test` | the unit testbenches in Verilator with coverage, and each top-level test once per build (the test command CI runs); `make test-<unit>` runs one unit testbench in the simulator |
| `make lint` | Verilator -Wall and slang (its default warnings, as errors) on both builds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line RTL mutants of dv/mutants/mutants.tsv, each against its test |
| `make formal` | SymbiYosys proofs of the job queue and the scheduler |
| `make coverage`, `make coverage-report` | `make test` and the 100-seed trials of targets 1 to 4, then line, branch and cover-property coverage; the report alone judges the data `make test` left (CI's coverage step) |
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

`.ci/run` installs the system and Python packages the tests use and runs lint, elab,
`make test`, coverage, formal and mutants, each under `make -k` with a time-out. A failed
target passes only when dv/known_failures.tsv lists it. The log ends with the wall and CPU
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
- Canceller: two cascaded complex LMS notches per band (one-pole, one-zero, normalized step)
  that adapt as their own shadow while released, the second on the shadow output of the
  first, so that two tones of equal power are taken one by each. A notch engages and
  releases with hysteresis on what its filter removes against the residual floor of the
  cascade, holds on flagged samples, flags settling samples and reports frequency, depth
  and state. A requantizer gives 4-bit ring codes with a power-tracking scale.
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
  circular correlation over Doppler bins, non-coherent sums, CFAR test without a divider,
  refusal of a peak in a bin raised by interference, peak and second peak, verification
  dwell, chirp stage (code and carrier wipe-off over 10 ms, CORDIC chirps, three 4,096-point
  engine passes, outputs read from offset N-1, interpolated fine Doppler, data-bit flip
  detection against the mean millisecond step), result records and handoff with exact
  phase propagation from the fine Doppler. Every accepted job yields one result, a soft
  reset included.
- Correlator: per-band sample rings, round-robin scheduler with deadline detection, start
  states prepared by an LFSR jump before the first service, lanes of two samples per cycle
  with five complex taps, context switch in 15 cycles, channel mailbox with command and
  update slots, generations, overlay phase at a start, dump queue and the epoch latch with
  the code period count.
- Tracking: FLL-assisted third-order PLL and carrier-aided DLL with a shared CORDIC,
  C/N0 and lock estimators, bit-edge histogram, loss of lock and reacquisition jobs.
- Measurement: periodic and time-mark epochs, latch collection with time-out, records.
- Host: AXI4-Lite registers and interrupts, three DMA record rings with drop counts,
  error stop and restart, snapshot load, soft reset that first ends every accepted job with
  its result and then drains the DMA engine.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| target 1, detection (20 seeds, unit) | >= 98 of 100 | 20 of 20, code phase within one sample | `make test-acq-target1` |
| target 1, false alarms (20 seeds, unit) | <= 1 of 100 | 0 of 20 | `make test-acq-target1` |
| target 1, 100 + 100 trials (unit) | >= 98, <= 1 | 99 of 100 detected, 1 of 100 false alarms | `make test-acq-target1-100` |
| target 1, cycles per job with the chirp stage | < 800,000 | 645,676 to 675,062 (20), 642,112 to 675,032 (100, earlier release of the chirp stage) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 1 through the top level, 16 ms snapshots loaded by DMA, chirp stage on (20 + 20, large build) | >= 98, <= 1 of 100 | 20 of 20 detected, 0 of 20 false alarms, worst 680,153 cycles, every result word by word against the model | `make target1` |
| target 2, fine Doppler RMS error (unit, 20 and 100 trials) | <= 25 Hz | 3.28 Hz, largest 6.37 Hz (20), 4.30 Hz (99 detections, earlier release of the chirp stage) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 2 through the top level (20 trials) | <= 25 Hz | 3.19 Hz, worst 5.96 Hz, no flip flagged | `make target2` |
| chirp flip test on windows without a flip, wiped at the job's delay and one sample either side (99 detected trials) | | 0 of 297 windows flagged, closest at 0.75 of the threshold | `make acq-flip-margin` |
| chirp path SQNR against SciPy's czt, three passes | >= 60 dB | 74.6 dB worst (10 ms), 82.9 dB (4 ms) | `make test-acq-chirp` |
| target 3, jitter ratio to the formula (2 s, 20 seeds, pooled) | within 25% | 1.09 (35 dB-Hz), 0.99 (40), 1.00 (45) | `make test-trk-jitter` |
| target 3 end to end, 200 ms of live L1 samples, 12 satellites, 4 channels per level, pooled (small build) | within 25% | 0.886 (35 dB-Hz), 0.953 (40), 0.941 (45); two C/N0 checks at 35 dB-Hz fail (Known issues) | `make track-target3 DV_TRACK_T3_BUILD=small` |
| target 4, notch settling after the tone's onset (20 trials, model canceller) | <= 2 ms | 0.076 ms worst | `make target4` |
| target 4, detection with the tone (20 trials, model front end, RTL search on the small build) | >= 95 of 100 | 0 of 20 within one sample, none elsewhere | `make target4` |
| target 4, detections away from the satellite (100 model trials) | none | 0 of 100; every peak raised by the tone (100 of 100) refused as interference | `make acq-tone-search` |
| target 4, the satellite's post-correlation loss under the tone (20 model trials) | | 15.0 dB with the AGC at its reset values | `make acq-tone-loss` |
| target 4, trial 1 through the whole top against the model (small build) | agreement | result word by word, notch and requantizer registers, gain timing; settle 0.058 ms (polled) | `make target4-top` |
| two tones of equal power, together 40 dB over the noise, settling of both notches (small build) | <= 2 ms | 0.070 ms (1 MHz apart), 0.070 ms (200 kHz apart) | `make notch` (notch_tones_1m, notch_tones_200k) |
| notch settling for a 40 dB tone that appears after 5 ms of noise (small build) | <= 2 ms | 0.27 ms (11,081 samples), residue 5.8 dB over the floor | `make notch` (notch_late) |
| one result per job across soft resets (26 soft resets over random jobs, each build) | every tag once | each of 141 and 152 tags in exactly one record, 120 and 122 of them with status 7, and every job of a full queue (33) | `make test` (host_softrst_jobs) |
| FFT SQNR against double precision | >= 65 dB per transform | 84.6 dB worst (16,384 points) | `make test-fft` |
| correlator context switch, also into a first service | 16 cycles | 15 cycles | `make test-corr` |
| 64 starts in one block | no deadline miss | none on both bands | `make track` (track_starts) |
| simulated core cycles per second in the simulator, large and small build | | 10,965 and 14,159, measured while other jobs ran on the machine | `make simrate` |
| line and branch coverage of the RTL, both builds, over the Verilator runs of `make test` | >= 90% each | 98.8% of lines, 98.9% of branches; 38 of 46 cover points hit (Known issues) | `make coverage-report` after `make test` |
| one-line RTL mutants | every mutant killed, proved equivalent or waived | 26 killed, 7 proved equivalent, 2 waived (the two waivers allowed) | `make mutants` |
| formal checks: job queue, scheduler with the start preparation | pass | 13 of 13 | `make formal` |
| `.ci/run` on two cores | <= 120 min | 90 min (5,411 s wall, 10,371 CPU s) | `.ci/run` under `taskset -c 0,1` |

Setup slack with ideal clocks at the slow corner, against the 2,222 ps core period, per unit
(`make synth-unit-<unit>`): front end +471.3 ps, canceller +133.0 ps, resampler +29.1 ps,
code generator +93.0 ps, FFT engine +155.7 ps, acquisition +3.8 ps (after the flip test's steps were widened), correlator -137.1 ps,
tracking +38.6 ps, measurement +18.9 ps and host +319.2 ps. The whole large build (`make synth`): 865,728 cells and
-160.3 ps with ideal clocks. Its worst paths are the tracking discriminator's state sum
(-160.3 ps, a 30-bit carry chain behind a register of fan-out 29), the correlator lanes'
carrier NCO low word (-140.1 ps) and the measurement unit's epoch index into the
correlator's epoch latch (-111.2 ps). The synthesis tool's layout estimate meets the clock
by 3.9 ps.

### Layout

Each unit is synthesized and laid out on its own by `make pnr-<unit>` from syn/config.mk and
syn/kg_unit.sdc: the 2,222 ps core clock, the 24,438 ps sample clock of the front end,
and on every port a maximum delay of 30% and a minimum delay of 5% of its clock's period.
Slack is read on extracted parasitics at the slow (WC) and fast (BC) corners. A unit past
40,000 cells is laid out at a reduced size. The figures below are those of `make pnr-table`
(syn/pnr_table.py). Cells are the placed standard cells and macros without fill, and area
is in square micrometres.

| unit | size laid out | cells | area | utilization | setup WC | hold WC | setup BC | hold BC | routed nets | router DRC | routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|
| fe | full (one band) | 11,682 | 1,634.2 | 47.9% | +680.4 ps | +51.7 ps | +1,278.0 ps | +16.1 ps | 11,280 of 11,280 | 0 | proved |
| ic | full (one band) | 38,391 | 5,620.4 | 47.9% | +196.6 ps | +51.4 ps | +889.3 ps | +19.8 ps | 41,392 of 41,392 | 0 | proved |
| rs | full (NB=2, 16,384 points) | 27,547 | 29,995.5 | 45.9% | +314.0 ps | +42.1 ps | +957.2 ps | +15.6 ps | 22,586 of 22,586 | 0 | proved |
| cg | NLANE=1 | 98,368 | 13,842.2 | 53.2% | +324.4 ps | +65.4 ps | +962.8 ps | +20.1 ps | 95,851 of 95,851 | 0 | proved against the RTL laid out, an x of the RTL taken as any value (Known issues) |
| fft | 4,096 points | 259,121 | 40,952.6 | 47.0% | +434.9 ps | +51.9 ps | +1,142.1 ps | +10.7 ps | 277,543 of 277,543 | 0 | proved against the RTL laid out, an x of the RTL taken as any value (Known issues) |
| acq | NB=1, NCH=16, 4,096 points | 172,468 | 69,530.7 | 47.5% | +173.3 ps | +25.9 ps | +591.9 ps | +5.2 ps | 176,867 of 176,867 | 0 | proved against the RTL laid out, an x of the RTL taken as any value (Known issues) |
| corr | NB=1, NCH=16, NLANE=1 | 116,351 | 20,717.6 | 50.5% | +241.7 ps | +40.9 ps | +927.8 ps | +9.7 ps | 113,690 of 113,690 | 0 | proved against the RTL laid out, an x of the RTL taken as any value (Known issues) |
| trk | NCH=16 | 59,268 | 9,118.5 | 48.7% | +325.3 ps | +51.9 ps | +638.8 ps | +5.9 ps | 59,531 of 59,531 | 0 | proved, an x of the RTL taken as any value (Known issues) |
| meas | full (NB=2, NCH=64) | 10,708 | 1,451.6 | 50.6% | +259.8 ps | +32.6 ps | +803.8 ps | +17.4 ps | 10,559 of 10,559 | 0 | proved |
| host | full | 54,484 | 7,173.9 | 54.1% | +679.0 ps | +43.6 ps | +1,210.9 ps | +23.1 ps | 55,031 of 55,031 | 0 | proved |

The host synthesizes to 39,464 cells (`make synth-unit-host`) and is laid out whole. At
their full sizes the tracking unit synthesizes to 51,066 cells and the code generator to
99,035 (`make synth-unit-<unit>`). At the sizes laid out (`make pnr-<unit>`) the tracking
unit has 49,250 cells, the code generator 71,305, the FFT engine 233,369, the acquisition
controller 116,273 and the correlator 86,434 after synthesis. The code generator stays past
40,000 cells at one lane because its 64 descriptors of 256 bits are held in registers. The
layout blocks M5 along each register-file macro's signal pins (syn/pnr_macro_pins.tcl),
because an access via dropped on a pin reaches the macro's own M4 supply rail. The
equivalence proofs are `make equiv-pnr-<unit>`. The layouts of cg, fft, acq and corr were
made before this release's changes to the code generator's overlay length, the
correlator's chip step module and the acquisition job check and flip test widths, and
those of the other units on the current RTL of each unit.

The small build's synthesized top (`make gate-synth`, 641,505 cells) passes the register
test of the top-level testbench (`make gate-top`, 874 checks). Started from X with no
initial values and timing checks off (`make gate-reset`), it drives no bus valid or ready
in reset, every control output (epoch pulse, interrupt, gain word, AXI valids and readies)
is known in each of the 400 cycles after release, and the gain word reads 32.

## Known issues

Each line gives the issue and its reason. Failing make targets are also listed in
dv/known_failures.tsv, which CI reads.

- Target 4 is missed: in the 20 trials of `make target4` every notch settled within 0.098 ms
  of the tone's onset, but no trial detected the satellite within one sample of its code
  phase. The satellite's post-correlation SNR under the tone is 15.0 dB below that of the
  same trials without it (`make acq-tone-loss`). The loss falls to 9.4 to 12.1 dB only where
  the tone's peak lands on one of the converter's decision levels, each about 2% wide
  against a 6% gain step, so no AGC level holds the tone there and the AGC keeps its reset
  values. The architecture expects this at 4-bit samples, because a tone 40 dB above the
  noise no longer lets the noise dither the quantizer (review row R11). The figure comes
  from snapshots formed by the front-end, canceller and resampler models and searched by
  the RTL; `make target4-top` shows on trial 1 that the RTL path gives the models' result
  word for word. The 100 trials of `make target4-full` and the whole-top runs `make
  target4-top20` and `make target4-top-full` were not run in this release.
- A tone whose peak reaches full scale leaves no satellite signal, because saturated
  samples pass the notches unfiltered (`make acq-tone-loss`, tone peak 1.0 to 2.0 times full
  scale).
- The bin refusal compares a peak's bin with the quietest bin. In a search of few bins that a
  tone raises alike, the tone's peak is kept and goes to the dwell (the five-bin tone_kept
  case of `make test-acq`). A satellite whose own bin is raised by the tone is not detected,
  and no peak of another bin is searched in its place.
- Through the modelled front end and resampler without a tone, 72 of 100 satellite peaks of
  the target 1 case stand within one sample at three quarters of the CFAR factor or above
  (`make acq-tone-search`), fewer than with the ideal snapshots of the target 1 trials; the
  target 1 figures come from snapshots written by the generator.
- Target 3 is missed at 35 dB-Hz: 19 of 20 seeds are within 25% of the thermal-noise
  formula (seed 19 at 1.35, its C/N0 estimate 32.14 dB-Hz) in `make test-trk-jitter`,
  97 of 100 in `make test-trk-jitter-all`. `make trk-jitter-study` gives the same figures
  with an exact arctangent and a pooled 0.999 with a linear discriminator, so the excess
  comes from the arctangent discriminator at a 5 dB dump SNR, not from the fixed-point
  arithmetic. The C/N0 estimator reads 0.22 dB low on average at 35 dB-Hz.
- Target 3 end to end (`make track-target3 DV_TRACK_T3_BUILD=small`, 12 satellites over
  200 ms) meets its jitter criterion at every level, but two of the four channels at
  35 dB-Hz, those of the largest Dopplers (PRN 1 at -5,000 Hz and PRN 10 at +4,750 Hz),
  read C/N0 estimates of 30.0 and 31.0 dB-Hz against the test's 3 dB bound and leave
  CODE_LOCK clear while PHASE_LOCK is set; the cause was not found. The run on the large
  build stopped at its 7,200 s time-out at 180 of 200 ms while the machine was loaded, so
  the figures are from the small build, which tracks the 12 satellites on L1 with the same
  correlator and tracking RTL. The earlier list of 24 satellites 337 Hz apart gave 1.02,
  1.24 and 1.21, from the codes' cross-correlation lines inside the loop's bandwidth, as
  `make track-target3-xcorr` predicts; the make target now holds the 12-satellite list.
- Timing: the correlator misses by 137.1 ps with ideal clocks (`make synth-unit-corr`) on
  the lane code generator's path from the chip counter through the code-memory address
  adder and word hit to the chip advance enable (fan-out 58) into the LFSR state, after two
  attempts. The same lane RTL gave -92.0 ps before the scheduler's status logic moved to its
  own module and -101.9 ps before the chip step was shared, and the best run was -83.0 ps.
  The whole large build misses by 160.3 ps (`make synth`, paths above, measured before
  these changes). Results of similar RTL moved by tens and up to 200 ps between synthesis
  runs.
- The routed netlists of cg (one lane), fft (4,096 points), acq (NB=1, NCH=16) and corr
  (NB=1, NCH=16, NLANE=1) are proved equal to the RTL they were laid out from (`make
  equiv-pnr-<unit>` with RTL_DIR at that RTL), which predates this release's changes to the
  code generator's overlay length, the correlator's chip step and scheduler split, and the
  acquisition job check and flip test widths. The current RTL of cg, corr and acq is proved
  as a synthesized netlist at the layout's parameters (`make equiv-unit-<unit>`), corr
  before its scheduler split. The proofs of cg, fft, acq, corr and trk take an x of the RTL
  as any value where the synthesis findings name it, so they do not judge the netlist where
  the RTL reads past the end of an array, and those reads were not all checked for
  reachability.
- The tracking unit's proofs (`make equiv-unit-trk`, 64 channels, and `make
  equiv-pnr-trk`, 16 channels) pass only with an x of the RTL taken as any value, where
  the synthesis findings name it: the bit-edge histogram is read at a bin index that can
  pass the end of its state word (kg_trk_lock.v), and the RAM wrappers select a row and lane
  past the end of a row. meas, fe, rs, ic and host are proved with the strict rule.
- The gate-level main path (`make gate-mainpath`, about 11 million core cycles) has not
  passed: the netlist simulates about 1,081 core cycles per second (`make gate-simrate`),
  about 2.8 hours for the test, and the one run, on the netlist synthesized from the tree
  before this release's correlator, code generator and acquisition changes, was stopped
  unfinished after 2 hours 15 minutes when this release was cut. The gate-level runs that
  passed are the register test (`make gate-top`) and the reset from X (`make gate-reset`).
- The chirp stage's flip test flags 13 of 400 noise-only windows at 40 dB-Hz, and 340 of
  400 windows whose data bit flips at a code period 1,000 samples into a millisecond
  (`make acq-flip-study`).
- The chirp stage keeps its own rotation-only CORDIC. With the library CORDIC in its place
  the chirp tests pass bit for bit, but the acquisition unit misses timing by 13.0 ps on the
  dwell's energy sum (`make synth-unit-acq`).
- Two equal tones 200 kHz apart each take one notch, but each notch is pulled 6 to 26 kHz
  toward the other tone, so the pair is suppressed by 11.7 dB against 22.1 dB at 1 MHz
  apart (`make test-ic`, equal_tones). A single tone can engage notch 1 briefly while notch
  0 is still settling. Sweeps faster than 20 MHz/ms are not tested.
- The soft reset's exception for a job in its handoff step is covered by the unit bench
  only (`make test-acq`); the top-level test host_softrst_jobs runs load jobs. The
  specification gives no cycle at which the abort step ends, and host_softrst assumes two
  cycles after the last result record's response.
- The model's bin refusal has no second implementation in NumPy; it is checked against the
  RTL only (acq_refusal, target 1, job).
- The scheduler proofs are bounded at depths 16 to 24 (`make formal`); the three rules of
  the start preparation are proved unbounded by induction. Hand-backs and restarts lie past
  the bounded depths and are checked by the induction rules and the simulator runs. The
  preparation's 47-cycle bound is not checked. `make formal-planted`, run on the current
  scheduler, has the proofs fail on 8 of its 10 planted faults and the simulator runs on
  all 10: sched_round_robin passes its bounded proof, and the prep induction gives no
  answer on sched_hand_back, so `make formal-planted` fails on sched_round_robin.
- Coverage over the Verilator runs of `make test` (20 seeds of each statistical target; CI's
  coverage step, `make coverage-report`) is 98.8% of lines and 98.9% of branches of the RTL
  of both builds, measured on the tree before the last test changes of this release. In
  that run 38 of the 46 cover points were hit. Since then top_read_after_reset was corrected
  to the first cycle an AXI master may present an access, and the resets, host_live and
  corners tests were extended for the access after each front-end reset, DECERR on the dump
  ring and SLVERR on the measurement ring, a load error and a capture on a silent band.
  Each of those tests was run alone and its points were seen hit, but no whole `make test`
  and report has run on this tree, so `make coverage-report` stays listed. `make coverage`
  with the 100-seed trials of targets 1 to 4 was not run whole. The unit testbenches compile
  no cover file, and their random-start runs stay in the simulator and count no coverage.
- kg_corr_top.v holds 763 lines, mostly instance wiring.
- Mutant rows 9, 18, 19, 29, 30, 33 and 39 survive their tests and are proved equivalent;
  `make mutants` runs each one's proof and its control in place of its test
  (dv/mutants/equivalent.tsv). Row 29's proof holds for the scheduler at NCH=4 and NLANE=2
  only, row 9's proof has no control, and row 33's proof relies on the x propagation of
  the synthesis tool being conservative, with the notch's inputs taken as known. Rows 3 and
  32 are waived as equivalent by reasoning, with no proof run (dv/mutants/waivers.tsv).
  The unit testbenches finish their checks after a first failure, so a killed row still
  runs its bench to the end.
- `.ci/run` was timed whole on two cores only (90 minutes, dv/README.rst, on the tree before
  the last test and document changes), not on eight. Its test step failed there on
  `dv-model`, a make variable name taken twice, which was fixed and run again alone. The
  acquisition unit bench is the longest unit run in Verilator (782 CPU seconds for its two
  builds and runs).
- The front end's free-clock equivalence proof of the count reset value gave no answer
  after 68 minutes on one run (`make test-fe-equiv-clocks`, outside `make test`).
- The acquisition handoff takes the carrier phase at the snapshot origin as zero, and the
  FFT engine's latency (4,155 cycles) exceeds one transform, so four spectrum slots are
  used per 4,096-point job. A handoff start takes overlay phase 0.
