=====================
Kriens-GNSS interface
=====================

Kriens-GNSS is one core clock domain fed by one front-end clock domain per band. The host
reaches it through a 32-bit AXI4-Lite port, and it writes its records to memory through a
128-bit AXI4 master. Both AXI interfaces are synchronous to the core clock and share the
core reset. This document specifies what is seen at the ports and in the registers. The
units' own registers and arithmetic are given in the unit sections at the end.

Builds
======

Both builds come from the same RTL. The build is selected by the include path of the file
list (``rtl/include/large`` or ``rtl/include/small``).

============================  ===========  ===========
figure                        large        small
============================  ===========  ===========
bands (band 0 is L1)          2            1
channels                      64           16
correlator lanes              4            1
largest transform             16,384       4,096
acquisition rates             4.096 and    4.096 Msps
                              16.384 Msps
============================  ===========  ===========

Ports
=====

Band ports are vectors sized by the band count NB. Bits ``[b*W +: W]`` belong to band b.

===============  =====  ============  ============  ===========================================
port             dir    width         clock         description
===============  =====  ============  ============  ===========================================
clk              in     1             core          core clock, 450.12 MHz
rst_n            in     1             async         core reset, active low, also ARESETn of
                                                    both AXI interfaces
fe_clk           in     NB            own           sample clock of each band
fe_rst_n         in     NB            async         front-end reset of each band, active low
fe_valid         in     NB            fe_clk[b]     the I and Q codes hold a sample
fe_i, fe_q       in     4 NB          fe_clk[b]     two's complement sample codes
fe_gain          out    6 NB          fe_clk[b]     gain word to the front end, reset 32
time_mark        in     1             async         time mark, rising edge counts
epoch_pulse      out    1             core          one cycle at each measurement epoch
pps_out          out    1             fe_clk[0]     pulse output, active high, see the
                                                    measurement section
irq              out    1             core          level, OR of the enabled status and level bits
s_axil_*         --     32-bit data   core          AXI4-Lite slave, 16-bit byte address
m_axi_*          --     128-bit data  core          AXI4 master, 32-bit address, 4-bit ID
===============  =====  ============  ============  ===========================================

Outputs reset to zero except where stated. The AXI4-Lite slave ignores the protection
signals. The AXI4 master issues INCR bursts of 16-byte beats (``AxSIZE`` = 4), cache
attribute 0011, protection 000, never a locked access.

Sample format
-------------

A front-end sample is a 4-bit two's complement code c for I and for Q, standing for the
level 2c+1. The levels are odd and symmetric about zero. Codes -8 and +7 are the saturated
levels. The valid qualifies each sample clock, so a front end can run its clock above
40.92 MHz and deliver its samples in bursts. The same code format is used in the sample
rings and the snapshot buffer, where one sample is a byte with I in bits [3:0] and Q in
bits [7:4], and sample k of a 128-bit word is byte k.

Resets
======

Every reset is asserted asynchronously and released synchronously. A reset of one domain
alone has these outcomes.

==========================  ==============================================================
reset                       outcome
==========================  ==============================================================
front end of band b         The port ignores fe_valid. The FIFO is emptied on both sides,
                            the band's timeline generation is incremented and its sample
                            count restarts at zero after release. A capture in progress on
                            the band aborts its job with an aborted result. Every running
                            channel on the band stops with its slip flag set and a
                            band-reset status. The gain word holds its value. For band 0,
                            ``pps_out`` goes low and the pulse schedule disarms (see the
                            measurement section).
core                        Both front-end domains drop their samples without writing the
                            FIFO, and the gain words hold their last value. AXI4-Lite
                            drives no ready and no valid, and the AXI4 master no valid,
                            until release. All registers take their reset values. Jobs
                            in the queue and in progress are lost without a result, and
                            records not yet written are lost with them. ``pps_out``
                            goes low and band 0's FE side of the time transfer is reset.
soft reset (CTRL.SOFT_RST)  Every accepted acquisition job ends with one result, in queue
                            order, of status 7 (aborted by soft reset) except where the
                            acquisition section says otherwise. Then the DMA engine
                            stops issuing, completes every accepted burst and waits for
                            every response, and every unit except the host interface is
                            reset for 16 cycles. Requests to the host window are answered
                            normally throughout, requests to the unit windows are answered
                            with SLVERR while the units are held (see the host interface
                            section), and the ring registers keep their values. The
                            measurement unit's time transfer is reset as by a core
                            reset, and its queued time records and a pulse in flight
                            are lost without a record (see the measurement section).
                            STATUS.SOFT_RST_BUSY reads 1 until it is done, and the
                            interrupt status bit SOFT_RESET_DONE is set.
==========================  ==============================================================

Address map
===========

The register space is 64 KB. Bits [15:12] select a unit window. Addresses are byte
addresses of 32-bit words, and an access that is not word aligned, or falls in a window
or offset that is not defined, is answered with SLVERR. Partial writes (``WSTRB`` other
than 1111) are answered with SLVERR and change nothing.

=========  ================  =========================================================
base       window            contents
=========  ================  =========================================================
0x0000     host              identification, control, interrupts, rings, counters
0x1000     front end         band b at 0x1000 + 0x400 b
0x2000     canceller         band b at 0x2000 + 0x400 b
0x3000     resampler         capture status and snapshot metadata
0x4000     code generator    code descriptors (0x4000) and code memory (0x4800)
0x5000     acquisition       job staging, queue, flush
0x6000     correlator        channel commands and channel status
0x7000     tracking          loop coefficients, thresholds, channel status
0x8000     measurement       epoch period, time mark, pulse schedule and time records
=========  ================  =========================================================

Requests that meet
------------------

An AXI4-Lite read and write accepted in the same cycle are both served, the write first,
so the read returns the written value. Requests are served one at a time in that order.
A 64-bit value is read low word first: reading the low word latches the high word, and the
next read of the high word returns the latched half. The outcomes of requests that meet on
a unit's own resources are given in the unit sections.

Host window
===========

=======  ==============  ======  ========  ===================================================
offset   name            access  reset     description
=======  ==============  ======  ========  ===================================================
0x000    ID              RO      0x4B474E  identification, 0x4B474E53
                                 53
0x004    BUILD           RO      build     [7:0] bands, [15:8] channels, [19:16] lanes,
                                           [23:20] log2 of the largest transform
0x008    CTRL            RW      0         [0] SOFT_RST, write 1 to start a soft reset, reads
                                           0
0x00C    STATUS          RO      0         [0] SOFT_RST_BUSY
0x010    IRQ_STATUS      W1C     0         sticky status bits, see Interrupts
0x014    IRQ_ENABLE      RW      0         one enable per status bit
0x024    IRQ_LEVEL       RO      0         [0] DISTORT, the tracking unit's ``mon_irq``,
                                           [1] TIME, the measurement unit's ``pps_irq``
0x028    IRQ_LEVEL_EN    RW      0         [1:0] enables of IRQ_LEVEL bits 1 and 0
0x040    ring 0          --      --        result ring registers, see Rings
0x060    ring 1          --      --        dump ring registers
0x080    ring 2          --      --        measurement ring registers
=======  ==============  ======  ========  ===================================================

Each ring has seven registers at its base.

=======  ==============  ======  ========  ===================================================
offset   name            access  reset     description
=======  ==============  ======  ========  ===================================================
+0x00    BASE            RW      0         byte address of entry 0, 64-byte aligned (bits
                                           [5:0] read 0)
+0x04    SIZE            RW      0         [4:0] log2 of the entry count, at most 16
+0x08    WR_INDEX        RO      0         records made visible, a free-running count
+0x0C    RD_INDEX        RW      0         records consumed by the host, a free-running count
+0x10    CTRL            RW      0         [0] ENABLE; [1] RESTART, write 1 to clear a stop
                                           on error, reads 0
+0x14    STATUS          RO      0         [0] STOPPED on an error response, [1] FULL,
                                           [3:2] the error response
+0x18    DROPS           RC      0         records dropped (dump and measurement rings)
=======  ==============  ======  ========  ===================================================

Rings
=====

Every record is 64 bytes, written as one INCR burst of four beats with word 0 in the lowest
bytes of the first beat. Entry i of a ring lies at BASE + 64 (i mod 2^SIZE). The indices
are free-running 32-bit counts. The ring is full when WR_INDEX - RD_INDEX equals 2^SIZE.
A record becomes visible, and WR_INDEX moves past it, only after its write response has
returned OKAY. Records of one ring are made visible in order.

A disabled ring takes no record. A record for a full or disabled dump or measurement ring
is dropped and counted in DROPS, so the real-time path never waits. A result for a full or
disabled result ring is held, and the acquisition controller stalls until the record can be
written. An error response (SLVERR or DECERR) stops that ring with STATUS.STOPPED and the
error code, and sets the ring's error interrupt bit. A dump or measurement record so lost
is counted in DROPS. A result record is kept, WR_INDEX does not move, and the same record is
written again at the same index once the host writes CTRL.RESTART. A host write of
RD_INDEX that meets a record post in the same cycle takes effect first, so the record sees
the new free space.

Time records share the measurement ring with measurement records, but they are never
dropped. The DMA engine holds one time record at a time and the measurement unit queues
the rest. A held time record waits while the measurement ring is full, disabled or stopped,
and after an error response it is written again at the same index once the host writes
CTRL.RESTART, as a result record is. A held time record is written as soon as no record
of the measurement ring is in flight, and no measurement record is issued while a time
record is held. Measurement records that cannot be issued are dropped as before, so the
order of time records among measurement records is free, while each kind keeps its own
order. Time records are not counted in DROPS.

Interrupts
==========

IRQ_STATUS bits are set by one-cycle events and stay set until the host writes a one to
them. A write of one and a new event in the same cycle leave the bit set. irq is the OR of
the IRQ_STATUS bits whose IRQ_ENABLE bit is set and of the IRQ_LEVEL bits whose
IRQ_LEVEL_EN bit is set. IRQ_LEVEL bits are levels of other units and are cleared at their
source: DISTORT follows the tracking unit's MON_DISTORT and MON_DISTORT_EN registers,
and TIME the measurement unit's PPS_IRQ and PPS_IRQ_EN registers.

=====  ==================  ==========================================================
bit    name                event
=====  ==================  ==========================================================
0      RESULT              a result record became visible
1      RES_RING_ERR        error response on the result ring
2      DUMP_RING_ERR       error response on the dump ring
3      MEAS_RING_ERR       error response on the measurement ring
4      DUMP_DROP           a dump record was dropped
5      MEAS_DROP           a measurement record was dropped
6      SOFT_RESET_DONE     a soft reset finished
7      LOAD_ERR            error response on a snapshot load read
8-11   FE0                 band 0 front-end events, see the front-end section
12-15  FE1                 band 1 front-end events
16-17  IC0                 band 0 canceller events
18-19  IC1                 band 1 canceller events
20-23  ACQ                 acquisition events
24-27  CORR                correlator events
28-29  TRK                 tracking events
30-31  MEAS                measurement events
=====  ==================  ==========================================================

Records
=======

All fields are little-endian 32-bit words. Reserved bits are written as zero. Doppler
values are signed, in units of 1/256 Hz. A rate word is a signed count of 2^-32 cycles (or
chips) per 40.92 Msps sample.

Result record
-------------

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      3:0       record type, 1
0      15:8      job tag
0      18:16     status: 0 done, 1 reuse rejected, 2 aborted by band reset,
                 3 flushed, 4 load error, 5 invalid job, 6 aborted, no samples,
                 7 aborted by soft reset
0      19        detected (CFAR test passed and dwell confirmed where enabled)
0      20        dwell confirmed
0      21        fine Doppler valid
0      22        data-bit flip detected in the chirp window
0      23        dwell and chirp stage reused the search data
0      26:24     handoff status: 0 none, 1 accepted, 2 refused busy, 3 refused
                 timeline, 4 refused generation, 5 not detected
0      27        reacquisition job from the tracking unit
1      5:0       code descriptor
1      7:6       band
1      8         rate: 0 4,096, 1 16,384 samples per millisecond
1      10:9      snapshot source: 0 capture, 1 reuse, 2 load
1      21:16     handoff channel
1      31:24     coarse bin index of the peak
2      15:0      code phase of the peak, in samples at the job rate
2      31:16     code phase of the second peak
3      31:0      coarse Doppler
4      31:0      fine Doppler, zero unless fine Doppler valid
5      31:0      peak, non-coherent sum scaled by 2^-exponent
6      31:0      second peak, the largest profile value away from the peak's code
                 phase in any bin, same scale
7      31:0      noise floor, the mean cell of the peak's bin, same scale
8      7:0       exponent of words 5 to 7
9      31:0      core cycles from the job's start to its result
10     31:0      snapshot origin, band sample index bits [31:0]
11     15:0      snapshot origin, band sample index bits [47:32]
11     31:16     snapshot origin, fraction of a band sample
12-15  --        acquisition section
=====  ========  ==================================================================

Dump record
-----------

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      3:0       record type, 2
0      13:8      channel
0      15:14     band
0      23:16     channel generation
0      27:24     OR of the flags of every block the dump touched: gap, saturation,
                 blank, settle
0      28        deadline miss in this dump
0      29        late NCO update in this dump
1      31:0      code period count k of the epoch that closed the dump
2      31:0      band block index of the block holding the closing epoch, bits [31:0]
3      10:0      sample offset of the closing epoch in that block
4-5    31:0      very early I, Q
6-7    31:0      early I, Q
8-9    31:0      prompt I, Q
10-11  31:0      late I, Q
12-13  31:0      very late I, Q
14     31:0      code rate word in force
15     31:0      carrier rate word in force
=====  ========  ==================================================================

Measurement record
------------------

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      3:0       record type, 3
0      13:8      channel
0      15:14     band
0      23:16     channel generation
0      26:24     latch status: 0 latched, 1 stopped before the epoch, 2 band reset,
                 3 deadline miss, 4 band delivered no samples
1      31:0      epoch count
2      31:0      epoch band sample index, bits [31:0]
3      15:0      epoch band sample index, bits [47:32]
3      16        epoch raised by the time mark
3      17        epoch raised at a pulse (pulse-epoch mode)
4      31:0      code phase, fraction of a chip in 2^-32 units
5      15:0      code phase, whole chips within the code period
6-7    31:0      accumulated carrier phase, signed 64-bit, 2^-32 cycles, word 6 low
8      31:0      carrier rate word
9      31:0      code rate word
10     15:0      C/N0 in 1/256 dB-Hz
10     23:16     lock flags, see the tracking section
11     31:0      code period count at the epoch
12     15:0      shape monitor, wide asymmetry WA, signed, 2^-14
12     31:16     shape monitor, early-late asymmetry ELA
13     15:0      shape monitor, ratio RATIO
13     31:16     shape monitor, wide ratio WRATIO
14     0         shape monitor, MON_VALID
14     1         shape monitor, BASE_VALID
14     2         shape monitor, DISTORT
14     15:8      shape monitor, deviation count
14     31:16     shape monitor, windows since the last start
=====  ========  ==================================================================

Words 12 to 14 are the channel's monitor state when the record is formed, as given in the
tracking section. Word 15 is reserved.

Time record
-----------

Time records (type 4) give the outcome of every frozen pulse and every time mark. Their
layout is given in the measurement section.

Job descriptor
==============

A job is written into eight staging words in the acquisition window and pushed by a write
to JOB_PUSH. Reacquisition jobs from the tracking unit have the same layout.

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      7:0       tag
0      9:8       band
0      10        rate: 0 4,096, 1 16,384 samples per millisecond
0      13:12     snapshot source: 0 capture, 1 reuse, 2 load
0      21:16     code descriptor
0      22        verification dwell enable
0      23        chirp stage enable
0      29:24     handoff channel
0      31        handoff enable
1      3:0       non-coherent milliseconds minus one
1      15:8      coarse bin count, 1 to 255
1      23:16     expected tag of a reuse job
1      31:24     CFAR factor, unsigned with four fraction bits
2      15:0      bin spacing in Hz
3      31:0      centre Doppler in Hz, signed
4      31:0      load address, 64-byte aligned
5      12:0      load length in 128-bit words
6      7:0       expected channel generation of a handoff
6      8         check the expected generation
7      --        reserved
=====  ========  ==================================================================

Code descriptor
===============

A code descriptor is eight words in the code generator window. Jobs and channels name a
descriptor by its index. Two Fibonacci LFSRs of up to 16 stages are stepped once per chip.
Stage k is bit k-1 of the state. A step shifts every stage up by one and enters the XOR of
the stages selected by the taps into stage 1. The output of each LFSR is the XOR of the
stages selected by its output mask, and the chip is the XOR of the two outputs (a chip
value of 0 stands for +1 and 1 for -1). Bits of the state above the LFSR's length are
ignored. An LFSR with a non-zero short-cycle period is reloaded with its initial state
after that many chips, and both LFSRs are reloaded at every code period.

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      0         kind: 0 LFSR pair, 1 code memory
0      1         BOC(1,1): the second half of every chip is inverted
0      7:4       G1 length minus one
0      11:8      G2 length minus one
0      31:16     code period in chips, 1 to 10,230
1      15:0      G1 taps
1      31:16     G1 short-cycle period, 0 for none
2      15:0      G2 taps
2      31:16     G2 short-cycle period, 0 for none
3      15:0      G1 initial state
3      31:16     G2 initial state
4      15:0      G1 output mask
4      31:16     G2 output mask
5      13:0      first chip in code memory (kind 1)
6      19:0      overlay bits, bit 0 first
6      24:20     overlay length, 0 for none
7      --        reserved
=====  ========  ==================================================================

With an overlay, chip values of code period p are inverted when overlay bit (p mod
length) is one. A length above 20 reads the missing overlay bits as zero. For the C/A code, G1 has taps at stages 3 and 10 and outputs stage 10, and
G2 has taps at stages 2, 3, 6, 8, 9 and 10 and outputs the XOR of the two phase-select
stages of the satellite. Both start all ones and the period is 1,023 chips.

Unit sections
=============

.. include:: interface/fe.rst
.. include:: interface/ic.rst
.. include:: interface/rs.rst
.. include:: interface/cg.rst
.. include:: interface/fft.rst
.. include:: interface/acq.rst
.. include:: interface/corr.rst
.. include:: interface/trk.rst
.. include:: interface/meas.rst
.. include:: interface/host.rst
