Resampler and capture
---------------------

The resampler (``kg_rs_top``) turns the 8-bit stream of one band into a snapshot of 65,536
complex samples at 4.096 Msps (rate 0) or 16.384 Msps (rate 1). A carrier mixer shifts the
band by the job's carrier rate word, a decimating moving-sum prefilter limits the noise
bandwidth, a cubic Farrow interpolator resamples, and a requantizer with a programmable
scale gives the 4-bit codes of the snapshot buffer. The buffer is a single-port RAM of
4,096 words of 128 bits, written by a capture or by a load from memory and read by the
acquisition controller.

Capture
~~~~~~~

A capture starts with ``cap_start``. The band, rate, carrier rate word and tag are taken
from ``cap_band``, ``cap_rate``, ``cap_freq`` and ``cap_tag`` in that cycle, together with
the band's ``timeline_gen``. Every datapath register of the resampler is cleared in the
same cycle. The first sample of the capture, band sample S, is the first sample of the
band whose valid is asserted in a later cycle. From then on every sample of the band is
taken, and the capture ends when snapshot sample 65,535 is written. ``cap_done`` is then
asserted for one cycle, the snapshot metadata is set and the valid bit is set. In a build
whose largest transform has 4,096 points, ``cap_rate`` is taken as 0.

Snapshot sample j lies at band position

   cap_origin + j x 10,230 / 1,024 (rate 0), or cap_origin + j x 10,230 / 4,096 (rate 1),

in band samples. ``cap_origin`` is a 48-bit band sample index in bits [63:16] and a 16-bit
fraction in bits [15:0]. It is S + 9.5 at rate 0 and S + 2.5 at rate 1, which removes the
group delay of the prefilter and the start of the interpolator, so the mapping is exact.
``cap_origin`` is set when the first sample is taken and holds until the next
``cap_start`` or ``ld_req``, which clear it to zero.

Mixer
~~~~~

Band sample S + n (n = 0, 1, ...) with 8-bit two's complement parts I and Q is mixed with
the phase

   phi(n) = (n x cap_freq) mod 2^32, in units of 2^-32 cycles.

The table address is p = phi(n) >> 24. The sine table holds s(p) = round(127 sin(2 pi (p +
0.5) / 256)) for p = 0 to 255 (a 64-entry quarter wave with the sign and mirror of the
quadrant), and the cosine is c(p) = s((p + 64) mod 256). The mixer output is

   mi = (I c + Q s + 64) >>> 7, mq = (Q c - I s + 64) >>> 7,

where >>> is an arithmetic shift (a floor). This is (I + jQ) exp(-j 2 pi (p + 0.5) / 256)
scaled by 127 / 128, so a tone at a positive offset of ``cap_freq`` lands on zero frequency.
Both outputs lie in -254 to 254. The phase of the snapshot relative to the band is
therefore (t - S) x ``cap_freq`` x 2^-32 cycles at band position t, within the table
resolution of 1/256 cycle.

Prefilter
~~~~~~~~~

The prefilter forms the sum of the last D mixer outputs and keeps every R-th sum.
Intermediate sample k is

   x(k) = sum of m(R k + t) for t = 0 to D - 1,

for I and Q alike, with D = 10 and R = 5 at rate 0 (8.184 Msps, zeros of the sum at every
multiple of 4.092 MHz) and D = 2 and R = 2 at rate 1 (20.46 Msps). x(k) lies in -2,540 to
2,540 and has the flags of band samples R k to R k + D - 1 ORed.

Interpolator
~~~~~~~~~~~~

Snapshot sample j is interpolated at intermediate position P(j) = 1 + j T, with T = 2,046
/ 1,024 at rate 0 and T = 10,230 / 8,192 at rate 1. Both are exact with a 16-bit fraction.
With i = floor(P(j)), mu = (P(j) - i) x 2^16 (an unsigned 16-bit integer), and a = x(i - 1),
b = x(i), c = x(i + 1), d = x(i + 2), the cubic Lagrange coefficients times six are

   C0 = 6 b, C1 = -2 a - 3 b + 6 c - d, C2 = 3 a - 6 b + 3 c, C3 = -a + 3 b - 3 c + d,

and the interpolated value, six times the Lagrange value, is evaluated in Horner form:

   v2 = C2 + ((C3 mu) >>> 16), v1 = C1 + ((v2 mu) >>> 16), v0 = C0 + ((v1 mu) >>> 16).

Every product is exact and every shift is a floor. v0 fits 18 bits.

Requantizer
~~~~~~~~~~~

The code of each part is

   code = clamp((v0 x SCALE) >>> 17, -8, 7),

with SCALE from SCALE0 at rate 0 and SCALE1 at rate 1, so v0 x SCALE / 2^16 is the value in
units of the code levels 2c + 1. The reset scales put an input with a standard deviation of
32 (8-bit units) at about 5 levels. Every clamped part is counted in CLIP_COUNT.

Snapshot buffer
~~~~~~~~~~~~~~~

Snapshot sample j is byte j mod 16 of word j / 16, with the I code in bits [3:0] and the
Q code in bits [7:4]. Its flags are the OR of the flags of x(i - 1) to x(i + 2). The flags
of millisecond m, bits [4m + 3:4m] of ``snap_ms_flags`` (gap, saturation, blank, settle
from the lowest bit), are the OR of the flags of snapshot samples 4,096 m to 4,096 m + 4,095
at rate 0 and 16,384 m to 16,384 m + 16,383 at rate 1. At rate 1 milliseconds 4 to 15 read
zero.

``snap_rd_en`` reads the word at ``snap_rd_addr``, which appears on ``snap_rd_data`` two
cycles later and holds until the next read returns. A read in a cycle in which the buffer
is written is not performed, and ``snap_rd_data`` then keeps its previous value. The
buffer contents are not reset.

Load
~~~~

``ld_req`` starts a load. Tag, band and rate are taken from ``cap_tag``, ``cap_band`` and
``cap_rate`` in that cycle (``cap_rate`` as 0 in a build whose largest transform has 4,096
points), the generation from the ``timeline_gen`` of that band (zero for a band that the
build lacks), and the millisecond flags and ``cap_origin`` are cleared.
While the load is in progress, every ``ld_wr_valid`` writes ``ld_wr_data`` at
``ld_wr_addr``. ``ld_done`` ends the load and sets the valid bit. ``ld_err`` ends it with
the valid bit clear.

Aborts
~~~~~~

A capture is aborted when any of the following holds in a cycle from its ``cap_start``
cycle on.

* ``band_rst`` of the band is asserted. This includes a band that is in reset when the
  capture starts.
* The band's ``timeline_gen`` differs from the value taken at ``cap_start``.
* TIMEOUT cycles have passed since ``cap_start`` or since the last sample of the band,
  whichever is later, without a sample.
* ``cap_band`` names a band that the build lacks.

The conditions are registered, so ``cap_abort`` is asserted for one cycle two cycles after
the first cycle in which a condition holds, and the capture stops taking samples. The
valid bit stays clear and STATUS.ABORT_CAUSE gives the condition found (in the order above
when several hold in the same cycle). A condition found before the cycle in which the last
word is written aborts the capture. One found in that cycle or later does not.

Requests that meet
~~~~~~~~~~~~~~~~~~

The acquisition controller runs one capture or load at a time and reads the snapshot only
while neither is in progress. The outcomes of other orders are fixed as follows.

=============================  ==========================================================
request                        outcome
=============================  ==========================================================
``cap_start`` in a capture     The running capture is aborted (``cap_abort`` in the next
                               cycle, ABORT_CAUSE 5) and the new capture starts.
``ld_req`` in a capture        The running capture is aborted as above and the load
                               starts.
``cap_start`` in a load        The load is dropped and the capture starts. Later
                               ``ld_wr_valid``, ``ld_done`` and ``ld_err`` are ignored.
``ld_req`` in a load           The load restarts with the metadata of the new request.
``ld_wr_valid`` outside a      Ignored.
load
``ld_done``, ``ld_err``        Ignored.
outside a load
``snap_rd_en`` in a capture    Performed, except in a cycle in which the buffer is
or load                        written (see above).
register access                Served normally at any time.
=============================  ==========================================================

Registers
~~~~~~~~~

Every register answers one cycle after the request. A write to a read-only register, a
partial write and an undefined offset are answered with an error and change nothing.
Undefined bits read as zero and are ignored on writes. The counters wrap and are cleared
only by reset. CAP_DONE_COUNT and CAP_ABORT_COUNT count one cycle after ``cap_done`` or
``cap_abort``, so a read requested in the cycle after the pulse returns the new count and a
read in the pulse cycle the old one. LOAD_DONE_COUNT and LOAD_ERR_COUNT count two cycles
after the cycle in which ``ld_done`` or ``ld_err`` ends a load, so a read returns the new
count when it is requested in the second cycle after that cycle or later.

=======  ================  ======  ==========  ============================================
offset   name              access  reset       description
=======  ================  ======  ==========  ============================================
0x000    STATUS            RO      0           [1:0] STATE (0 idle, 1 capture, 2 load),
                                               [4] SNAP_VALID, [10:8] ABORT_CAUSE of the
                                               last capture that ended (0 completed,
                                               1 band reset, 2 generation change,
                                               3 time-out, 4 no such band, 5 superseded)
0x004    PROGRESS          RO      0           [16:0] snapshot samples written by the
                                               running or last capture
0x008    SNAP_INFO         RO      0           [7:0] tag, [9:8] band, [12] rate,
                                               [23:16] timeline generation, [31] valid
0x00C    SNAP_FLAGS_LO     RO      0           flags of milliseconds 0 to 7, four bits
                                               each
0x010    SNAP_FLAGS_HI     RO      0           flags of milliseconds 8 to 15
0x014    ORIGIN_LO         RO      0           ``cap_origin`` bits [47:16] (band sample
                                               index [31:0]); a read latches ORIGIN_HI
0x018    ORIGIN_HI         RO      0           [15:0] band sample index [47:32],
                                               [31:16] fraction, as latched
0x020    SCALE0            RW      0x0220      [15:0] requantizer scale at rate 0
0x024    SCALE1            RW      0x04C0      [15:0] requantizer scale at rate 1
0x028    TIMEOUT           RW      0x000DBC90  [31:0] silent-band time-out in core cycles,
                                               900,240 (2 ms)
0x030    CAP_DONE_COUNT    RO      0           captures completed
0x034    CAP_ABORT_COUNT   RO      0           captures aborted
0x038    LOAD_DONE_COUNT   RO      0           loads completed
0x03C    LOAD_ERR_COUNT    RO      0           loads ended by ``ld_err``
0x040    CLIP_COUNT        RO      0           [17:0] parts clamped by the requantizer in
                                               the running or last capture
=======  ================  ======  ==========  ============================================

The resampler has no event bits. The acquisition controller takes the result status of an
aborted capture from ``band_rst`` and ``timeline_gen`` or from ABORT_CAUSE.
