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

## Builds

| build | bands | channels | lanes | largest transform | file list |
|---|---|---|---|---|---|
| large | L1, L5 | 64 | 4 | 16,384 | rtl/kg_large.f |
| small | L1 | 16 | 1 | 4,096 | rtl/kg_small.f |

## Use

| command | what it does |
|---|---|
| `make test` | unit and top-level tests (the test command CI runs) |
| `make lint` | Verilator -Wall and slang (its default warnings, as errors) on both builds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line RTL mutants of dv/mutants/mutants.tsv, each against its test |
| `make formal` | SymbiYosys proofs of the job queue and the scheduler |
| `make coverage` | Verilator line, branch and cover-property coverage, merged with the data of `make test` |
| `make synth`, `make synth-unit-<unit>` | synthesis at the ASAP7 slow corner, figures in build/syn |
| `make pnr`, `make pnr-<unit>`, `make pnr-table` | synthesis and layout of every unit, or of one, under the OpenROAD flow at the slow and fast corners, and the table of their reports |
| `make equiv-unit-<unit>`, `make equiv-pnr-<unit>` | equivalence of a unit's synthesized or routed netlist with its RTL |
| `make gate-reset`, `make gate-top` | the small build's synthesized top started from X through reset, and under the register test |
| `make simrate` | simulated core cycles per second of each build's top level |
| `make target1-full`, `make target2-full`, `make target4-full` | the 100-trial runs of targets 1, 2 and 4, outside `make test` |
| `make target4-top20`, `make target4-top-full` | target 4's 20 and 100 trials through the whole top level, outside `make test` |
| `make track-target3`, `make track-handoff`, `make acq-live`, `make model-top-all` | long top-level runs outside `make test`: target 3 over 200 ms, handoffs into restarted and contended channels, a live chirp trial, the model comparisons on the simulator and the small build |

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
  that adapt as their own shadow while released, engage and release with hysteresis, hold on
  flagged samples, flag settling samples and report frequency, depth and state; requantizer
  to 4-bit ring codes with a power-tracking scale.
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
  peak and second peak, verification dwell, chirp stage (code and carrier wipe-off over
  10 ms, CORDIC chirps, three 4,096-point engine passes, outputs read from offset N-1,
  interpolated fine Doppler, data-bit flip detection), result records and handoff with exact
  phase propagation from the fine Doppler.
- Correlator: per-band sample rings, round-robin scheduler with deadline detection, start
  states prepared by an LFSR jump before the first service, lanes of two samples per cycle
  with five complex taps, context switch in 15 cycles, channel mailbox with command and
  update slots, generations, overlay phase at a start, dump queue and the epoch latch with
  the code period count.
- Tracking: FLL-assisted third-order PLL and carrier-aided DLL with a shared CORDIC,
  C/N0 and lock estimators, bit-edge histogram, loss of lock and reacquisition jobs.
- Measurement: periodic and time-mark epochs, latch collection with time-out, records.
- Host: AXI4-Lite registers and interrupts, three DMA record rings with drop counts,
  error stop and restart, snapshot load, soft reset that drains the DMA engine.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| target 1, detection (20 seeds, unit) | >= 98 of 100 | 20 of 20, code phase within one sample | `make test-acq-target1` |
| target 1, false alarms (20 seeds, unit) | <= 1 of 100 | 0 of 20 | `make test-acq-target1` |
| target 1, 100 + 100 trials (unit) | >= 98, <= 1 | 99 of 100 detected, 1 of 100 false alarms | `make test-acq-target1-100` |
| target 1, cycles per job with the chirp stage | < 800,000 | 645,658 to 674,936 (20), 642,112 to 674,936 (100) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 1 through the top level, 16 ms snapshots loaded by DMA, chirp stage on (20 + 20) | >= 98, <= 1 of 100 | 20 of 20 detected, 0 of 20 false alarms, worst 680,027 cycles | `make target1` |
| target 2, fine Doppler RMS error (unit, 20 and 100 trials) | <= 25 Hz | 3.28 Hz (20), 4.30 Hz (99 detections) | `make test-acq-target1`, `make test-acq-target1-100` |
| target 2 through the top level (20 trials) | <= 25 Hz | 15.25 Hz, worst 66.7 Hz (one trial with a false flip flag, see Known issues) | `make target2` |
| chirp path SQNR against SciPy's czt, three passes | >= 60 dB | 75.0 dB worst (10 ms), 82.8 dB (4 ms) | `make test-acq-chirp` |
| target 3, jitter ratio to the formula (2 s, 20 seeds, pooled) | within 25% | 1.09 (35 dB-Hz), 0.99 (40), 1.00 (45) | `make test-trk-jitter` |
| target 3 end to end, 200 ms, 8 channels per level, pooled | within 25% | 1.02 (35 dB-Hz), 1.24 (40), 1.21 (45) | `make track-target3` |
| target 4, notch settling after the tone's onset (20 trials, model canceller) | <= 2 ms | 0.072 to 0.098 ms | `make target4` |
| target 4, detection with the tone (20 trials, model front end, RTL search) | >= 95 of 100 | 0 of 20 within one sample (14 detections 97 to 975 samples off) | `make target4` |
| target 4, trial 1 through the whole top against the model | agreement | result word by word, notch and requantizer registers, gain timing; settle 0.094 ms (polled) | `make target4-top` |
| notch settling for a 40 dB tone that appears after 5 ms of noise | <= 2 ms | 0.29 ms (11,996 samples), residue 5.6 dB over the floor | `make notch` (notch_late) |
| FFT SQNR against double precision | >= 65 dB per transform | 84.6 dB worst (16,384 points) | `make test-fft` |
| correlator context switch, also into a first service | 16 cycles | 15 cycles | `make test-corr` |
| 64 starts in one block | no deadline miss | none on both bands | `make track` (track_starts) |
| simulated core cycles per second, large build | | 18,909 (simulator), 48,524 (Verilator), measured before this release's units were added | `make simrate` |

Setup slack with ideal clocks at the slow corner, against the 2,222 ps core period, per unit
(`make synth-unit-<unit>`): front end +471 ps, canceller +21.5 ps, code generator +93 ps,
acquisition +2.5 ps, tracking +38.6 ps, measurement +18.9 ps, host +62.2 ps, FFT engine
-56.9 ps and correlator -95.2 ps. The resampler's figure was not measured again in this
release. The whole large build (`make synth`, before the last correlator timing changes):
815,420 cells, -445.4 ps with ideal clocks (every one of the 1,000 worst endpoints in the
correlator), +20 ps by the synthesis tool's layout estimate.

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
| meas | full (NB=2, NCH=64) | 10,708 | 1,451.6 | 50.6% | +259.8 ps | +32.6 ps | +803.8 ps | +17.4 ps | 10,559 of 10,559 | 0 | proved |
| host | full | 53,904 | 7,114.3 | 53.7% | +686.7 ps | +44.0 ps | +1,237.0 ps | +20.9 ps | 54,450 of 54,450 | 0 | no answer (Known issues) |
| fe | full (one band) | 11,682 | 1,634.2 | 47.9% | +680.4 ps | +51.7 ps | +1,278.0 ps | +16.1 ps | 11,280 of 11,280 | 0 | proved |
| rs | full (NB=2, 16,384 points) | 27,893 | 30,023.9 | 46.0% | +326.0 ps | +42.1 ps | +958.7 ps | +15.5 ps | 22,932 of 22,932 | 0 | proved |
| trk | NCH=16 | 58,617 | 9,068.7 | 48.5% | +315.6 ps | +44.8 ps | +628.8 ps | +12.1 ps | 59,246 of 59,246 | 0 | no answer (Known issues) |
| ic | full (one band) | 37,659 | 5,539.5 | 47.7% | +343.9 ps | +56.8 ps | +951.4 ps | +19.2 ps | 40,682 of 40,682 | 0 | proved |
| cg | NLANE=1 | not routed clean (Known issues) | | | | | | | | 331 | not run |
| fft | 4,096 points | not routed (Known issues) | | | | | | | | 1,340 | not run |
| acq | NB=1, NCH=16, 4,096 points | not routed (Known issues) | | | | | | | | 17,830 when stopped | not run |
| corr | NB=1, NCH=16, NLANE=1 | not laid out | | | | | | | | | not run |

The host synthesizes to 39,464 cells (`make synth-unit-host`) and is laid out whole. At
their full sizes the tracking unit synthesizes to 51,066 cells and the code generator to
99,035 (`make synth-unit-<unit>`). At the sizes laid out (`make pnr-<unit>`) the tracking
unit has 49,250 cells, the code generator 71,305, the FFT engine 233,369 and the
acquisition controller 112,372, and the correlator 86,159 by `make synth-unit-corr` run with
the parameters of its layout. The code generator stays past 40,000 cells at one lane
because its 64 descriptors of 256 bits are held in registers. The equivalence proofs are
`make equiv-pnr-<unit>`.

The small build's synthesized top (`make gate-synth`, 636,705 cells) passes the register
test of the top-level testbench (`make gate-top`, 874 checks). Started from X with no
initial values and timing checks off (`make gate-reset`), it drives no bus valid or ready
in reset, every control output (epoch pulse, interrupt, gain word, AXI valids and readies)
is known in each of the 400 cycles after release, and the gain word reads 32.

## Known issues

Each line gives the issue and its reason. Failing make targets are also listed in
dv/known_failures.tsv, which CI reads.

- Target 4 is missed: in the 20 trials of `make target4` every notch settled within 0.098 ms
  of the tone's onset, but no trial detected the satellite within one sample of its code
  phase. 14 trials detected a peak elsewhere, most often 624 to 632 or 883 samples off, and
  6 detected nothing. The figure comes from snapshots formed by the front-end, canceller and
  resampler models and searched by the RTL; `make target4-top` shows on trial 1 that the RTL
  path gives the models' result word for word. The architecture expects this at 4-bit
  samples, because a tone 40 dB above the noise no longer lets the noise dither the
  quantizer (review row R11). The 100 trials of `make target4-full` and the whole-top runs
  `make target4-top20` and `make target4-top-full` were not run in this release.
- Target 3 is missed at 35 dB-Hz: 19 of 20 seeds are within 25% of the thermal-noise
  formula (seed 19 at 1.35, its C/N0 estimate 32.14 dB-Hz) in `make test-trk-jitter`,
  97 of 100 in `make test-trk-jitter-all`. `make trk-jitter-study` gives the same figures
  with an exact arctangent and a pooled 0.999 with a linear discriminator, so the excess
  comes from the arctangent discriminator at a 5 dB dump SNR, not from the fixed-point
  arithmetic. The C/N0 estimator reads 0.22 dB low on average at 35 dB-Hz.
- `make track-target3` (200 ms end to end, outside `make test` for its 90 million cycles)
  meets the jitter figure, but one of its own checks fails: one channel's C/N0 estimate
  read 30.8 dB-Hz at 35 dB-Hz against a 3 dB bound. The run used the correlator from
  before its start-up and word 11 changes and was not repeated. The 40 and 45 dB-Hz ratios
  lie near the 25% limit.
- Timing: with ideal clocks the FFT engine misses by 56.9 ps after six attempts and the
  correlator by 95.2 ps (`make synth-unit-fft`, `make synth-unit-corr`), and the whole top
  misses by 445 ps in the correlator. The canceller and acquisition margins (+21.5 and
  +2.5 ps) moved by tens of picoseconds between runs. Layout figures are given under Layout.
- The code generator's layout (`make pnr-cg`, one lane, 71,305 cells) does not route clean.
  With 2 um macro halos the router left 331 violations, spacing faults and shorts on M4,
  every one within 1 um of the four register-file macros, and extraction refused the layout
  for its 51 shorts, so there is no sign-off slack. The global-route estimate was +370.8 ps
  setup and +20.9 ps hold. A second attempt with 5 um halos left 348 violations, so the
  halos stay at 2 um.
- The FFT engine's layout (`make pnr-fft`, 4,096 points) stopped in detailed routing with
  1,340 violations and unrouted nets, 1,276 of the 1,284 listed within 1 um of its 28
  register-file macros. The global-route estimate was +427.3 ps setup and +8.1 ps hold. The
  acquisition controller's layout (`make pnr-acq`, 176 register-file macros) still had
  17,830 violations after three router iterations and was stopped, with +104.8 ps setup
  and +0.8 ps hold by the global-route estimate. Each of the two was tried once. The
  correlator was not laid out, for lack of time.
- The host's equivalence proofs give no answer (exit 2, `make equiv-pnr-host` and
  `make equiv-unit-host`): the checker's control rule finds no partner in the RTL for the
  soft reset request register (u_soft_rst.soft_req), which drives the engine reset through
  rst_n & ~soft_req. One run of the checker on the routed netlist with the control rule off
  proved it equal, but that leaves glitches on the engine reset unchecked.
- The tracking unit's equivalence proof (`make equiv-pnr-trk`, 16 channels) gave no answer
  within its 1,800 s budget, and neither did one run on its synthesized netlist.
- The chirp stage's data-bit flip test flags a flip on a window without one when the
  wipe-off delay is one sample off at 40 dB-Hz (target 1 trial 14 through the top level, fine
  Doppler 3,133 Hz against 3,200), as its specification gives, and pure-noise windows can be
  flagged. The C++ model has no chirp stage, so the top-level chirp tests judge word 4 and
  the flip flag against the truth; the unit bench compares them bit for bit with a Python
  model.
- Two CW tones of equal power engage neither notch with the reset thresholds (depth about
  4 against ENGAGE 6); tones 6 dB apart are taken one by each notch (`make test-ic`).
  Sweeps faster than 20 MHz/ms are not tested.
- The formal scheduler proofs pass at depth 20 (`make formal-corr`), but they hold the
  start preparation done, so its wait and hand-back are checked only by the unit tests, and
  `make formal-planted` was not run after the scheduler changes. Formal runs outside CI.
- Line and branch coverage was last measured before this release at 96.9% of lines and
  86.5% of branches (`make coverage`), against 90% for both, and was not measured again.
  33 cover properties are written on the top-level ports and the host interface boundary
  (doc/test_plan.rst); the other cover points of the test plan, among them the requirements'
  corner cases inside the units, are not written yet. `make coverage` was not run in full,
  so whether every cover property is hit is not known. The correlator's testbench now runs
  in Verilator (`make test-corr-verilator`).
- Files past about 600 lines: kg_acq_ctrl.v (782), kg_acq_feed.v (702), kg_corr_sched.v
  (799), kg_corr_top.v (763, mostly instance wiring) and kg_corr_lane.v (752).
- A soft reset resets the acquisition controller, so queued jobs and an abandoned load end
  without a result, contrary to one result per job; the specification does not say so yet.
- Mutant rows 9, 18, 19, 29 and 30 survive their tests but are proved equivalent at the
  unit's ports (dv/mutants/equivalent.tsv names each proof). Rows 3 and 32 are waived as
  equivalent by reasoning (dv/mutants/waivers.tsv), with no proof run. Rows 33 and 35
  (notch) and 39 (lane) also survive: each changes the reset value of a register that is
  cleared or written before it is read, but their equivalence proofs at the notch and lane
  ports had not finished, so `make mutants` fails.
- CI is not expected to finish within 120 minutes on two cores: the 160 target 1 and 80
  target 4 trials that `make coverage` adds past `make test`'s 20 take about 11,200 CPU
  seconds (48 and 44.5 s a trial), and a clean coverage build of the small top level had
  taken over 1,500 CPU seconds without finishing when it was measured. The whole of `.ci/run` has not been timed; its log prints every step's and
  run's CPU time. `test-trk-jitter` still runs its seeds under `xargs -P` beside the other
  jobs of `make -j`.
- The front end's free-clock equivalence proof of the count reset value gave no answer
  after 68 minutes on one run (`make test-fe-equiv-clocks`, outside `make test`).
- The acquisition handoff takes the carrier phase at the snapshot origin as zero, and the
  FFT engine's latency (4,149 cycles) exceeds one transform, so four spectrum slots are
  used per 4,096-point job. A handoff start takes overlay phase 0.
