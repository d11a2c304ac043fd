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
108:104    early spacing e, for the shape monitor
116:112    very early spacing v, for the shape monitor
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
    PLI < PLI_OFF. A dump that sets phase lock does not compare PLI with PLI_OFF. Losing
    phase lock, or reaching MODE.PULLIN_DUMPS in PLL mode without phase lock, returns the
    channel to FLL mode. Phase lock is clear in FLL mode. The counter is not advanced
    while phase lock holds.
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

Correlation-shape monitor
~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor watches the shape of each channel's correlation peak through the powers of its
five taps and flags a channel whose peak is distorted, as a second replica of the same code
distorts it while the two overlap. Multipath distorts the peak too, so DISTORT names a
distortion and the host decides what it means. The monitor is a stage of the tracking
pipeline with its own state RAMs. It never changes a loop, a lock flag or an update.

Counted dumps
^^^^^^^^^^^^^

A taken dump counts when MON_CTRL.EN is set in the cycle in which its monitor update takes
effect, its code period count (word 1) is not 1, its settle flag (word 0 bit 27) and
deadline-miss bit (word 0 bit 28) are clear, and it is not one of the two dumps skipped
after a reconfigure (below). Gap, saturation and blank flags do not stop a dump from
counting, because they remove the same samples from every tap. Phase lock and the loop mode
do not matter. A dump that does not count leaves the window as it is, except that a dump
with its deadline-miss bit set discards the window in progress.

For a counted dump of band b (word 0 [15:14]), each of the ten tap words v (words 4 to 13)
is scaled as v' = min(max(sra(v, MON_SHIFT.SH_b), -32767), 32767), and the power of each
tap is p = I'^2 + Q'^2 (at most 2 x 32767^2). The five powers are added to the channel's
sums S_VE, S_E, S_P, S_L and S_VL (41 bits each, unsigned) and the window's dump count n is
incremented. When n reaches 2^W (W = MON_CTRL.W of the cycle in which the dump's monitor
update takes effect) the window ends: its sums go to the queue, and the sums and n are
cleared for the next window. A count above 2^W, left by a lowered W, ends the window at
the next counted dump.

The monitor update of a dump takes effect in its write-back cycle, 97 cycles after the
dump is taken. It is suppressed, with no effect at all, when a start, stop or reconfigure
notice of the channel arrives in any cycle from the one after the dump is taken to its
write-back cycle, or when the tracking write-back of the same dump is suppressed.

Window ends and the queue
^^^^^^^^^^^^^^^^^^^^^^^^^

The ended window of band b gives the corrected sums C_x = S_x - MON_NOISE_b 2^W, signed
(43 bits), with W as at the window end. They are brought to a common scale: with
u = OR over the five taps of (C_x XOR sra(C_x, 42)) and e = max(0, msb(u) - 22),
c_x = sra(C_x, e), so that every c_x lies in [-2^23, 2^23).

The entry (channel, generation, configuration count, band and the five c_x) is written to
the queue 112 cycles after the window's last dump was taken. Its generation and
configuration count are the channel's at the window end. The queue holds at most one entry
per channel. A window that ends while an earlier entry of its channel still waits in the
queue, an entry taken in the same cycle included, is dropped and counted in MON_OVERRUN,
and its sums are cleared as at any window end. Because a code period spans at least 2,048
samples, 16 counted dumps of a channel take longer than the queue takes to serve all 64
channels, so an overrun needs a change of W during a burst and is not expected in
operation.

The queue is served in order. The head entry is taken in the cycle after it is written, or
96 cycles after the previous entry was taken, whichever is later. The outcome of an entry
takes effect 95 cycles after it is taken. The entry is stale, and is dropped and counted
in MON_STALE with no other effect, when in the cycle it is taken the channel does not
track, its generation differs from the entry's, or its configuration count differs from
the entry's, or when a start, a stop or a reconfigure that changes the spacings of the
channel arrives in any cycle from the one it is taken to the one its outcome takes effect.

Metrics
^^^^^^^

For a non-stale entry with c_P > 0 the four metrics are signed 16-bit fractions. With
div(x, d, F) = sgn(x) min(floor(\|x\| 2^F / d), 32767):

=============================  ===============================  ============
metric                         value                            unit
=============================  ===============================  ============
WA, wide asymmetry             div(c_VE - c_VL, c_P, 14)        2^-14
ELA, early-late asymmetry      div(c_E - c_L, c_P, 14)          2^-14
RATIO                          div(c_E + c_L, c_P, 13)          2^-14
WRATIO, wide ratio             div(c_VE + c_VL, c_P, 13)        2^-14
=============================  ===============================  ============

RATIO and WRATIO are thus (c_E + c_L) / 2 c_P and (c_VE + c_VL) / 2 c_P. An entry with
c_P <= 0 is a weak window: its four metrics are 0, it does not touch the baseline, it is no
deviation, and it clears the deviation count.

Every non-stale entry, weak or not, replaces the channel's latest metrics, sets MON_VALID,
increments the channel's window count (16 bits, saturating) and MON_WINDOWS.

Baseline and deviations
^^^^^^^^^^^^^^^^^^^^^^^

Each metric k has a baseline value base_k (signed, 24 bits, 8 of them below the metric's
unit) and the channel has a baseline window count nb. While BASE_VALID is clear, every
metric of a window that is not weak is added, base_k = base_k + m_k, and nb is
incremented. The window that brings nb to 2^B (B = MON_CTRL.B) sets
base_k = base_k 2^(8 - B) and BASE_VALID. The baseline is thus the mean of the first 2^B
windows that are not weak.

B must stay the same while a channel learns, because a lowered B would leave the count past
2^B and the sum would grow until nb wraps. A write of MON_CTRL whose B differs from the B
it would replace is therefore refused while any channel learns, that is, when in the cycle
of its ``rb_req`` some channel tracks and has BASE_VALID clear. A channel tracks from the
end of its start's cycle to the end of the cycle of its stop or of its update with
``upd_stop``, as for a stale entry, and it learns from its start, before its first window.
A write that keeps B (an EN change, for example) is taken as usual, so the host writes back
the B it reads. A channel that lost lock does not learn, and a new B applies to it from its
next start or spacing change.

A window that is not weak is a deviation when any metric k has \|m_k\| > LIM_b,k of the
channel's band, or when BASE_VALID was set before the window and
\|m_k - sra(base_k, 8)\| > TOL_k. The limits apply while the baseline is learned too, so a
replica present from the start is caught. After BASE_VALID is set, a window that is not a
deviation moves the baseline by base_k = base_k + sra(m_k 2^8 - base_k, MON_CTRL.SMOOTH).
A deviation leaves the baseline as it is, so a slowly growing distortion is not learned.

A deviation increments the channel's deviation count (8 bits, saturating at 255), and any
other window that is not weak clears it. A window that leaves the count at MON_CTRL.N or
more sets the channel's sticky DISTORT flag, which is its bit of MON_DISTORT.

Clearing
^^^^^^^^

A start (``start_valid``) clears the channel's window (sums and n), its skip count, latest
metrics, MON_VALID, baseline, nb, BASE_VALID, deviation count, window count and DISTORT,
and stores the spacings of its configuration record. A stop (``chan_stop_valid``) clears
the window and the skip count only, so the flags of a lost channel can still be read.

A reconfigure notice (``recfg_valid``) is the host's code NCO and spacing write. It clears
the window and sets the skip count to 2, so that the next two dumps taken for the channel
do not count. They can hold samples from before the reconfigure, because the dump queue
may hold a dump formed before it and the next dump spans it. When the notice's spacings
differ from the stored ones, the notice also clears the channel's metric state and DISTORT
as a start does, increments the channel's 2-bit configuration count and stores the new
spacings. Every dump of the channel whose monitor update takes effect decrements a skip
count above 0, whether or not it would have counted. A stale dump and a dump whose update
is suppressed leave the skip count as it is.

Clearing and setting take effect at the end of the cycle that causes them. A read in
cycle c (the host's read-back registers, ``stat_rd_chan``) sees every change that took
effect before cycle c. For the host, c is the cycle of its request (``rb_req``). A register
write, a clear of MON_DISTORT included, takes effect at the end of the cycle after its
``rb_req``. MON_WINDOWS counts an entry in the cycle of its outcome, and MON_OVERRUN counts
a window in the cycle of its end.

The rules above are read as follows where they leave a choice.

* MON_CTRL.EN, W and MON_NOISE_b of a dump are those of its write-back cycle. MON_SHIFT is
  that of the cycle in which the dump is taken, because the tap powers are formed in the
  frame after the take, long before the write-back.
* A dump that the tracking unit discards as stale has no monitor update, so it neither
  counts nor decrements the skip count. "Every taken dump" in the skip rule means every
  dump whose monitor update takes effect.
* A dump with its deadline-miss bit set discards the window whenever its update takes
  effect, also when the skip count or a clear EN keeps it from counting.
* A stale entry is counted in MON_STALE in the cycle in which its outcome would have
  taken effect.
* An earlier entry waits from the end of its window to the cycle in which it is taken,
  that cycle included.
* ``mon_irq`` follows a change of MON_DISTORT or MON_DISTORT_EN that takes effect at the
  end of cycle c from cycle c + 2 on.
* B of an entry is that of the cycle 27 cycles before its outcome. A change of B can meet an
  entry in service only when its channel lost lock after the entry was taken, because the
  write is refused while the channel tracks and learns.

Requests that meet
^^^^^^^^^^^^^^^^^^

============================================  =============================================
requests in the same cycle, same channel      outcome
============================================  =============================================
start and stop                                the start, as for the loops
start or stop and a dump's monitor update     the notice, the update is suppressed
reconfigure and a dump's monitor update       the notice, the update is suppressed
stop and reconfigure                          the channel stops, and the reconfigure is
                                              applied as without the stop: the window is
                                              cleared and the skip count set to 2 (the
                                              next start clears it), and new spacings also
                                              clear the metric state and DISTORT and
                                              increment the configuration count
start, stop or spacing change and an entry    the notice, the entry is stale
outcome
host W1C of DISTORT and an outcome that sets  DISTORT stays set
it
start and host W1C of DISTORT                 DISTORT is clear
window end and an earlier entry waiting       the new window is dropped (MON_OVERRUN)
a host read and any change                    the read sees the state before the change
MON_CTRL write that changes B, while a        the write is refused (error), and nothing
channel tracks with BASE_VALID clear          changes
MON_CTRL write that changes B, and the stop   the write is refused, because the channel
or the ``upd_stop`` update of the last        still tracked in that cycle
learning channel in the cycle of its
``rb_req``
MON_CTRL write that changes B, and a start    the write is taken unless another channel
or spacing change in the cycle of its         learns, and the channel learns with the new B
``rb_req``                                    from its first window
MON_CTRL write that changes B, and the        the write is refused, because the channel
outcome that sets BASE_VALID in the cycle of  still learned in that cycle
its ``rb_req``
============================================  =============================================

A start and a reconfigure of one channel are never sent in the same cycle, because each
correlator service applies at most one command.

The ten tap words give at most 2^41 in a sum over 2^10 dumps, so no sum overflows. The
monitor's state is kept in RAMs behind the wrapper: the window (five sums and n) in one,
the queue entries in a second, and the baseline and counts in a third. Because each RAM has
a single read port, two more hold the latest metrics and counts, one for ``stat_rd_chan``
and one, with sra(base, 8) of each metric, for the host's read-back. The skip count, the stored spacings and the
configuration count are registers per channel. A channel number selects its state by
its low bits, so the channel count must be a power of two.

Setting the noise figure
^^^^^^^^^^^^^^^^^^^^^^^^

MON_NOISE_b is the noise power of one tap of one dump in the units of p. For dumps of N
samples of a band whose ring samples have the mean power P (E[I^2] of the values 2c + 1,
as set by the requantizer's set-point) it is about 2 N P G 2^(-2 SH_b), where
G = 960.4 is the mean of C(k)^2 + S(k)^2 over the correlator's carrier table. The figure
is the band's and is never taken from a channel's own C/N0 estimate, which a second
replica can move. With it removed, the metrics of a clean channel depend on the spacings
and the front end's filtering alone, and a fade does not move them. SH_b is chosen so that
the strongest expected tap stays below 2^15.

Measurement record and status
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``stat_rd_chan`` returns ``stat_mon`` (96 bits, words 12 to 14 of the measurement record)
in the next cycle, beside ``stat_cn0`` and ``stat_lock``.

=====  ========  ==================================================================
word   bits      field of ``stat_mon``
=====  ========  ==================================================================
12     15:0      WA, latest
12     31:16     ELA, latest
13     15:0      RATIO, latest
13     31:16     WRATIO, latest
14     0         MON_VALID, a window's metrics were formed since the last start
14     1         BASE_VALID
14     2         DISTORT
14     15:8      deviation count
14     31:16     window count since the last start, saturating at 65535
=====  ========  ==================================================================

``mon_irq`` is a register, asserted while any channel has both its MON_DISTORT bit and
its MON_DISTORT_EN bit set, one cycle behind them.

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
0x0A0    MON_CTRL         RW      0x00046280  [0] EN, [7:4] W, 4 to 10, [11:8] B, 0 to 8,
                                              [15:12] SMOOTH, [23:16] N, 1 to 255 (other
                                              values of W, B and N refused, and a change of
                                              B while a channel learns)
0x0A4    MON_SHIFT        RW      0x00000404  [4:0] SH_0, [12:8] SH_1, 0 to 16 (others
                                              refused)
0x0A8    MON_NOISE0       RW      0           [31:0] noise power per tap, band 0, unsigned
0x0AC    MON_NOISE1       RW      0           as MON_NOISE0, band 1
0x0B0    MON_TOL0         RW      0x03330333  [15:0] TOL of WA, [31:16] TOL of ELA,
                                              unsigned, 2^-14
0x0B4    MON_TOL1         RW      0x03330333  [15:0] TOL of RATIO, [31:16] TOL of WRATIO
0x0B8    MON_LIM0_0       RW      0x7FFF7FFF  band 0 limits on \|m\| of WA [15:0] and ELA
                                              [31:16], unsigned, 2^-14
0x0BC    MON_LIM1_0       RW      0x7FFF7FFF  band 0 limits of RATIO [15:0], WRATIO [31:16]
0x0C0    MON_LIM0_1       RW      0x7FFF7FFF  as MON_LIM0_0, band 1
0x0C4    MON_LIM1_1       RW      0x7FFF7FFF  as MON_LIM1_0, band 1
0x0C8    MON_SEL          RW      0           [5:0] channel for the read-back below
0x0CC    MON_METRIC0      RO      0           [15:0] WA, [31:16] ELA, latest, of MON_SEL
0x0D0    MON_METRIC1      RO      0           [15:0] RATIO, [31:16] WRATIO, latest
0x0D4    MON_BASE0        RO      0           [15:0] sra(base, 8) of WA, [31:16] of ELA
0x0D8    MON_BASE1        RO      0           as MON_BASE0, RATIO and WRATIO
0x0DC    MON_STATE        RO      0           word 14 of ``stat_mon`` for MON_SEL
0x0E0    MON_DISTORT_LO   W1C     0           DISTORT of channels 31 to 0
0x0E4    MON_DISTORT_HI   W1C     0           DISTORT of channels 63 to 32
0x0E8    MON_DISTORT_EN   RW      0           interrupt enable of channels 31 to 0
         _LO
0x0EC    MON_DISTORT_EN   RW      0           interrupt enable of channels 63 to 32
         _HI
0x0F0    MON_STALE        RO      0           queue entries dropped as stale
0x0F4    MON_OVERRUN      RO      0           windows dropped while their channel's entry
                                              waited
0x0F8    MON_WINDOWS      RO      0           entries whose metrics were formed
=======  ===============  ======  ==========  ==============================================

The counters are 32 bits and wrap. A slip event in the cycle of a SLIP_CLEAR write to the
same channel leaves the flag set.

MON_DISTORT_LO and MON_DISTORT_HI are one 64-bit value: reading the low word latches the
high word for the next read of MON_DISTORT_HI. A write of ones clears the named bits.
Bits of channels at or above the channel count, in MON_DISTORT_LO, MON_DISTORT_HI,
MON_DISTORT_EN_LO and MON_DISTORT_EN_HI alike, read zero and ignore writes. In the one-band
build MON_NOISE1, MON_LIM0_1 and MON_LIM1_1 answer an error, and SH_1 reads zero. A write
of SH_1 above 16 is still refused there, as in the two-band build.

The monitor's registers, like the loop coefficients, should be changed only while no
channel tracks, with two exceptions: EN can be changed at any time, and the read-back,
status and enable registers are meant for use while channels track.

MON_DISTORT_HI returns the high word latched by the last read of MON_DISTORT_LO, zero before
the first such read. With MON_SEL at or above the channel count, MON_METRIC0 to MON_STATE
read zero.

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

First window after a start
~~~~~~~~~~~~~~~~~~~~~~~~~~

The C/N0 of a start is valid from its second window, which ends with the dump of
K = 2^(L+1). The first dump after a start (K = 1) holds only the samples from the start to
the first code epoch, so its prompt magnitude is smaller than that of a full dump in
proportion. Step 13 takes that spread of the window's magnitudes for noise, and a short
first dump lowers the first window's estimate. A first dump much weaker than the rest
saturates the later dumps and raises it instead (above). The error grows as the window gets
shorter and as the C/N0 rises, because the spread then outweighs the noise. The first window still sets CN0_VALID, CODE_LOCK and the loss
count as every window does, so a host that reads the C/N0 or CODE_LOCK just after a start
waits for the second window, and LOSS_WINDOWS of 2 or more keeps a first window alone from
stopping the channel.

The short main path (``make mainpath-short``) runs windows of four dumps on a satellite at
45 dB-Hz. In a run of its test on the small build in the simulator, the first dump after the
handoff held about a fifth of a code period (prompt magnitude 47,581 against 211,200 to
269,624 in the next six dumps), and the first window read 36.61 dB-Hz, equal to the model on
the same dumps.
