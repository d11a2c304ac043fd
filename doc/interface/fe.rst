Front-end interface
-------------------

Each band has its own front-end interface (``kg_fe_band``). In the front-end clock domain
it holds only the write side of an asynchronous FIFO, a drop counter and the gain word
register. Everything else runs in the core clock: the FIFO reader with gap insertion and
the band sample count, the histogram, saturation detection, pulse blanking, DC removal and
the AGC loop. The core side delivers at most one sample every 8 core cycles and never
waits on the canceller.

Sample crossing
~~~~~~~~~~~~~~~

The FIFO holds 16 entries of 13 bits. An entry is a sample or a gap marker.

=======  ==========  ============================================================
bits     sample      gap marker
=======  ==========  ============================================================
12       0           1
11:8     0           count bits [11:8]
7:4      Q code      count bits [7:4]
3:0      I code      count bits [3:0]
=======  ==========  ============================================================

In every front-end clock cycle the writer does exactly one of the following.

* A cycle with ``fe_valid`` and no drops pending writes the sample, or drops it and counts
  one drop when the FIFO is full.
* A cycle with drops pending and a FIFO that is not full writes a gap marker. Its count is
  the number of drops, plus one when ``fe_valid`` is asserted in that cycle, because that
  sample is dropped and counted in the same marker. The drop counter is then cleared.
* A cycle with drops pending, ``fe_valid`` and a full FIFO counts one more drop.

A marker count runs from 1 to 4,095. A count above 4,095 is sent as 0, which marks an
overlong gap. The drop counter saturates at 4,096, so an overlong gap is never mistaken for
a short one.

The reader takes one entry per output slot. A slot opens at most once every 8 core cycles
(two output samples are at least 8 cycles apart). A sample entry gives one output sample.
A marker with count n gives n zero samples with the gap flag set, the first of them in the
marker's own slot. An overlong marker gives no sample and breaks the band timeline.

Band timeline
~~~~~~~~~~~~~

``out_count`` is the band sample index, a 48-bit count of the samples delivered since the
last timeline break, starting at 0. Gap samples are counted like any other, so the count
stays equal to the number of sample clocks at the front end.

A timeline break happens at every assertion of the front-end reset and at every overlong
marker. The core catches the front-end reset in a two-stage reset synchronizer, which
``fe_rst_n`` clears asynchronously, and passes its output through a two-flop synchronizer.
``band_rst`` is therefore asserted from the second rising core clock edge after
``fe_rst_n`` falls to the fourth after it rises. An assertion of ``fe_rst_n`` of any
length, also one shorter than a core cycle that no core clock edge samples, asserts
``band_rst`` for at least one cycle, so the front-end domain and the core restart their
timelines together after every front-end reset. ``band_rst`` is also asserted for one
cycle at an overlong marker, and it reads asserted during a core reset and for four cycles
after it. ``timeline_break`` pulses for one cycle in the cycle after each rising edge of
``band_rst``, and ``timeline_gen`` (8 bits, wrapping) takes its incremented value in that
same cycle. A front-end reset
that is already asserted when the core reset is released is not a break. While
``band_rst`` is asserted, no sample is delivered and the sample count is held at zero.

Processing
~~~~~~~~~~

Every delivered sample n goes through the steps below, in order. For a sample entry, the
I and Q codes c give the levels L = 2c + 1. A gap sample has L = 0 for I and Q and is not
seen by the histogram or the AGC.

1. Histogram and AGC count (raw codes, before blanking).
2. Saturation: the SAT flag is set when the I or the Q code is -8 or +7. Gap samples are
   never saturated.
3. Blanking, with the magnitude M = \|L_I\| + \|L_Q\| (0 to 30), the threshold T and the
   hold-off H of the blanking registers and a hold counter h (16 bits, initially 0).
   A sample triggers when blanking is enabled and M >= T. A sample is blanked when it
   triggers or h is not 0. After a trigger h = H, otherwise h is decremented when not
   0. Every sample (gap samples included) steps h. A blanked sample has L_I = L_Q = 0
   and the BLANK flag set. With blanking disabled, h is held at 0.
4. DC removal, below.
5. Output: ``out_i`` and ``out_q`` are the 8-bit results y, and ``out_flags`` holds gap
   (bit 0), saturation (bit 1), blank (bit 2) and settle (bit 3, always 0).

The 8-bit output is eight times the level, so one output unit is 1/16 of a code step
and level 2c + 1 is 16c + 8 before DC removal.

DC removal keeps an estimate D for I and one for Q, each a 22-bit two's complement number
in level units with 16 fraction bits, and with the shift K from DC_CTRL. With D the value
before sample n:

* r = (D + 2^12) >>> 13, the estimate in output units, rounded half up;
* y = 0 for a gap or blanked sample, otherwise y = clamp(8 L - r, -127, 127);
* when DC removal is enabled and the sample has none of the gap, saturation and blank
  flags, D is replaced by D + (((L << 16) - D) >>> K).

Here >>> is an arithmetic shift right (rounding toward minus infinity). The difference
(L << 16) - D is formed in 23 bits. With DC removal disabled D is held at 0. K above 20
acts as 20.

The update by sample n reaches D two cycles after the cycle in which sample n is on
``out_valid``, well before the next sample. A read of DC_I or DC_Q requested in the cycle
after that ``out_valid`` cycle or later returns the updated estimate.

Histogram
~~~~~~~~~

A write of HIST_CTRL with START set clears the 32 bins and DONE, sets BUSY and counts the
next 2^W non-gap samples, where W is HIST_CTRL.WINDOW (values above 24 act as 24). The I
code c of each sample increments I bin c + 8 and its Q code increments Q bin c + 8, so bin
0 counts code -8. When the window is complete, BUSY clears and DONE is set. Bins are 25
bits and can be read at any time. A START write while BUSY restarts the window. The
histogram is not affected by a band reset.

AGC loop
~~~~~~~~

The gain word g gives the front end an amplitude gain of 10^((g - 32) 0.5 / 20) relative
to nominal, 0.5 dB per step. The loop keeps an accumulator A of 14 bits (6 integer and 8
fraction bits), and the gain word is A[13:8]. While AGC_CTRL.ENABLE is clear, A is held at
AGC_MANUAL << 8 and the window is held empty.

While the loop is enabled, it counts over a window of 2^W non-gap samples (W is
AGC_CTRL.WINDOW, 4 to 20, other values clamped) the number N of I and Q levels with
\|L\| >= AGC_LOOP.LEVEL and the number S of I and Q levels with \|L\| = 15, which are
the levels of the saturated codes -8 and +7. Saturated and blanked samples are counted in
both. At the end of each window:

* E = clamp(N - AGC_SETPOINT, -32768, 32767);
* the step limit m is 4096 (16 gain steps) when S >= 2^(W-3), one sixteenth of the
  window's 2^(W+1) levels, and 256 (one gain step) otherwise;
* P = clamp(E x AGC_LOOP.GAIN, -m, m);
* A is replaced by clamp(A - P, 0, 16383);
* AGC_COUNT takes N.

The wider limit gives the loop a fast attack on overload. A band that saturates heavily is
cut by up to 8 dB in one window, and the one-step limit holds everywhere else. Gaussian
noise reaches the threshold 7.8 dB above the regulated level, so the 8 dB step brings it
back close to that level rather than far below it.

The reset values regulate on level 13, the largest level below full scale. They are
chosen for Gaussian noise with a standard deviation of 3.07 level units, where one complex
sample in 10^5 saturates and 12 of the 131,072 levels of a window reach level 13. A
faster set-up regulates on level 11 with a window of 2^13 samples and a set-point of 18,
which is for the same noise level.

A dominant tone of peak p reaches level 13 only where the noise on its crests carries
them past 12 level units, so the count is close to zero below the crest level and grows
by thousands within one gain step above it. The loop therefore holds the tone at the peak
p* where the crest count meets the set-point. With sigma the noise standard deviation per
component and Q the Gaussian tail, p* solves 2^(W+1) r(p*) = AGC_SETPOINT, where r(p) is
the mean over the tone phase theta of Q((12 - p cos theta) / sigma) + Q((12 + p cos theta)
/ sigma). For the reset values p* is 11.8 for a tone 40 dB above its noise and 10.4 for
one 23 dB above it, below the saturation threshold at 14 in both cases, so S stays below the
threshold and the step limit is one gain step. That limit (0.5 dB per window) keeps the
loop from cutting the gain far below p* each time the crests cross 12. The gain word then
moves between the steps around p*.
``test-fe-agc_tone`` (23 dB) and ``test-fe-agc_tone40`` (40 dB) check the held peak within
1 dB of p* and the absence of saturation.

The level at which a dominant tone is held decides how much of a satellite survives the
4-bit converter and the notches. ``make acq-tone-loss`` measures it on the target 4 trials
(a tone 40 dB above the noise, the satellite at 40 dB-Hz) with the models of the front end,
the canceller and the resampler. It compares the 1 ms post-correlation SNR at the true code
phase and Doppler with that of the same trials without the tone, over 20 trials, at fixed
gains that put the tone's peak at fractions of full scale (16 level units, the edge of the
converter's range).

===========================  =====================
tone's peak (full scale)     loss
===========================  =====================
held by the loop (reset)     15.0 dB
0.600                        22.6 dB
0.625                        12.1 dB
0.700                        16.0 dB
0.730                        20.4 dB
0.750                        10.4 dB
0.755                        9.8 dB
0.770                        15.8 dB
0.800                        15.5 dB
0.875                        10.7 dB
0.900                        11.5 dB
0.950                        13.4 dB
1.000                        24.1 dB
1.2 to 2.0                   above 33.9 dB
===========================  =====================

The loss is least where the tone's crest lies on a decision level of the converter (10, 12
and 14 level units), because there the noise still moves the crest samples between two
codes. Each of these minima is about 2 % of the peak wide, much narrower than the 6 % of one
gain step, so no loop level can hold a tone in one. The reset values regulate on the
decision level at 12 level units and hold the crest between the gain steps on either side
of it, which measured 15.0 dB. A loop that regulated on the level at 14 would move its upper
gain step into saturation, where the loss rises steeply, and a tone whose peak reaches about
1.24 times full scale saturates every sample, so that no notch can adapt to it (the canceller
section gives the figures for saturated samples). The reset values are therefore kept.

Noise that appears 12 dB above the regulated level saturates about one level in four, so a
window reaches the threshold once the noise fills a quarter of it. That window ends with a
cut of 8 dB, after which fewer than one sample in a hundred saturates, and the one-step
limit takes the remaining 4 dB in about 8 windows. With the faster set-up the overload
thus ends within 0.4 ms of its start, where the one-step limit alone would take 24 windows
(4.8 ms). ``test-fe-agc_overload`` checks this with the faster set-up, and
``test-fe-agc_tone_arrival`` checks it for a tone 15 dB above the noise that joins the
noise at the regulated level. A band reset restarts the window and keeps A.

Gain word crossing
~~~~~~~~~~~~~~~~~~

The gain word reaches the front-end domain through the shared handshake synchronizer
(``kg_lib_sync_handshake``). The core offers A[13:8] in every cycle, so ``fe_gain`` follows
A[13:8] within a few cycles of each clock. The source (core) side takes a word into a hold register and toggles a request. The destination (front-end) side
takes the word on the synchronized request edge, presents it on its output for one cycle
and toggles the acknowledge on the clock edge that ends that cycle, at which the word is
delivered.
The source takes its next word once the acknowledge matches the request again.

The request and acknowledge toggles are cleared only while both sides are in reset at
once, through a reset synchronizer in each clock domain. A reset of one side alone stops
that side and keeps both toggles, so every word taken at the source arrives exactly once
and in order through it.

=======================  ==================================================================
reset                    outcome in the synchronizer
=======================  ==================================================================
source alone             The source takes no word while in reset nor at the first clock
                         edge after the release. A word already taken still arrives. The
                         source resumes without sending any word again.
destination alone        The output takes its reset value and no word is presented. A word
                         taken at the source waits and arrives once after the release.
                         A word presented in the cycle in which the reset is asserted is
                         not acknowledged and is presented again after the release.
both at the same time    The channel is emptied: a word that the destination has not yet
                         delivered is dropped, and the output holds its reset value until
                         a new word arrives. Each side resumes a few clock edges of its
                         own domain after the release.
=======================  ==================================================================

In ``kg_fe_band`` the source is reset by the core reset and the destination only while
both the core reset and the band's front-end reset are asserted, so the gain word register
takes 32 only then. A core reset alone lets a word already taken reach ``fe_gain``, so the
gain word ends on the last word the core sent before the reset and holds it. After the
release A is 32 << 8 again and the gain word returns to 32 once the handshake has run. A
front-end reset alone does not touch the crossing, and ``fe_gain`` keeps following A.

Events
~~~~~~

=====  ==================  ==============================================================
bit    name                pulse
=====  ==================  ==============================================================
0      BREAK               timeline break (front-end reset or overlong gap)
1      GAP                 a gap marker with a count from 1 to 4,095 was taken
2      SAT                 a delivered sample has the saturation flag
3      BLANK               a blanked sample follows a sample that was not blanked
=====  ==================  ==============================================================

Registers
~~~~~~~~~

Offsets are within the band's window. Every register answers two cycles after the
request. A read of an undefined offset, a write of a read-only register or of an undefined
offset, and a write with ``rb_wstrb`` other than 1111 are answered with an error and change
nothing. Undefined bits read as zero and are ignored on writes. A register write and a
hardware update in the same cycle leave the written value.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    AGC_CTRL         RW      0x00001000  [0] ENABLE, [12:8] WINDOW
0x004    AGC_SETPOINT     RW      12          [21:0] counts per window
0x008    AGC_LOOP         RW      0x000D0010  [7:0] GAIN, [19:16] LEVEL
0x00C    AGC_MANUAL       RW      32          [5:0] gain word while the loop is disabled
0x010    AGC_GAIN         RO      0x00000020  [5:0] gain word A[13:8], [23:16] fraction
                                              A[7:0]
0x014    AGC_COUNT        RO      0           [21:0] N of the last window
0x020    BLANK_CTRL       RW      0x00001E00  [0] ENABLE, [12:8] THRESHOLD T
0x024    BLANK_HOLDOFF    RW      0           [15:0] hold-off H in samples
0x030    DC_CTRL          RW      0x00001001  [0] ENABLE, [12:8] SHIFT K
0x034    DC_I             RO      0           [21:0] D of I, sign-extended to 32 bits
0x038    DC_Q             RO      0           [21:0] D of Q, sign-extended to 32 bits
0x040    HIST_CTRL        RW      0x00000010  [4:0] WINDOW; [8] START, write 1 to start,
                                              reads 0
0x044    HIST_STATUS      RO      0           [0] BUSY, [1] DONE
0x050    DROPS            RO      0           samples replaced by gap samples
0x054    GAPS             RO      0           gap markers taken, overlong ones included
0x058    SATS             RO      0           samples with the saturation flag
0x05C    BLANKS           RO      0           samples with the blank flag
0x060    TIMELINE         RO      0           [7:0] timeline generation, [8] band_rst
0x068    COUNT_LO         RO      0           sample count [31:0], latches [47:32]
0x06C    COUNT_HI         RO      0           latched sample count [47:32]
0x100    HIST_I[k]        RO      0           [24:0] I bin k at 0x100 + 4 k, k = 0 to 15
0x140    HIST_Q[k]        RO      0           [24:0] Q bin k at 0x140 + 4 k, k = 0 to 15
=======  ===============  ======  ==========  ==============================================

The four event counters are 32 bits and wrap, and only the core reset clears them. The
sample count register is the index of the next sample to be delivered.

Resets
~~~~~~

A front-end reset empties the FIFO on both sides, clears the drop counter, and makes the
port ignore ``fe_valid``. The write side leaves reset on the third rising edge of
``fe_clk`` after ``fe_rst_n`` rises, and the sample offered with the next edge is the
first one written. In the core it breaks the timeline, clears the reader, the hold
counter and the AGC window, and keeps the registers, the DC estimates, the histogram and
the gain.

A core reset (or soft reset) also empties the FIFO on both sides. The front-end domain
drops samples without writing the FIFO and without counting them until the core reset is
released, and the gain word holds. Every core register takes its reset value.

Both sides of the FIFO are reset from the AND of the two resets, through a reset
synchronizer in each clock domain. Either reset therefore clears both pointers at once,
and each side leaves reset on its own clock. While one side is still in reset, its pointer
is zero and the other side sees the FIFO empty (reader) or with room (writer), which is
also true, so no entry is lost, repeated or read before it is written.
