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

## Known issues
