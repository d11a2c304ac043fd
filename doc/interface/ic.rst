Interference canceller
----------------------

Each band has its own canceller (``kg_ic_band``) between the front-end interface and the
sample ring. It holds two adaptive notches, which remove continuous-wave tones, and the
requantizer, which turns the 8-bit stream into the 4-bit codes of the sample ring. Every
sample passes through with its band sample index unchanged and its flags unchanged except
for the settle flag, and the 8-bit stream on ``out_i`` and ``out_q`` goes to the
resampler. The canceller takes every sample of the band stream, whose samples are at
least eight cycles apart, delivers it four cycles later and never stalls the front-end
interface.

Notches
~~~~~~~

Each notch is a one-pole, one-zero complex filter whose zero is steered by a normalized LMS
update onto the strongest narrow-band component of its input:

  H(z) = (1 - w z^-1) / (1 - (1 - 2^-K) w z^-1)

The pole sits at the same angle as the zero, inside it by 2^-K, so the notch is about
(2^-K / pi) x 40.92 MHz wide and passes the rest of the band with a gain close to one. The
filter runs on every sample whether or not it is applied. While the notch is engaged its
output replaces the input. While it is released (bypassed), the same filter keeps adapting
as the shadow of the notch, its applied coefficient plays no part in the output, and the
sample passes unchanged. Engaging therefore loads the shadow's coefficient by
construction, and one coefficient register serves both roles.

Each notch also gives a shadow output, the sample as the notch would deliver it if it were
engaged. Notch 0 filters the canceller input. Notch 1 filters the shadow output of notch 0
and, when engaged, subtracts its own estimate of the tone from the output of notch 0. The
two filters therefore form a cascade whether or not notch 0 is engaged, so that the filter
of notch 1 settles on a second tone while notch 0 is still released. Notch 1 engages only
while notch 0 is engaged, disabled or bypassed by control, so that a single tone is taken
by notch 0 and notch 1 is left for a second one.

A notch engages when the magnitude of what its filter removes stands high enough over the
residual floor, the magnitude of the shadow output of notch 1. With both tones of a pair
removed by the cascade, the floor is the band noise, so each notch of the pair sees its own
tone against the noise even though the other tone remains in its own output.

Arithmetic
^^^^^^^^^^

All values are two's complement integers, >>> is an arithmetic shift right (rounding toward
minus infinity), and clamp(v, a, b) limits v to the range a to b. Complex values have an I
and a Q part, and every operation on them below is applied to both parts unless written out.
A notch keeps the following state, all zero after a reset.

==========  ======  ============================================================
symbol      bits    meaning
==========  ======  ============================================================
Z           25      coefficient w in units of 2^-24, complex
Z1          25      the value of Z before the last sample, complex
U           16      filter state (the input of the zero), complex
N           20      magnitude average for the step normalization, unsigned
A           25      magnitude average of the removed part D, unsigned
C           16      hysteresis count, unsigned
E           1       engaged
T           20      settle count, unsigned
DEPTH       10      last depth, signed
==========  ======  ============================================================

The band also keeps the floor F (19 bits, unsigned, zero after a reset), shared by both
notches.

For sample n, a notch takes the filter input x and the pass input p (8 bits each, complex)
and the flags f. Notch 0 takes the canceller input as both x and p. Notch 1 takes the shadow
output of notch 0 as x, the output of notch 0 as p, and the output flags of notch 0 as f.
With the state as it stands before the sample, K = clamp(POLE, 3, 10) and S = STEP from the
notch's control word:

1. W = Z1 >>> 7 (18 bits), the coefficient used by the products. The filter therefore
   runs one sample behind the adaptation (a delayed LMS), so that the update of one
   sample and the products of the next can overlap in the pipeline.
2. P = W U, the complex product in 35 bits:
   P_I = W_I U_I - W_Q U_Q and P_Q = W_I U_Q + W_Q U_I.
3. R = P >>> 17 and D = P >>> (17 + K).
4. y = x - D, the filter output (15 bits).
5. The sample is held when f has the gap, saturation or blank flag. For a held sample
   V = clamp(R, -32768, 32767), otherwise V = clamp(y + R, -32768, 32767).
6. Output: the notch passes p unchanged when f has the gap or blank flag, when E = 0, when
   BYPASS is set or when ENABLE is clear. Otherwise its output is clamp(p - D, -127, 127),
   for a saturated sample too. The shadow output is x when f has the gap or blank flag,
   when BYPASS is set or when ENABLE is clear, and clamp(y, -127, 127) otherwise, whatever
   E is. The output flags are f, with the settle flag (bit 3) also set when T is not 0.
   Then T is decremented when it is not 0.
7. When the sample is not held and FREEZE is clear, the estimators and the coefficient are
   updated, all from the values before the sample except where a new value is named:

   * G = y conj(U) in 32 bits: G_I = y_I U_I + y_Q U_Q and G_Q = y_Q U_I - y_I U_Q;
   * L = floor(log2 N) for N > 0, and 0 for N = 0, and the shift s = S + 2 max(L, 6) - 12;
   * Z = clamp(Z + ((((G << 17) >>> s) + 1) >>> 1), -2^24, 2^24 - 1), the step rounded
     half up;
   * N = N - (N >>> 4) + max(\|V_I\|, \|V_Q\|);
   * A = A - (A >>> 10) + \|D_I\| + \|D_Q\|.

8. U = V and Z1 = the value Z had before the sample, in every case.

Once both notches have taken sample n, the floor is updated from the shadow output s and
the output flags of notch 1. When those flags have none of the gap, saturation and blank
flags, F = F - (F >>> 10) + \|s_I\| + \|s_Q\|, whatever the notch controls are. Then each
notch that updated its estimators for the sample in step 7, notch 0 first, takes

* DEPTH = lg(A) - lg(F), with its new A and the new F, where lg(0) = 0 and, for v > 0 with
  its leading one at bit m, lg(v) = 16 m + the four bits of v below bit m (v[m-1:m-4],
  zeros below bit 0). When the new A is 0, DEPTH = -512 instead, so that a band of
  zero samples engages no notch;
* the hysteresis step below, with the new DEPTH.

A notch that did not update its estimators keeps DEPTH, C and E.

The normalization makes the step nearly independent of the input level, whose mean
squared magnitude is close to 2^(2L - 8). The effective LMS step is about 2^-(S + 3).

Hysteresis
^^^^^^^^^^

The hysteresis step uses ENGAGE, RELEASE, HOLD (0 acts as 1) and SETTLE of the shared
notch registers.

* While E = 0, C = C + 1 when DEPTH >= ENGAGE (and, for notch 1, notch 0 is engaged,
  disabled or bypassed after the same sample), otherwise C = 0. When C reaches HOLD, the
  notch engages: E = 1, C = 0, T = SETTLE, and the ENGAGE event fires.
* While E = 1, C = C + 1 when DEPTH < RELEASE, otherwise C = 0. When C reaches HOLD, the
  notch is released: E = 0, C = 0, and the RELEASE event fires.

DEPTH is the ratio of the removed magnitude to the floor in units of 1/16 of a doubling,
about 0.376 dB. A notch that removes a tone of power J over white noise, with the cascade
removing every tone, gives about 8 log2(1.27 J). The reset values therefore engage at -7 on
a tone about 3.7 dB below the noise power and above, and release below -11, on a tone
more than about 5.2 dB below it. On white noise and satellites below the noise the filter
removes only a narrow slice of the band, and DEPTH stays near -8 (K + 1) or below. Two tones of equal power are
taken one by each notch: the shadow of notch 0 settles on one of them, the filter of notch 1
settles on the other in the shadow output of notch 0, and the floor falls to the noise.
Of two tones of different power, notch 0 usually takes the stronger. For a single tone,
notch 1 can engage while notch 0 is still settling and release once notch 0 has removed
the tone.

The first output sample that carries no settle flag after an engage, of a notch that then
stays engaged, is the settled sample of that notch. Target 4 counts from the first sample
of the tone to that sample (2 ms is 81,840 samples).

Measured behaviour
^^^^^^^^^^^^^^^^^^

With the control word 0x461 and the reset values of the shared registers (HOLD 128 in
``test-ic-tones``), ``make test-ic`` measured the following on 8-bit input. A tone 40 dB
above the noise, quantized like the front-end stream, at 31 kHz, 5.3 MHz, -12.7 MHz,
20.1 MHz or -20.3 MHz settles 2,305 to 2,355 samples after its onset, against 81,840 for
target 4. It is suppressed by 22.6 to 22.7 dB, where the rest is the quantization of the
input, and FREQ is within 140 Hz of the tone (``test-ic-tones``).

Two tones of equal power, together 40 dB above the noise, are taken one by each notch
(``test-ic-equal_tones``). At 2.3 and 3.3 MHz the notches settle 2,324 and 2,579 samples
after the onset, FREQ is within 17 kHz of the tones and the pair is suppressed by 22.1 dB.
When the 3.3 MHz tone vanishes, notch 1 is released 5,587 samples later and notch 0 stays
on the other tone. At -4.1 and -3.9 MHz, 200 kHz apart, the notches settle 2,365 and 2,620
samples after the onset, but each zero is pulled 6 to 26 kHz towards the other tone, so
the pair is suppressed by only 11.7 dB. After both tones vanish, notch 1 is released
6,095 samples later and notch 0 7,142 samples later. Two tones 6 dB apart are suppressed
by 22.5 dB (``test-ic-two_tones``).

A tone sweeping at 20 MHz/ms through 30 MHz stays engaged with 11.3 dB suppression, and
both notches are released 3,203 samples after it vanishes (``test-ic-sweep``). White
noise with a spread signal 25 dB below it leaves DEPTH at -79 and -83, a tone 6 dB below
the noise at -12, and zero samples at -512, and none of them engages a notch
(``test-ic-weak``). 5 ms of noise engage no notch before a late tone does, which is then
suppressed by 17.0 dB (``test-ic-late_tone``). Across a 2,048-sample blanking burst a
settled notch stays engaged and suppresses the tone by 22.0 dB over the first 64 samples
after the burst (``test-ic-held``). A notch settled on a 40 dB tone at 0.85 times full scale
stays engaged when the tone rises to 1.05 and 1.2 times full scale, where 74.6% and 96.0% of
the samples are saturated. On the saturated samples the output then stands 21.7 and 16.3 dB
below the input, no higher than the converter's own error on them (``test-ic-saturated``).

Held samples
^^^^^^^^^^^^

A gap, saturated or blanked sample leaves Z, N, A, F, C, E and DEPTH unchanged. The filter
state advances by the coefficient alone (U = R), so that it stays in step with a tone across
a blanking burst and the tone is removed again from the first sample after the burst. The
settle count T steps on held samples too, and the settle flag is set on them as on any
other sample.

A gap or blanked sample is zero and passes through the notch unchanged. A saturated sample
still holds the tone, clipped at full scale by the converter, and leaves an engaged notch
with the estimate D subtracted (step 6), in the same 8-bit format and with the same
clamping as any other sample. Its flags are unchanged, so the saturation flag travels with
it to the requantizer, the resampler and the snapshot flags. The requantizer updates its
scale on the subtracted sample, because it holds only on the gap and blank flags. The floor
F and the notch after it hold on the sample as on any other saturated one. What remains of
the tone on a saturated sample is the converter's own error, the part of the tone beyond
full scale and the quantization error, plus the error of the estimate.

Erasing a saturated sample to zero, with the blank flag added, was the alternative.
``make acq-tone-loss`` measures both rules on the 20 target 4 trials at fixed gains that
put the tone's peak between 0.9 and 2 times full scale, as the satellite's loss of 1 ms
post-correlation SNR against the same trials without the tone. The loss below is given
where the SNR stands above twice the noise of its own estimate.

=====================  ===========  =============  ===========
tone's peak            saturated    subtracted     erased
(full scale)           samples      (this rule)
=====================  ===========  =============  ===========
0.900                  29.8%        11.5 dB        13.2 dB
0.925                  42.0%        14.3 dB        14.9 dB
0.950                  50.9%        13.4 dB        14.5 dB
0.975                  58.1%        21.3 dB        17.7 dB
1.000                  64.3%        24.1 dB        21.1 dB
1.025                  69.7%        21.2 dB        25.3 dB
1.050                  74.6%        24.3 dB        20.6 dB
1.075                  78.9%        23.0 dB        20.9 dB
1.100                  82.9%        22.3 dB        above 26.8 dB
1.150                  89.9%        above 26.4 dB  above 25.9 dB
1.2 to 2.0             96 to 100%   above 33.9 dB  above 33.9 dB
=====================  ===========  =============  ===========

Subtraction is kept because it loses less where the loss is smallest, at peaks up to 0.95
times full scale. From 0.975 times full scale on, both rules lose 17.7 dB or more, and
neither is better at every peak.

A notch adapts on unsaturated samples only. The saturation flag is set when the I or the Q
code is saturated, so a tone whose peak reaches about 1.24 times full scale saturates every
sample and gives the notch nothing to adapt on. At 1.2 times full scale, with 96% of the
samples saturated, no notch was engaged at the end of any of the 20 captures. Such a tone
is left to the AGC loop, whose step limit widens on an overloaded window.

Frequency report
^^^^^^^^^^^^^^^^

After every sample, the coefficient Z >>> 7 of each notch (18 bits, called W below) goes
through a vectoring CORDIC of 16 iterations on 20-bit data with a 24-bit angle in units of
2^-24 turn. A negative x is first negated with y, and the angle then starts at 2^23,
otherwise at 0. Iteration i (0 to 15) computes, with d = +1 when y < 0 and -1 otherwise,

  x' = x - d (y >>> i),  y' = y + d (x >>> i),  z' = z - d atan_i  (modulo 2^24)

where atan_i = round(2^24 atan(2^-i) / (2 pi)). With x = W_I, y = W_Q and a the final
angle, FREQ = (a[23:4] x 40,920,000) >>> 20, where a[23:4] is signed. FREQ is the tone
frequency in Hz relative to the band centre, in steps of 39.02 Hz, and it is 0 when W is
0. The CORDIC adds up to about 200 Hz of error at full coefficient magnitude, and the
coefficient itself carries the LMS noise.

Controls
^^^^^^^^

Both notches are disabled after reset, and the canceller then passes every sample
unchanged. The control word 0x461 (ENABLE, POLE 6, STEP 4) is the setting the figures
in this section were measured with.

A sample uses the notch control word as it stood in the cycle before the sample reaches
that notch (the cycle before ``in_valid`` for notch 0, the cycle of ``in_valid`` for notch
1), and the shared notch registers as they stand 5 cycles after ``in_valid`` (notch 0) or
6 cycles after it (notch 1). Writes made between samples therefore apply from the next
sample on.

* ENABLE clear holds every state value of the notch at zero (FREQ too) and passes samples
  unchanged, on the output and on the shadow output. Setting it starts the notch from zero.
  Neither fires an event. F keeps stepping.
* FREEZE holds Z, N, A, C, E and DEPTH as for a held sample, while the notch keeps
  filtering with the frozen coefficient (engaged or not) and U and T keep stepping. F
  keeps stepping.
  Clearing it resumes the adaptation from the held values.
* BYPASS passes samples unchanged while the notch keeps adapting, engaging and releasing
  as usual (with its events and settle flags). Clearing it applies the notch again at
  once if it is engaged.
* POLE and STEP take effect from the next sample without touching the state. A change of
  POLE moves the notch's width, and the coefficient needs no change.
* ENGAGE, RELEASE and HOLD act on the next hysteresis step with the count as it stands,
  so a lower HOLD can engage or release at the next sample. SETTLE is loaded at the next
  engage and does not change a running settle count.

Timing
^^^^^^

Each notch adds one cycle to the sample path, which the total latency of four cycles
includes. DEPTH, STATUS and the engage state after sample n are seen by a read requested
8 or more cycles after the ``in_valid`` cycle of sample n, and FREQ by a read requested
40 or more cycles after it. The ENGAGE and RELEASE events of sample n pulse 6 cycles
(notch 0) or 7 cycles (notch 1) after its ``in_valid`` cycle.

Requantizer
~~~~~~~~~~~

The requantizer keeps a scale S of 12 bits, the integer part of a 24-bit accumulator
R (S = R[23:12]), with 8 fraction bits (a scale of S / 256). For the 8-bit samples y_I and
y_Q of sample n, with R the value before the sample:

* z = y x S for I and for Q, a 21-bit two's complement product;
* the ring code is c = clamp(z >>> 9, -8, 7), so code c stands for level 2c + 1 in units
  of z / 256;
* when REQ_CTRL.FREEZE is clear and the sample has neither the gap nor the blank flag,
  with m = \|z_I\| + \|z_Q\| and d = (REQ_TARGET << 4) - m in 22 bits, R is replaced by
  clamp(R + (d >>> K), 0, 2^24 - 1), where K is REQ_CTRL.SHIFT.

Here >>> is an arithmetic shift right (rounding toward minus infinity). The loop holds the
mean of \|z_I\| + \|z_Q\| at REQ_TARGET / 16 levels. The reset value 128 gives 8 levels,
which puts Gaussian noise at a standard deviation of 5 levels, near the best efficiency of
the 16-level quantizer. The reset scale 32 maps the front-end stream back onto its own
codes (an 8-bit sample 16c + 8 gives code c). The time constant is about 2^(K + 12)
divided by the mean of \|y_I\| + \|y_Q\|, in samples.

The update by sample n reaches R two cycles after the cycle in which sample n is on
``out_valid``, well before the next sample. A read of REQ_SCALE requested in the cycle after
that ``out_valid`` cycle or later returns the updated scale.

Events
~~~~~~

=====  ==================  ==============================================================
bit    name                pulse
=====  ==================  ==============================================================
0      ENGAGE              a notch engaged, one cycle per engage
1      RELEASE             a notch was released by its hysteresis, one cycle per release
=====  ==================  ==============================================================

The two notches decide in different cycles, so every engage and release has its own pulse.

Registers
~~~~~~~~~

Offsets are within the band's window. Every register answers two cycles after the
request. A read of an undefined offset, a write of an undefined offset, and a write with
``rb_wstrb`` other than 1111 are answered with an error and change nothing. Undefined bits
read as zero and are ignored on writes.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    REQ_CTRL         RW      8           [3:0] SHIFT K, [8] FREEZE
0x004    REQ_TARGET       RW      128         [15:0] target of \|z_I\| + \|z_Q\| in 1/16 level
0x008    REQ_SCALE        RW      32          [11:0] S; a write sets R to the value << 12
0x020    NOTCH_ENGAGE     RW      -7          [9:0] ENGAGE, signed depth
0x024    NOTCH_RELEASE    RW      -11         [9:0] RELEASE, signed depth
0x028    NOTCH_HOLD       RW      256         [15:0] HOLD, samples
0x02C    NOTCH_SETTLE     RW      2048        [19:0] SETTLE, samples
0x040    NOTCH0_CTRL      RW      0           [0] ENABLE, [1] FREEZE, [2] BYPASS,
                                              [7:4] POLE, [11:8] STEP
0x044    NOTCH0_FREQ      RO      0           [31:0] FREQ in Hz, signed
0x048    NOTCH0_DEPTH     RO      0           [31:0] DEPTH, sign-extended
0x04C    NOTCH0_STATUS    RO      0           [0] ENGAGED (E), [1] SETTLING (T not 0),
                                              [2] FROZEN (FREEZE and ENABLE set),
                                              [3] BYPASSED (ENABLE set, and E clear or
                                              BYPASS set), [31:16] C
0x050    NOTCH1_CTRL      RW      0           as NOTCH0_CTRL
0x054    NOTCH1_FREQ      RO      0           as NOTCH0_FREQ
0x058    NOTCH1_DEPTH     RO      0           as NOTCH0_DEPTH
0x05C    NOTCH1_STATUS    RO      0           as NOTCH0_STATUS
=======  ===============  ======  ==========  ==============================================

A write of REQ_SCALE in the same cycle as an update by a sample leaves the written value.
A write of a read-only register is answered with an error.

Resets
~~~~~~

``band_rst`` clears the pipeline and sets R to its reset value (S = 32) while asserted.
It also clears the state of both notches (every value in the table above, and FREQ) and
F, and drops the frequency reports in flight.
The registers keep their values. The core reset also returns every register to its reset
value.
