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
| `make lint` | Verilator -Wall and slang on both builds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line RTL mutants of the units listed in dv/mutants/mutants.mk |

`.ci/run` installs the Python packages the tests import and runs lint, elab, test and
mutants. Which tool runs each step is given in tools/README.rst. The interface is specified
in doc/interface.rst, the design in doc/design.rst and the review in doc/design_review.rst.
The register header is sw/include/kg_regs.h.

## Features

## Measured results

No figure has been measured yet.

## Known issues
