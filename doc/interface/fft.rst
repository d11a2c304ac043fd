FFT engine
----------

The FFT engine (``kg_fft_engine``) computes 4,096- and 16,384-point forward and inverse
transforms of 22-bit complex samples, taking four samples per cycle in natural order and
delivering four per cycle in bit-reversed order. A transform of N = 4M points is split by
lane: lane k (0 to 3) receives the M samples x[4t + k]. Each lane runs an M-point radix-2^2
single-path delay feedback pipeline, and all four lanes share one control path and one set
of twiddle tables. The lane results are rotated by combine twiddles and joined by a
four-point radix-2^2 butterfly across the lanes. Every stage rounds and saturates to 22
bits. A per-transform schedule decides which stages halve their results, and the number of
halving stages is delivered as the block exponent.

The large build (``LOG2_MAX`` = 14) has 12 lane stages and both sizes. The small build
(``LOG2_MAX`` = 12) has 10 lane stages and only the 4,096-point size. The engine has no
registers on the register bus and no events.

Ports
~~~~~

===============  ======  =====================  ============================================
port             dir     width                  description
===============  ======  =====================  ============================================
``in_valid``     in      1                      input beat offered
``in_first``     in      1                      first beat of a transform
``in_size``      in      1                      0 for 4,096 points, 1 for 16,384 (large
                                                build only, ignored in the small build)
``in_inverse``   in      1                      1 for the inverse transform
``in_sched``     in      14                     stage-scaling schedule, bit s for stage s
``in_data``      in      4 x 44                 sample k of the beat in [44k + 43:44k]
``flush``        in      1                      complete the open transform with zeros
``out_valid``    out     1                      output beat
``out_first``    out     1                      first output beat of a transform
``out_last``     out     1                      last output beat of a transform
``out_data``     out     4 x 44                 output sample k in [44k + 43:44k]
``out_index``    out     4 x LOG2_MAX           index of output sample k in
                                                [LOG2_MAX(k + 1) - 1:LOG2_MAX k]
``out_exp``      out     6                      block exponent of the transform
``busy``         out     1                      a transform is open or in flight
===============  ======  =====================  ============================================

A sample holds the real part in bits [21:0] and the imaginary part in bits [43:22], both
signed. ``in_size``, ``in_inverse`` and ``in_sched`` are sampled with ``in_first`` and
apply to the whole transform. ``out_exp`` holds the transform's exponent on every output
beat of the transform.

Input and flow
~~~~~~~~~~~~~~

A transform is exactly M = N/4 beats: beat t carries x[4t] to x[4t + 3]. The first beat has
``in_first`` set, and the transform is then open until its M-th beat. Beats may have gaps
of any length, and the next transform may start in the cycle after the last beat of the
previous one, with any size and direction.

The engine moves all its stages forward together, one step per tick. It ticks in the
cycle after it takes an input beat, in the cycle after each zero beat of a flush, and in
every cycle in which no transform is open at the input while samples are still in flight
(the drain). A drain tick feeds a zero sample that belongs to no transform. So a
transform's output is delivered without further input, but while a transform is open and
``in_valid`` is low, the whole pipeline waits, including the output of earlier transforms.

``flush`` completes the open transform: from the next cycle the engine feeds zero beats,
one per cycle, until the transform has its M beats, and its output is then delivered by
the drain. A flush with no open transform does nothing. ``in_valid`` must stay low from
the flush until the transform is complete, and beats offered in that time are ignored.

These input beats are ignored, and the bound checker reports them as protocol errors:

* ``in_valid`` without ``in_first`` while no transform is open;
* any beat during the zero fill of a flush.

``in_first`` on a beat of an open transform is also reported, and the beat is taken as an
ordinary beat of the open transform.

``busy`` is high from the cycle after the first beat of a transform until the cycle of the
last output beat of the last transform in flight. Reset discards every open and in-flight
transform, and no output beat of a discarded transform is delivered.

Stages and schedule
~~~~~~~~~~~~~~~~~~~

Let n = log2 N (12 or 14). A transform runs n radix-2 stages, numbered s = 0 to n-1 in the
order they apply: the n-2 lane stages, then combine stage A (s = n-2) and combine stage B
(s = n-1). Bit s of ``in_sched`` set makes stage s halve its results. Bits n and above are
ignored, so a 4,096-point transform uses bits 11:0. The block exponent is the number of set
bits among bits n-1:0, and the transform of the input equals the output times 2^out_exp
(the forward transform X[k] = sum x[i] e^(-2 pi j ik/N), the inverse with e^(+2 pi j ik/N)
and no 1/N factor).

In the large build, the first two lane stages and the first twiddle pass a 4,096-point
transform unchanged, so both sizes have the same latency.

Arithmetic
~~~~~~~~~~

Let sat(v) clamp v to -2^21 to 2^21 - 1, and let h(v) halve v rounding half to even:
h(v) = floor(v/2) + 1 when v mod 4 = 3, else floor(v/2). A stage result is
R(v) = sat(h(v)) when the stage halves, and sat(v) when it does not. Sums and differences
of two 22-bit values are exact before R.

The rotation rot(b) multiplies by -j in a forward transform and by +j in an inverse one:
rot(re, im) = (im, -re) forward and (-im, re) inverse. It is exact, as it is only taken
inside a sum.

**Lane stages.** Lane k holds y[t] = x[4t + k], t = 0 to M-1. Lane stage s (s = 0 to n-3)
has span L = M / 2^(s+1). For every t with bit log2 L of t clear, a = y[t] and
b = y[t + L] are replaced by y[t] = R(a + b') and y[t + L] = R(a - b'), with b' = b in even
stages. In odd stages, b' = rot(b) when bit log2(2L) of t + L is set, and b' = b otherwise.

**Lane twiddles.** After each odd lane stage s with a block size B = 4L of 16 or more, every
y[t] is multiplied by twiddle e of a table of size B, with

  r = t mod B, r1 = bit log2(B) - 1 of r, r2 = bit log2(B) - 2 of r, r3 = r mod B/4,
  e = r3 (r1 + 2 r2).

**Combine twiddles.** After the last lane stage, y[t] of lane k (1 to 3) is multiplied by
twiddle e = k m mod N of a table of size N, where m is t bit-reversed in n-2 bits.

**Combine stages.** With Z_k the four lane values of the same t,

  u_0 = R(Z_0 + Z_2), u_1 = R(Z_1 + Z_3), u_2 = R(Z_0 - Z_2), u_3 = R(Z_1 - Z_3)

in stage A, and in stage B, with w = rot(u_3),

  lane 0: R(u_0 + u_1), lane 1: R(u_0 - u_1), lane 2: R(u_2 + w), lane 3: R(u_2 - w).

**Twiddle tables.** A table of size B holds, for i = 0 to B/8,

  C(i) = floor(2^17 cos(2 pi i / B) + 1/2),  S(i) = floor(2^17 sin(2 pi i / B) + 1/2),

so C(0) = 131,072 exactly. No entry lies within 10^-6 of a rounding step, so any double
precision evaluation gives the same values. Twiddle e of the table (0 <= e < B) is the pair
(c, s) given below, with o = floor(8e / B), r = e mod B/8 and i' = B/8 - r.

=====  ===========  ===========
o      c            s
=====  ===========  ===========
0      C(r)         S(r)
1      S(i')        C(i')
2      -S(r)        C(r)
3      -C(i')       S(i')
4      -C(r)        -S(r)
5      -S(i')       -C(i')
6      S(r)         -C(r)
7      C(i')        -S(i')
=====  ===========  ===========

**Twiddle multiply.** The value (re, im) multiplied by twiddle (c, s) gives

  forward: sat(floor((re c + im s + 2^16) / 2^17)), sat(floor((im c - re s + 2^16) / 2^17))

  inverse: sat(floor((re c - im s + 2^16) / 2^17)), sat(floor((im c + re s + 2^16) / 2^17))

from the exact products and sums. Twiddle 0 leaves every value unchanged.

Overflow
~~~~~~~~

When every stage halves, the magnitude of a value grows by at most one unit per stage and
per twiddle through rounding, and by a factor 1 + 2^-17 per twiddle, so inputs with
magnitudes up to 2^21 - 256 never saturate. Inputs that fill the square (both parts near full scale) can
saturate at the first twiddle even with every stage halving, since a rotation can raise a
part by up to a factor of the square root of two. A stage may skip halving when its inputs
cannot grow past full scale, such as the first four lane stages of a transform whose input
is nonzero only in its first N/16 samples.

Output order
~~~~~~~~~~~~

A transform delivers M output beats, p = 0 to M-1, in order. Sample k of output beat p is
X[i] with i = bitrev_n(4p + k), the n-bit reversal of 4p + k, and ``out_index`` carries i
(upper bits zero for 4,096 points). ``out_first`` marks beat 0 and ``out_last`` beat M-1.

Latency
~~~~~~~

Output beat p of a transform is delivered in the cycle after the tick that moves it to the
output, which is the tick a fixed number of ticks after the tick that took input beat p:

=============  ===========================  =====================================
build          ticks from input to output   cycles from in_valid to out_valid
                                            when the engine ticks every cycle
=============  ===========================  =====================================
large          4,153                        4,155
small          1,072                        1,074
=============  ===========================  =====================================

The last output beat of a transform therefore leaves 4,155 cycles after its last input
beat in the large build (1,074 in the small build) when the engine ticks every cycle,
which it does in the drain. Both sizes have the same latency in the large build.

Accuracy
~~~~~~~~

The requirement is an SQNR of at least 65 dB per transform against a double precision
transform, for both sizes and directions. ``make test-fft`` measures every transform it
runs against NumPy, with inputs of magnitude up to 2^21 - 256. These are the lowest figures
it reported over all transforms of each size and direction, which were in every case
random samples with every stage halving (for 4,096-point forward, a transform completed
with zeros by a flush):

=============  =========  ============
size           direction  lowest SQNR
=============  =========  ============
4,096          forward    85.3 dB
4,096          inverse    90.5 dB
16,384         forward    84.6 dB
16,384         inverse    84.6 dB
=============  =========  ============

Impulses with no halving stage gave 103 dB or more, and inputs nonzero in their first N/16
samples, with the first four stages not halving, gave 96 dB or more.

Memories
~~~~~~~~

Each lane stage of span L holds L words of 4 x 46 bits (23-bit differences) in a delay
line. Lines of three or more words are one-read one-write RAMs, and shorter ones are
registers. The large build holds 4,095 words (753 Kbit) and the small build 1,023 words.
