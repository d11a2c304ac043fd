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
| `make coverage` | Verilator line and branch coverage |
| `make synth`, `make synth-unit-<unit>` | synthesis at the ASAP7 slow corner, figures in build/syn |
| `make pnr-<unit>` | layout of a unit under the OpenROAD flow |
| `make simrate` | simulated core cycles per second of each build's top level |

`.ci/run` installs the Python packages the tests import and runs lint, elab, test and
mutants; a failed target passes only when dv/known_failures.tsv lists it. Which tool runs
each step is given in tools/README.rst. The interface is specified in doc/interface.rst,
the design in doc/design.rst, the review in doc/design_review.rst and the test plan in
doc/test_plan.rst. The register header is sw/include/kg_regs.h.

## Features

- Front end per band: CDC FIFO with gap markers and a true 48-bit sample count, timeline
  generations, raw-code histogram, pulse blanking with hold-off, saturation flag, DC
  removal, AGC loop driving the 6-bit gain word.
- Canceller output stage: requantizer to 4-bit ring codes with a power-tracking scale.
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
  peak and second peak, verification dwell, result records and handoff with exact phase
  propagation.
- Correlator: per-band sample rings, round-robin scheduler with deadline detection, lanes
  of two samples per cycle with five complex taps, context switch in 15 cycles, channel
  mailbox with command and update slots, generations, dump queue and the epoch latch.
- Tracking: FLL-assisted third-order PLL and carrier-aided DLL with a shared CORDIC,
  C/N0 and lock estimators, bit-edge histogram, loss of lock and reacquisition jobs.
- Measurement: periodic and time-mark epochs, latch collection with time-out, records.
- Host: AXI4-Lite registers and interrupts, three DMA record rings with drop counts,
  error stop and restart, snapshot load, soft reset that drains the DMA engine.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| target 1, detection (20 seeds) | >= 98 of 100 | 20 of 20, code phase within one sample | `make test-acq-target1` |
| target 1, false alarms (20 seeds) | <= 1 of 100 | 0 of 20 | `make test-acq-target1` |
| target 1, 100 + 100 trials | >= 98, <= 1 | 99 of 100 detected, 1 of 100 false alarms | `make test-acq-target1-100` |
| target 1, cycles per job | < 800,000 | 642,111 to 645,657 | `make test-acq-target1` |
| target 3, jitter ratio to the formula (2 s, 20 seeds, pooled) | within 25% | 1.09 (35 dB-Hz), 0.99 (40), 1.00 (45) | `make test-trk-jitter` |
| FFT SQNR against double precision | >= 65 dB per transform | 84.6 dB worst (16,384 points) | `make test-fft` |
| correlator context switch | 16 cycles | 15 cycles | `make test-corr` |
| main path at the top level: live L1 samples, capture, search, dwell, handoff, code lock, records | | 68 passed, 0 failed | `make mainpath` |
| target 1 through the top level, snapshots loaded by DMA (20 + 20) | >= 98, <= 1 of 100 | 20 of 20 detected, 0 of 20 false alarms, worst 647,539 cycles | `make target1` |
| simulated core cycles per second, large build | | 18,909 (simulator), 48,524 (Verilator) | `make simrate` |

## Known issues

Each line gives the issue and its reason. Failing make targets are also listed in
dv/known_failures.tsv, which CI reads.

- The canceller's complex LMS notches (with shadow adaptation, freeze and engage, and the
  settle flag) are not built. The notch positions pass samples through, their registers
  read zero, and target 4 is not run. Review rows R5, R6 and R11 have no test.
- The chirp stage (fine Doppler) is not built. Result words 4 and the fine-Doppler flag stay
  zero, target 2 is not run, and review rows R13 (chirp path) and R15 have no test.
- Target 3 is missed at 35 dB-Hz: 19 of 20 seeds are within 25% of the thermal-noise
  formula (seed 19 at 1.35, and its C/N0 estimate 2.9 dB low) in `make test-trk-jitter`,
  97 of 100 in `make test-trk-jitter-all`. 40 and 45 dB-Hz pass every seed. The 200 ms
  end-to-end part of target 3 is not run.
- The formal proofs found four faults in the correlator scheduler, all open:
  a start taken in the cycle a band reset rises stays scheduled on the old timeline; a
  grant in a band-reset cycle is still served; a lane abort uses the lane's previous band
  in the cycle after a grant, so a second channel can be granted into a busy lane; and a
  block completion can hide the previous block for two cycles, so a channel is passed over
  six times instead of at most five. `make formal` ends with 7 passed, 4 failed, and
  runs outside CI.
- Line and branch coverage is 96.9% of lines and 86.5% of branches (`make coverage`,
  from runs on a changing tree, so approximate), against 90% for both. The correlator's
  own testbench does not run under Verilator (its `$sscanf` stimulus reader), so the
  correlator is covered only through the top level (86.1% lines, 65.7% branches). No
  cover point of doc/test_plan.rst is written yet.
- The tracking testbench run under Verilator reports 52 degrees of jitter and a C/N0 of
  zero at 40 and 45 dB-Hz where the simulator run passes; the difference is not explained.
- Timing: every unit meets 2,222 ps by the synthesis tool's layout estimate
  (`make synth-unit-<unit>`), but with ideal clocks the FFT engine (-188 ps), tracking
  (-136 ps), front end (-4.3 ps) and host (-1.4 ps) still miss. The whole top was
  synthesized once (`make synth`, +23 ps estimated, -596 ps ideal, before the later
  pipeline cuts). Only the front end and the host were placed and routed (`make pnr-fe`,
  `make pnr-host`, setup and hold met at both corners), and only the canceller, resampler
  and front end were proved equivalent (`make equiv-unit-<unit>`); the acquisition
  controller's check gave no answer. No gate-level simulation was run. These are release
  steps, not run per landing.
- Mutant rows 9, 18, 19, 29 and 30 survive their tests but are proved equivalent at the
  unit's ports (dv/mutants/equivalent.tsv names each proof).
- The AGC does not hold a dominant tone at the level the front-end section gives: the tone
  peak sits at 8.9 to 10.6 (median 10.0) against level 12 within 1 dB, with no saturation
  (`make test-fe-agc-long`, test agc_tone: 8 passed, 1 failed; not in `make test`).
- The front end's free-clock equivalence proof of the count reset value gave no answer
  after 68 minutes on one run (`make test-fe-equiv-clocks`, outside `make test`).
- Mutant row 3 (host) is waived as equivalent by reasoning: the changed loop bound only
  adds a reset write past the end of an array. No equivalence proof was run for it.
- The correlator's LFSR start-up steps one chip per cycle, so a first service can wait up
  to 10,236 cycles, and many long starts at once cause deadline misses (marked, and the
  channels recover). The overlay phase at a start is always zero.
- The acquisition handoff takes the carrier phase at the snapshot origin as zero, and the
  FFT engine's latency (4,149 cycles) exceeds one transform, so four spectrum slots are
  used per 4,096-point job.
- Measurement record word 11 (code period count at the epoch) is written as zero, because
  the correlator's latch report does not carry it.
- The top-level C++ model does not yet model the front end, resampler, correlator lanes
  or tracking arithmetic bit for bit; those units are checked by their own unit models.
  Dump and measurement ring errors, drops and restart are tested in the host unit test
  only, not at the top level.
