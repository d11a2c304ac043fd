Tracking unit
-------------

The tracking unit (``kg_trk_top``) closes the carrier and code loops of every channel from
its dumps. It is a pipeline of six frames of 16 core cycles each. A dump enters the first
frame at a frame boundary and moves one frame on at every boundary, so a new dump can be
accepted every 16 cycles. Each frame stage has its own small datapath and reuses it over
the 16 cycles of its frame. The stages share one pipelined CORDIC (below), which takes one
operation per cycle on a fixed cycle of the frame for each use.

A channel's loop state (accumulators, previous prompt angle, estimator sums and the
bit-edge histogram) lives in a state RAM with one word per channel. The configuration
record of every start is kept in a second RAM. Generations, lock flags and the
reacquisition requests are held in registers per channel.

Dump flow
~~~~~~~~~

``dump_ready`` is asserted only in the last cycle of a frame (cycle 15 of the free-running
frame counter, which starts at 0 after reset) and only when no dump of the same channel is
in the pipeline. A dump held back by a dump of its own channel waits. A dump is taken in
the cycle in which ``dump_valid`` and ``dump_ready`` are both asserted.

A dump is discarded as stale, with no update and no state change, when its generation
(word 0 [23:16]) differs from the channel's generation or the channel is not tracking. The
channel's generation and tracking state are those of the cycle in which the dump is taken.
Every discarded dump is counted in STALE. A dump that is taken enters the pipeline, and in
its write-back cycle it writes the state word, updates the lock flags, and issues one
``upd_valid`` pulse, exactly 97 cycles after the cycle in which it was taken. The write-back
is suppressed, and nothing is issued, when the channel was restarted or stopped while the
dump was in the pipeline (its generation or tracking state no longer match).

The update carries the channel, its generation, ``upd_tag`` equal to bits [15:0] of the
dump's code period count (word 1), so the correlator applies it at code epoch k + 1, and
the new absolute code and carrier rate words. A loss of lock sends the update with
``upd_stop`` set instead (the rate fields then repeat the rates computed from the same
dump).

Channel notices
~~~~~~~~~~~~~~~

``start_valid`` sets the channel's generation to ``start_gen``, marks it tracking, clears
its lock flags and loss flag, sets FLL mode and the slip flag, cancels a reacquisition
request of the channel that has not yet been formed, and stores ``start_cfg``. The next
dump of the channel starts from the start state: every state field zero except the carrier
accumulator, which holds the starting carrier rate word in its upper 32 bits. Only the
configuration fields below are used.

=========  ==============================================================================
bits       field of ``start_cfg``
=========  ==============================================================================
1:0        band
7:2        code descriptor
39:8       starting code rate word R_code0
71:40      starting carrier rate word R_carr0
103:72     code aiding ratio A, unsigned, 2^-32 units
=========  ==============================================================================

``chan_stop_valid`` clears the channel's tracking state and sets its slip flag (a stop
after a band reset is told this way). A start and a stop of the same channel in the same
cycle leave the channel started.

Arithmetic
~~~~~~~~~~

All values are two's complement integers. sra(x, n) is floor(x / 2^n). Angles are in
units of 2^-32 cycles and wrap modulo 2^32. wrap_h(a) is the half-cycle fold used by the
two-quadrant discriminators: when bits 31 and 30 of a differ, 2^31 is added to a
(modulo 2^32). The result is read as a signed value in [-2^30, 2^30). msb(x) is the index
of the highest one bit of x.

Every taken dump is processed in the steps below, with the channel's state word (or the
start state) and the registers of the cycle in which its frame uses them.

1. Normalization. Of the six words IE, QE, IP, QP, IL and QL (words 6 to 11), form
   o = OR of (v XOR sra(v, 31)). With p = msb(o) (p = -1 for o = 0) the block shift is
   s = max(0, p - 20), and each word becomes v' = sra(v, s), so that \|v'\| <= 2^21.
   Words 4, 5, 12 and 13 (very early and very late) are not used.
2. CORDIC vectoring of (IP', QP'), (IE', QE') and (IL', QL') gives the prompt angle
   theta (``out_angle``) and the magnitudes mP, mE and mL (``out_x``).
3. PLL discriminator e_p: theta when CTRL.PLL_4Q of the channel's band is set, else
   wrap_h(theta) (Costas). Its 16-bit form is ep16 = sra(e_p, 16).
4. FLL cross-dot discriminator: atan2(cross, dot) of two consecutive prompts equals the
   difference of their angles, so the unit uses delta = theta - theta_prev (modulo 2^32).
   It is valid when the channel has a previous prompt and the dump's code period count is
   the previous one plus one (modulo 2^32). e_f is delta when CTRL.FLL_4Q is set, else
   wrap_h(delta), and 0 when not valid. ef16 = sra(e_f, 16).
5. Normalized early-minus-late D = (mE - mL) / (mE + mL) in units of 2^-15 (D16), by a
   reciprocal in Newton steps. With S = mE + mL and Df = mE - mL: D16 = 0 when S = 0.
   Otherwise q = msb(S), d = floor(S 2^(31-q) / 2^16) (16 bits, at least 2^15),
   n = sra(Df 2^(31-q), 16), r = 46261 - floor(30840 d / 2^16), and twice
   t = floor(d r / 2^16), r = floor(r (32768 - t) / 2^14). Then
   D16 = sra(n r, 15), clamped to [-32768, 32767]. A positive D16 means the early tap is
   stronger, so the replica code lags.
6. Loop terms. For a 16-bit discriminator x and a coefficient register with mantissa m and
   shift h, T(x) = sra(x m 2^16, h), a 64-bit value. The PLL terms (K1, K2, K3 on ep16)
   are zero in FLL mode. The FLL terms (KF1, KF2 on ef16) are zero in PLL mode unless
   CTRL.FLL_ASSIST is set.
7. Carrier loop, with the 64-bit accumulators C1 and C2 (32 fraction bits below the rate
   word): C2 = C2 + T_K3 + T_KF2, then C1 = C1 + C2 + T_K2 + T_KF1, and the new carrier
   rate word is bits [63:32] of C1 + T_K1. All sums wrap modulo 2^64.
8. Code loop, with the 64-bit accumulator CD: CD = CD + T_KD2 (on D16), and the code loop
   word is bits [63:32] of CD + T_KD1. The carrier difference is
   dc = R_carr - R_carr0, saturated to a signed 32-bit value, and the aiding is
   floor(dc A / 2^32). The new code rate word is R_code0 + aiding + code loop word,
   modulo 2^32. A positive carrier rate advances the replica phase, and theta is the
   phase of the signal relative to the replica, so positive coefficients close the loops.
9. Phase-lock indicator: a CORDIC rotation of (636750, 0) by the angle 2 theta (modulo
   2^32) gives c = ``out_x``, nearly 2^20 cos(2 theta). The indicator is
   PLI = PLI + sra(c - PLI, PLI_CTRL.SHIFT), kept as a signed 24-bit value.
10. Modes. A mode counter counts dumps (16 bits, saturating) and is cleared at every mode
    change. In FLL mode the channel enters PLL mode when the counter reaches
    MODE.FLL_DUMPS. In PLL mode phase lock is set when PLI >= PLI_ON and cleared when
    PLI < PLI_OFF. Losing phase lock, or reaching MODE.PULLIN_DUMPS in PLL mode without
    phase lock, returns the channel to FLL mode. Phase lock is clear in FLL mode. The
    counter is not advanced while phase lock holds.
11. Slip flag. The sticky slip flag is set by a start, a stop, a loss of phase lock and
    every dump that leaves the channel in FLL mode. Only SLIP_CLEAR clears it.
12. Bit edges. The histogram has 20 bins of 6 bits, indexed j = k mod 20 for the dump's
    code period count k. A transition is a valid delta (step 4) with bits 31 and 30
    different, that is \|delta\| >= 1/4 cycle. Until bit sync, a transition adds one to
    bin j (saturating at 63). When bin j then reaches BITSYNC.HIGH, bit sync is declared
    with edge j if every other bin is at most BITSYNC.LOW, and otherwise every bin is
    cleared.
13. C/N0 by moments. A window holds 2^L dumps (L = CN0_CTRL.LOG2). Its first dump sets
    the reference shift s_ref = max(p - 18, -15), with p of step 1, and clears the sums.
    Each dump adds
    a = min(floor(mP 2^(s - s_ref) / 2^7), 65535) (a right shift when s < s_ref) as
    M2 = M2 + a^2 and M4 = M4 + floor(a^2 / 2^16)^2. At the last dump of a window,
    m2 = floor(M2 / 2^(L+16)), m4 = floor(M4 / 2^L) and z = 2 m2^2 - m4. The carrier
    power is Pc = floor(sqrt(min(z, 2^32 - 1))) and the noise power Pn = max(m2 - Pc, 1).
    When z <= 0 or Pc = 0 the estimate is 0. Otherwise, with the logarithm below,
    C/N0 = sra(sra(log(Pc) - log(Pn), 5) 24660, 16) + CN0_OFFSET, clamped to 0 to
    65535, in 1/256 dB-Hz. CN0_OFFSET holds -10 log10(T) in the same units (7680 for
    T = 1 ms). The reference follows the first dump's magnitude also where s stays 0, so
    that a of the first dump lies between about 2^11.7 and 2^13.2 at any dump scale, and a
    later dump of the window can be about seven times larger before a saturates.
14. Logarithm: for 1 <= x < 2^17, log(x) = p 2^16 + f + LT[floor(f / 2^11)] with
    p = msb(x) and f = floor(x 2^16 / 2^p) - 2^16, and
    LT[i] = round(2^16 (log2(1 + (i + 0.5)/32) - (i + 0.5)/32)) for i = 0 to 31.
15. Code lock and loss of lock, at the end of each window: code lock is
    C/N0 >= CN0_THRESH.LOCK. A window with C/N0 < CN0_THRESH.LOSS increments a loss
    counter, any other window clears it, and the channel loses lock when the counter
    reaches CN0_CTRL.LOSS_WINDOWS.

Loss of lock and reacquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A loss of lock stops the channel: the write-back issues the update with ``upd_stop``,
raises event 0, clears the channel's tracking state and sets its loss flag. When
CTRL.REACQ_EN is set, the channel is also marked for reacquisition. The lowest marked
channel is taken next. Its job is formed from the stored configuration record and the
last carrier rate word (the C1 accumulator), and offered with ``reacq_valid`` until
``reacq_ready`` is seen. Event 1 is raised when the job is taken. The job fields are:

=====  ========  ==================================================================
word   bits      value
=====  ========  ==================================================================
0      5:0       tag bits [5:0]: the channel
0      7:6       tag bits [7:6]: REACQ_JOB0 [7:6]
0      9:8       band of the configuration record
0      10        rate, REACQ_JOB0 [10]
0      13:12     0, capture
0      21:16     code descriptor of the configuration record
0      23:22     dwell and chirp enables, REACQ_JOB0 [23:22]
0      29:24     handoff channel: the channel
0      31        1, handoff enabled
1      31:0      REACQ_JOB1 (bits [23:16] are 0)
2      15:0      REACQ_JOB2 [15:0], bin spacing
3      31:0      centre Doppler in Hz, sra(R 39961, 22) for the carrier rate word R
6      7:0       the channel's generation at the loss of lock
6      8         1, the handoff checks the generation
=====  ========  ==================================================================

Every other field is 0. A start of the channel before its job is formed cancels the job.
A job already formed is offered unchanged, and its generation check makes the handoff
refuse a channel that the host has restarted meanwhile.

Channel status
~~~~~~~~~~~~~~

``stat_rd_chan`` returns ``stat_cn0`` (the last window's C/N0 in 1/256 dB-Hz, 0 until the
first window of the channel's current start has ended) and ``stat_lock`` in the next
cycle. The same byte is the lock flags field of the measurement record.

=====  ==============  ==============================================================
bit    flag            meaning
=====  ==============  ==============================================================
0      CODE_LOCK       the last C/N0 window reached the lock threshold
1      PHASE_LOCK      PLL mode with the phase-lock indicator above threshold
2      FLL_MODE        the carrier loop runs in FLL mode
3      SLIP            sticky, carrier continuity may be broken (step 11)
4      BIT_SYNC        a bit edge was found
5      TRACKING        started and not stopped
6      LOST            stopped on loss of lock since the last start
7      CN0_VALID       at least one C/N0 window has ended since the last start
=====  ==============  ==============================================================

Registers
~~~~~~~~~

Offsets are within the tracking window. Every register answers two cycles after the
request. A read of an undefined offset, a write of a read-only register or of an undefined
offset, a write with ``rb_wstrb`` other than 1111, and a write of a value marked as
refused are answered with an error and change nothing. Undefined bits read as zero.
Coefficients and thresholds should be changed only while no channel tracks, because a
dump in the pipeline uses the value of the cycle in which each step runs.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    CTRL             RW      0x00000008  [1:0] PLL_4Q per band, [2] FLL_4Q,
                                              [3] FLL_ASSIST, [4] REACQ_EN
0x004    MODE             RW      0x01F40064  [15:0] FLL_DUMPS, [31:16] PULLIN_DUMPS
0x008    PLI_CTRL         RW      5           [3:0] SHIFT
0x00C    PLI_ON           RW      0x00080000  [23:0] signed, 2^20 is 1.0
0x010    PLI_OFF          RW      0x00040000  [23:0] signed
0x014    CN0_CTRL         RW      0x00000307  [3:0] LOG2 L, 2 to 10 (others refused),
                                              [15:8] LOSS_WINDOWS, 1 to 255 (0 refused)
0x018    CN0_OFFSET       RW      7680        [15:0] signed, 1/256 dB-Hz
0x01C    CN0_THRESH       RW      0x1E002000  [15:0] LOCK, [31:16] LOSS, 1/256 dB-Hz
0x020    BITSYNC          RW      0x0000030A  [5:0] HIGH, [13:8] LOW
0x024    REACQ_JOB0       RW      0           [7:6] tag bits, [10] rate, [22] dwell,
                                              [23] chirp
0x028    REACQ_JOB1       RW      0x60004D03  job word 1, [23:16] read 0
0x02C    REACQ_JOB2       RW      260         [15:0] bin spacing in Hz
0x040    K1               RW      0           [15:0] mantissa m, [20:16] shift h
0x044    K2               RW      0           as K1
0x048    K3               RW      0           as K1
0x04C    KF1              RW      0           as K1
0x050    KF2              RW      0           as K1
0x054    KD1              RW      0           as K1
0x058    KD2              RW      0           as K1
0x080    CHAN_SEL         RW      0           [5:0] channel for CHAN_STATUS
0x084    CHAN_STATUS      RO      0           [15:0] C/N0, [23:16] lock flags of CHAN_SEL
0x088    SLIP_CLEAR       WO      --          [5:0] channel whose slip flag is cleared,
                                              reads 0
0x08C    STALE            RO      0           dumps discarded as stale
0x090    LOSSES           RO      0           losses of lock
=======  ===============  ======  ==========  ==============================================

The counters are 32 bits and wrap. A slip event in the cycle of a SLIP_CLEAR write to the
same channel leaves the flag set.

Events
~~~~~~

=====  ==============================================================================
bit    event
=====  ==============================================================================
0      a channel lost lock and was stopped
1      a reacquisition job was taken by the acquisition queue
=====  ==============================================================================

CORDIC
~~~~~~

``kg_lib_cordic`` is a pipelined circular CORDIC shared by the tracking unit and the
acquisition controller's chirp stage. It takes one operation per cycle and returns it
ITER + 1 cycles later (21 cycles with the default 20 iterations) with its tag. Data are
DW-bit signed (24 by default), angles 32-bit in 2^-32 cycles.

The first stage folds the input into the right half plane. In vectoring mode, an input
with x < 0 is negated and its angle starts at 2^31, otherwise at 0. In rotation mode, an
angle a with bits 31 and 30 different is replaced by a + 2^31 and the vector is negated.
Iteration i (0 to ITER - 1) then computes, with d = +1 or -1,

  x' = x - d sra(y, i),  y' = y + d sra(x, i),  z' = z - d atan_i

where d is the sign of z (rotation, d = +1 for z >= 0) or the opposite sign of y
(vectoring, d = +1 for y < 0), and atan_i = round(2^32 atan(2^-i) / (2 pi)). The
output stage registers x, y and z. Vectoring returns x = G \|v\| with the gain
G = 1.64676 and z = atan2(y, x). Rotation returns G times the rotated vector. Inputs must
satisfy \|x\|, \|y\| <= 2^(DW-3) so that no stage overflows.

After the last iteration the remaining angle is at most atan(2^-(ITER-1)) (1,304 units
for 20 iterations), and every table entry is rounded by at most half a unit. The shifts
truncate less than one unit of x and y per iteration, and the later iterations grow that
error by at most G, so x and y lie within E = sqrt(2) ITER G + 1 units (47.6 for the
defaults) of G times the exact vector, plus G \|v\| atan(2^-(ITER-1)) for the remaining
angle. A rotation returns z within atan(2^-(ITER-1)) plus ITER/2 units of 0. A vectoring
returns z within atan(2^-(ITER-1)) + asin(E / (G \|v\| - E)) plus ITER/2 units of
atan2(y, x) when G \|v\| > 4E. ``make test-cordic`` checks every result against these
bounds and bit for bit against a fixed-point model of the steps above. The largest errors
it reported were 0.39 of the x and y bound and 0.99 of the angle bound.

Carrier phase jitter
~~~~~~~~~~~~~~~~~~~~

Target 3 is measured with model dumps at 35, 40 and 45 dB-Hz, one channel each, with
1 ms dumps carrying data bits. Each channel starts 15 Hz off its Doppler, runs a 1.5 Hz
first-order FLL for the first 400 dumps (MODE.FLL_DUMPS) and then the 15 Hz PLL. Its
jitter is the RMS phase error of dumps 1,001 to 3,000 (2 s) against the truth, compared
with the thermal-noise formula. The half-cycle ambiguity of the Costas loop is resolved
once, at dump 1,001, and the error is not folded after that, so a cycle slip in the
window stays in the figure and fails the seed.

The testbench sets the PLL coefficients for a loop with all three poles at -w0, so that
K1 = 3 w0, K2 = 3 w0^2 T and K3 = w0^3 T^2 (in Hz per cycle of ep16, scaled by the rate
word's 2^32 / 40.92 MHz). w0 is chosen so that the sampled loop, with its update applied
two dumps later and each dump seeing the mean phase of its millisecond, has a noise
bandwidth of exactly 15 Hz. That gives w0 = 13.45 rad/s, where the continuous-time
formula would give 14.55 rad/s and a sampled bandwidth of 16.3 Hz.

The coefficients that were used before (the common a3 = 1.1, b3 = 2.4 set) leave a
complex pole pair near 2.1 Hz with a damping of 0.22. At 35 dB-Hz a 10 Hz FLL on 1 ms
dumps hands over with frequency errors of 20 to 45 Hz, the PLL then pulls in slowly while
C2 winds up to tens of Hz/s, the ringing of that pole pair drops the phase-lock
indicator below PLI_OFF, and the channel goes back to FLL mode, where C2 still drives C1.
Those seeds were not locked at all in the measurement window. The narrow FLL and the
well damped PLL remove that sequence.

``make test-trk-jitter`` runs 20 seeds in parallel and requires every seed to be within
25% of the formula at every level. ``make test-trk-jitter-all`` runs the 100 seeds of
the coverage stage. A single 2 s estimate spreads by about 10% (one sigma) from seed to
seed, so an occasional seed outside 25% is expected even at 40 and 45 dB-Hz. The figures
are below (ratio of the measured jitter to the formula).

============================  ========  ====================  ======  ================
target                        C/N0      ratio over the seeds  pooled  seeds within 25%
============================  ========  ====================  ======  ================
``make test-trk-jitter``      35 dB-Hz  0.96 to 1.35          1.09    19 of 20
``make test-trk-jitter``      40 dB-Hz  0.77 to 1.19          0.99    20 of 20
``make test-trk-jitter``      45 dB-Hz  0.79 to 1.21          1.00    20 of 20
``make test-trk-jitter-all``  35 dB-Hz  0.89 to 1.47          1.07    97 of 100
``make test-trk-jitter-all``  40 dB-Hz  0.77 to 1.19          1.00    100 of 100
``make test-trk-jitter-all``  45 dB-Hz  0.79 to 1.24          1.01    100 of 100
============================  ========  ====================  ======  ================

The target is not met on every seed at 35 dB-Hz. ``make trk-jitter-study`` runs the same
dumps through the fixed-point model alone, with two other discriminators in place of the
design's. An exact arctangent instead of the CORDIC gives the same figures as the design
(1.072 pooled at 35 dB-Hz, 0.89 to 1.47, seed 19 at 1.349). A linear discriminator, which adds
Gaussian noise of the formula's variance to the true phase, gives 0.999 pooled at 35 dB-Hz
with every seed within 25%. The excess at 35 dB-Hz thus comes from the two-quadrant
arctangent at a dump signal-to-noise ratio of 5 dB, not from the fixed-point arithmetic. In
seed 19 it lies mostly between 2 and 5 Hz (4.11 degrees RMS there, 1.66 with the linear
discriminator), near the loop's poles at 2.1 Hz, where a 2 s window holds few independent
samples.

The C/N0 check of the same runs (the last 128-dump window within 2 dB of the level) missed
on 2 of the 100 seeds at 35 dB-Hz. In seed 19 the dumps of that window give 32.59 dB-Hz by
the moments in double precision. The estimate of step 13 read 32.14 dB-Hz while step 13
took s_ref = s, and reads 32.53 dB-Hz with the present reference (``make
trk-jitter-seed19``). With s_ref = s the truncations of a and a^2 in step 13 lowered the
estimate by 0.22 dB on average over the 100 seeds at 35 dB-Hz, 0.16 dB at 40 and 0.13 dB
at 45 dB-Hz. These averages and the count of 2 misses have not been measured again with
the present reference. The design and the fixed-point model agree bit for bit on these
runs.

C/N0 at small dump scales
~~~~~~~~~~~~~~~~~~~~~~~~~

With s_ref = s the scale of a was fixed wherever the block shift stays 0, which covers every
dump below 2^21. The prompt magnitudes that the correlator gives on the top level's
target 3 band left m2 at a few units at 35 dB-Hz, so the estimate took a few coarse values,
most of them several dB below the level. ``make test-trk`` runs three channels at 35 dB-Hz at -5,000, 0
and +5,000 Hz with dumps a quarter of the usual scale, and requires every 32-dump window
to read within 1 dB of the moments of the same dumps in double precision. With the
reference of step 13 the worst of the 48 windows is 0.15 dB. With s_ref = s the same case
had 40 of the 48 windows off by more than 1 dB, the worst by 38 dB.

The reference is taken from the first dump of the window. When that dump is much weaker
than the rest, as the first dump after a start can be because it covers part of a code
period, the later dumps saturate a at 65535 and the window reads high. The headroom of
step 13 keeps this rare. More headroom would coarsen m2 and Pn at high C/N0.
