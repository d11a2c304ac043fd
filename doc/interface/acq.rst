Acquisition controller
======================

The acquisition controller takes jobs from a 32-entry queue and runs them one at a time,
in the order they were pushed. A job obtains a snapshot (capture, reuse or load), searches
every code phase of every coarse Doppler bin with the FFT engine, tests the peak, optionally
confirms it with a verification dwell, hands a detected signal to a correlator channel and
writes exactly one result record. Every job yields one result, whether it is rejected,
aborted, flushed, refused as invalid or completed.

In the text below N is the transform length of the job (4,096 at the 4,096 rate and 16,384
at the 16,384 rate), n is log2 N, B = N/4 is the number of beats of one transform, K is the
number of non-coherent milliseconds (job word 1 bits [3:0] plus one) and M is the coarse
bin count (job word 1 bits [15:8]).

Registers
---------

The window is at 0x5000. Write-only registers read as zero. Undefined bits read as zero and
are ignored on writes, except in the staging words JOB0 to JOB7, which are stored whole. A
write to a read-only register, an access to an offset not listed, a write with ``rb_wstrb``
other than 1111 and a push into a full queue are answered with SLVERR and change nothing.
Every request is answered two cycles after ``rb_req``.

=======  ==============  ======  ===========  ===============================================
offset   name            access  reset        description
=======  ==============  ======  ===========  ===============================================
0x000    JOB0 to JOB7    RW      0            staging words 0 to 7 of the job descriptor, at
 to                                           0x000 + 4 w
0x01C
0x020    JOB_PUSH        WO      --           any write pushes the eight staging words as one
                                              job, SLVERR when the queue is full
0x024    FLUSH           WO      --           [0] write 1 to flush every queued job
0x028    STATUS          RO      0            [5:0] DEPTH, jobs in the queue; [8] BUSY, a job
                                              has left the queue and its result is not yet
                                              accepted; [9] FULL; [10] FLUSHING
0x02C    JOBS_IN         RO      0            jobs pushed by the host and the tracking unit,
                                              free-running
0x030    JOBS_DONE       RO      0            result records accepted on the result port,
                                              free-running
0x034    SCHED_CODE      RW      0x007F       [13:0] stage-scaling schedule of the code
                                              transform
0x038    SCHED_FWD       RW      0            [13:0] schedule of the forward transforms
0x03C    SCHED_INV       RW      0x0001       [13:0] schedule of the inverse transforms
0x040    DWELL_FACTOR    RW      0x30         [7:0] dwell threshold, unsigned with four
                                              fraction bits
0x044    HO_LEAD         RW      2            [7:0] blocks between the band's current block
                                              and the handoff start block, 1 to 255
0x100    CODE_PERIOD(b)  RW      1,023 (b0)   [15:0] code period in chips of band b, at
                                 10,230 (b1)  0x100 + 0x10 b
0x104    CODE_RATE(b)    RW      107374182    code rate word of band b at zero Doppler
                                 (b0)
                                 1073741824
                                 (b1)
0x108    CODE_AID(b)     RW      4,467 (b0)   [15:0] code rate change per 1/256 Hz of Doppler
                                 59,814 (b1)  in 2^-56 chips per 40.92 Msps sample
=======  ==============  ======  ===========  ===============================================

The band registers of a band that the build does not have are not defined. A schedule is
passed to the FFT engine with the first beat of every transform of its kind. At the 16,384
rate the engine receives {schedule[11:0], 11}, so the two extra stages of the longer
transform halve. The reset values of SCHED_CODE (0x007F) and SCHED_INV (0x0001) are not
zero on purpose. Every engine stage saturates to 22 bits, and the code transform, whose
input is plus or minus 524,288, saturates unless its first seven stages halve, so a zero
schedule would not give a usable search. The reset values are set for snapshots whose 4-bit codes have a
standard deviation of about two. A stronger signal in the snapshot needs more halving stages
in SCHED_INV, because a saturated correlation peak flattens the profile.

Job queue
---------

The queue holds 32 jobs. A host push writes the staging words as they are when JOB_PUSH is
written. The tracking unit pushes with ``reacq_valid`` and ``reacq_ready``. ``reacq_ready``
is high while the queue has room and is low in a cycle in which a host push is entered, so a
host push and a reacquisition push that meet are entered host first, and the reacquisition
job is entered in a later cycle. A host push into a full queue is answered with SLVERR,
changes nothing and raises event 1.

Writing FLUSH marks every job in the queue at that moment as flushed. Marked jobs leave
the queue in order, each with a flushed result, ahead of every job pushed after the write.
The job in progress is not affected. STATUS.FLUSHING reads 1 until the last marked job's
result is accepted, and event 3 is raised then, or at once when the queue was empty.
Except in the cycle in which a job leaves the queue, JOBS_IN equals JOBS_DONE plus DEPTH
plus BUSY.

Soft reset
----------

The host interface raises ``sr_abort`` together with STATUS.SOFT_RST_BUSY when CTRL.SOFT_RST
is written, and lowers it when it asserts the engine reset. While ``sr_abort`` is high a
host push answers SLVERR and changes nothing, and ``reacq_ready`` is low. Event 1 is raised
only for a push into a full queue, as at any other time.

The controller ends the job in progress and then every job in the queue, oldest first, each
with one result of status 7. Queued jobs leave the queue one at a time as usual, whether or
not they were marked by FLUSH, and each is ended as it leaves, so the queue drains at one
job per accepted result. A status 7 result carries words 0, 1 and 9 as described under
Result record, and zeros elsewhere.

Let t be the first cycle in which ``sr_abort`` is high. The job in progress offers its
status 7 result on ``res_valid`` from cycle t + 2, or from t + 3 when its read from the
queue is still under way in cycle t, whatever step it is in, with these exceptions:

* a result offered on ``res_valid`` in cycle t + 1 or earlier was decided before the abort
  and is delivered as it is;
* a job that has reached its handoff step (the handoff decision, the start command and the
  wait for ``ho_resp_valid`` or the 16-cycle time-out) finishes it and yields its own
  result.

No capture, load, search, profile pass, dwell or chirp stage is started from cycle t + 1
on. A capture or load of an aborted job is abandoned, and a later ``cap_done``,
``cap_abort``, ``ld_done`` or ``ld_err`` is ignored. ``sr_abort_done`` is high in every
cycle in which ``sr_abort`` is high, the queue is empty and no job is in progress, which
includes that no result is offered. JOB_DONE is raised for every status 7 result as for any
other. FLUSH_DONE is never raised for a status 7 result, and STATUS.FLUSHING reads 1 until
the result of the last marked job is accepted, as for a flush.

Job checks
----------

A job leaves the queue when the controller is idle. It is refused with status 5 (invalid
job) when any of these holds:

* the band is not present in the build;
* the rate is 16,384 and the build's largest transform is 4,096;
* the snapshot source is 3;
* the bin count M is zero;
* the search needs more milliseconds than the snapshot holds (K > 4 at the 16,384 rate);
* the centre Doppler is outside -2^23 to 2^23-1 Hz;
* a load job's address is not 64-byte aligned, or its length is zero or above 4,096 words;
* handoff is enabled and the channel is not present in the build.

A reacquisition job from the tracking unit always captures, whatever its source field says,
and its result has bit 27 of word 0 set.

Snapshot source
---------------

A capture job computes the centre rate word floor((256 F x 6,878,665 + 2^23) / 2^24), with F
the centre Doppler in Hz (job word 3), then pulses ``cap_start``.
``cap_band``, ``cap_rate``, ``cap_freq`` and ``cap_tag`` hold the job's band, rate, centre
rate word and tag from then until the job's result is accepted. ``cap_done`` starts the
search, and ``cap_origin`` is recorded as the snapshot origin together with the band's
timeline generation at ``cap_start``. ``cap_abort`` ends the job with status 2 (aborted by
band reset) when the band's ``band_rst`` was high or its timeline generation changed since
``cap_start``, and with status 6 (aborted, no samples) otherwise.

A reuse job searches the snapshot in the buffer. It is rejected with status 1 unless
``snap_valid`` is high, ``snap_tag`` equals the job's expected tag (word 1 bits [23:16]) and
``snap_band`` and ``snap_rate`` equal the job's band and rate. Its origin is the one
recorded at the capture that filled the buffer, and its capture generation is
``snap_gen``.

A load job pulses ``ld_req`` with the job's address and length, with the ``cap_*`` fields
held as for a capture. ``ld_done`` starts the search and ``ld_err`` ends the job with status
4. A loaded snapshot has no origin on a band timeline. Result words 10 and 11 are zero, and
a handoff is refused with handoff status 3.

Search
------

Millisecond m of the snapshot is samples mN to mN+N-1. The search reads milliseconds 0 to
K-1. Bin b (0 to M-1) lies at the frequency offset

  f_b = (2b - M + 1) S / 2 Hz

from the centre Doppler, where S is the bin spacing (job word 2). The resampler has already
removed the centre Doppler from a captured snapshot, and a loaded snapshot must have been
mixed the same way.

The search runs these transforms on the FFT engine, back to back:

1. The code transform: one code period from the code generator at the job's rate, started
   at phase 0, as the real input +524,288 for a chip value 0 and -524,288 for 1. Beats
   offered in the first three cycles after ``gen_start`` are not taken, because they can
   belong to the generator's previous stream.
2. For each bin b and millisecond m, in the order b outer and m inner, pair p = bK + m: a
   forward transform F_p of the wiped snapshot millisecond, and an inverse transform I_p
   of the product of that spectrum with the conjugate code spectrum.

Each transform enters the engine as soon as its input is ready, in one fixed order: the
code transform, then the next forward transform whenever fewer than S forward transforms
are ahead of the inverse transforms issued so far, else the next inverse transform. S is the
number of spectrum slots, four for a 4,096-point job of the large build and two otherwise.
F_p writes slot p mod S, and I_p reads it once F_p's last output beat is written and the
code spectrum is complete. With the engine's latency of about four transforms, the engine
then alternates forward and inverse transforms without idle cycles after the first few.
Slot s lies in product buffer s mod 2, at words 4,096 floor(s/2) onwards. ``flush`` is held
low, because the engine delivers its last transforms by draining.

Every transform is fed four samples per beat, sample 4j+l on lane l of beat j, with the real
part in bits [21:0] and the imaginary part in bits [43:22] of the lane. ``in_size`` is 1 at
the 16,384 rate and ``in_inverse`` is 1 for I_p.

Carrier wipe-off
~~~~~~~~~~~~~~~~

The phase of snapshot sample k of millisecond m is the 32-bit value

  phi_k = (k - mN) d_b mod 2^32,

restarting at zero in every millisecond. The bin increment is d_b = d_0 + b d_step mod
2^32, with

  d_0 = floor(((1 - M) S R + 2^23) / 2^24),  d_step = floor((2 S R + 2^23) / 2^24),

both taken modulo 2^32, where R is 8,796,093,022 at the 4,096 rate and 2,199,023,256 at
the 16,384 rate (2^55 over the sample rate in Hz, rounded).

The table index is t = phi_k[31:24]. The table holds C(t) = round(127 cos(2 pi t/256)) and
S(t) = round(127 sin(2 pi t/256)), with halves rounded away from zero; it is generated by
``kg_acq_sincos_gen.py``. With the sample levels I = 2c_I+1 and Q = 2c_Q+1 of the snapshot
byte, the wiped sample is

  re = I C(t) + Q S(t),  im = Q C(t) - I S(t),

exact in 14 bits and sign-extended into the lane.

Spectra and products
~~~~~~~~~~~~~~~~~~~~

Let r(v) = floor((v + 32) / 64) saturated to -32,768 to 32,767. Each output sample of the
code transform, with index k, is stored as the conjugate (r(re), -r(im)) saturated to the
same range, at index k of the code spectrum. Each output sample of F_p is stored as
(r(re), r(im)) at index k of product buffer p mod 2. Both are read back in natural index
order for I_p, and with F = (a, b) and conj C = (c, d) the inverse input is

  re = sat22(floor((a c - b d + 2^10) / 2^11)),  im = sat22(floor((a d + b c + 2^10) / 2^11)),

where sat22 saturates to -2^21 to 2^21-1.

Non-coherent sum and profile
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let e_c, e_f and e_i be the ``out_exp`` of the code transform, of F_p and of I_p, sampled
with ``out_first``, and let s_p = e_f + e_i and s_0 the value of the first pair. Each output
sample y of I_p, at index k, gives

  u = (r(y_re)^2 + r(y_im)^2) >> 4,

a 28-bit value, aligned by d = 2 (s_p - s_0): u << d saturated to 2^28-1 when d is
positive, u >> -d when it is negative. The non-coherent sum of index k is the aligned value
at m = 0 and the sum with the aligned value for later milliseconds, saturated to 2^32-1.
When the bin's last millisecond streams out, the final sum A of index k updates the
profile: at bin 0 the profile cell takes A, at later bins it takes A when A is greater than
the held value. The final sums of bin b also give its bin sum F_b, the sum of its N values of
A, exact in 32 + n bits, and its best cell, the largest A of the bin (A_b at code phase p_b),
ties resolved towards the lowest code phase.

Result word 8 holds the exponent 2 (e_c + s_0) + 62. Words 5 to 7 times 2 to that
exponent are the squared correlation magnitudes of the engine's unscaled transforms.

Peak
----

The peak is the best cell that stands highest above the mean of its own bin. The bins are
weighed in order as their bin sums complete. Let G_b be the smallest bin sum of bins 0 to
b - 1. Bin b (b > 0) is left out when

  F_b > G_b + 2^7 A_b,

because a bin raised that far above the quietest bin without a cell to account for it holds
interference. With h the bin held so far (bin 0 at first), bin b that is not left out
replaces it when

  A_b F_h > A_h F_b,  or F_h = 0 and F_b > 0.

Both sides are exact products of up to 78 bits, so the comparison needs no division, and a
tie keeps the lower bin. The peak (result word 5) is A_h of the bin h held after the last
bin, at code phase p_h (word 2 bits [15:0]) and bin h (word 1 bits [31:24]), the peak's bin. One pass over the
profile in index order then gives the second peak (word 6 and word 2 bits [31:16]), the
largest profile value at a circular distance of at least E from the peak's code phase, where
E is the smallest integer with E L_c at least N (5 for a C/A code at the 4,096 rate), or
zero if every cell is inside. L_c is the code period of the job's descriptor as the code
generator gives it on ``gen_period`` for the code transform. The profile holds the largest
value of every code phase over all bins, so the second peak can exceed the peak when another
bin's floor is higher. The noise floor (word 7) is the mean cell of the peak's bin,
floor(F_h / 2^n).

The chosen bin is refused as interference when its sum stands that far above the smallest
bin sum F_min of all M bins,

  F_h > F_min + 2^7 A_h.

A satellite's own energy raises its bin by its main lobe and the code's sidelobes, about 3
to 5 times its peak, and the bin sums of noise alone differ by a few percent, so the
bin of a satellite alone stays well within the margin at every C/N0. A satellite whose own
bin a tone also raises by more than 2^7 times its peak is refused. A CW tone that the notches leave
raises the bins that bring its lines near lines of the code's spectrum. Where such a line
is not periodic in the millisecond, its correlation varies with the code phase, and its
largest cells can stand above CFAR times their own bin's mean. Those bins exceed the quietest
bin by far more than their largest cells account for, so they are left out and the other
bins are searched in their place (Measured performance, target 4).

Detection test
--------------

The CFAR test passes when the peak's bin is not refused, F_h is not zero and

  peak x 2^(n+4) >= CFAR x F_h,

with CFAR the job's factor (word 1 bits [31:24], four fraction bits). The test compares the
peak with CFAR times its own bin's mean, so a tone or a satellite that raises every cell of
a bin alike raises that bin's threshold with it. A job whose search found every cell zero
fails.

Verification dwell
------------------

When the CFAR test passes and the job enables the dwell, the controller correlates
directly at the peak's bin and at the code phases p-1, p and p+1 (modulo N) around the peak
code phase p, over two milliseconds: 4 and 5 at the 4,096 rate when K is at most 4, and 0
and 1 otherwise. In the latter case result bit 23 is set, because the dwell reuses the
search data.

For lag L and millisecond m the correlation is c = sum over k of x_k s(k - L), where x_k is
the wiped sample as in the search (with the phase restarting at each millisecond) and s(i)
is +1 for chip value 0 and -1 for 1 of code sample i mod N, as the code transform used it.
A descriptor must not be written while a job that names it is queued or running, because
the dwell and the chirp stage copy it again.
The code generator is started for the dwell at ((N - p - 1) mod N) x L_c x 2^(32-n) in
2^-32 chips, with L_c the code period of the job's descriptor as the code generator gives it.
The energy of the millisecond is E_m = sum of re^2 + im^2 of the wiped samples. With
q(v) = floor((v + 512) / 1024) saturated to 16 bits, the dwell power of a lag is the sum over
the two milliseconds of q(c_re)^2 + q(c_im)^2, saturated to 2^32-1, and Q is the largest of
the three lags (ties are resolved in the order p, p-1, p+1). With the dwell energy
W = floor(E_a / 2^20) + floor(E_b / 2^20), the dwell confirms when

  16 Q >= DWELL_FACTOR x W.

For noise alone 16 Q / W has a median of about 20 (Q / W about 1.3), so DWELL_FACTOR is
the threshold in units of the noise power.

A job whose peak's bin is not refused and whose peak fails the CFAR test but passes it at
three quarters of the CFAR factor,

  4 x peak x 2^(n+4) >= 3 x CFAR x F_h,

also gets the dwell when the dwell is enabled, and then confirms only at twice the dwell
factor, 8 Q >= DWELL_FACTOR x W. Result bit 16 of word 14 still reports the CFAR test at the
full factor, and bits 17 and 20 report the dwell and its decision.

The signal is detected (word 0 bit 19) when the CFAR test passes and, with the dwell
enabled, the dwell confirms, or when the second-chance dwell above confirms. A peak whose
bin is refused as interference gets no dwell and is not detected.

Chirp stage
-----------

A detected job whose chirp enable bit (job word 0 bit 23) is set runs the chirp stage after
the search and the dwell. It estimates the fine Doppler around the peak's coarse bin from a
window of P milliseconds with the code wiped at a delay D, and it sets result bit 21. D is
the code phase of the best dwell lag (result word 14 bits [15:0]) when the dwell ran and the
peak code phase p otherwise. The window is milliseconds 6 to 15 (P = 10) at the 4,096 rate
and milliseconds 0 to 3 (P = 4) at the 16,384 rate.

Window and decimation
~~~~~~~~~~~~~~~~~~~~~

Sample k (0 to PN - 1) of the window is snapshot sample k + 6N at the 4,096 rate and k at
the 16,384 rate. It is wiped as in the search, with the peak bin's increment d_b and the
same table, but with the phase

  phi_k = k d_b mod 2^32

running on through the whole window, and despread with s(k - D), the chip value of code
sample (k - D) mod N as in the dwell. The code generator is started at the dwell's phase,
formed with the code period L_c of the job's descriptor as the code generator gives it. With
x_k the wiped and despread sample, the decimated sequence has Q = 64 P samples, 64 per
millisecond:

  y(n) = sum of x_k over k = 64n to 64n + 63 (4,096 rate),

  y(n) = floor((sum of x_k over k = 256n to 256n + 255 + 2) / 4) (16,384 rate),

each part rounded separately. Both parts of y(n) lie within plus or minus 243,840.

Data-bit flip
~~~~~~~~~~~~~

A data bit can change only where a code period begins, at window samples D + iN for i = 0
to P - 1. The flip test therefore sums the window over segments split at those samples.
Segment s (0 to P) holds the samples k with floor((k + N - D) / N) = s, so segment 0 runs
from the start of the window to D - 1 (it is empty when D is 0), segments 1 to P - 1 are
whole code periods and segment P runs from D + (P - 1)N to the end. Boundary s (1 to P) lies
at b_s = D + (s - 1)N, between segments s - 1 and s. The segment sums are

  c_s = sum of x_k over the samples of segment s,

exact, with both parts within plus or minus 62,423,040 (27 bits) at the 16,384 rate and
15,605,760 at the 4,096 rate.

Let b be the bit length of the OR of \|Re c_s\| and \|Im c_s\| over all s (zero when all
are zero) and a_s = c_s >> max(b - 14, 0), arithmetic shifts of each part. The step of
boundary s, with a_s = (u, v) and a_(s-1) = (u', v'), is

  w_s = (u u' + v v', v u' - u v'),

and W is the exact sum of w_s over all P boundaries. Each boundary is measured against the
sum of the other steps,

  R_s = (floor((Re W - Re w_s) / 2^18), floor((Im W - Im w_s) / 2^18)),

  t_s = floor(Re w_s / 2^14) Re R_s + floor(Im w_s / 2^14) Im R_s,

  q_s = floor(Im w_s / 2^14) Re R_s - floor(Re w_s / 2^14) Im R_s.

t_s is the step along its reference and q_s the step across it. A flip at boundary s
reverses w_s but leaves R_s as it is, so t_s turns negative while q_s holds only noise. S is
the sum of \|q_s\| and T the sum of t_s over all boundaries, and t_min is the smallest t_s.
A data-bit flip is flagged (result bit 22) when all of these hold:

* t_min < 0;
* 2P t_min + S < 0, so t_min lies further below zero than half the mean \|q_s\|;
* 2 (T - 2 t_min) > 3 S, so the window holds a signal once the flipped step is turned back.

F is then the lowest s with t_s = t_min, and F is 0 when no flip is flagged.

Both parts of a_s lie within -2^14 and 2^14 - 1. Re w_s lies within -2^29 + 2^15 and 2^29,
and reaches 2^29 only when both parts of a_s and a_(s-1) are -2^14. Im w_s lies within
plus or minus (2^29 - 2^14). Each part of w_s needs 31 bits, each part of W 34 bits and each
part of floor(w_s / 2^14) 17 bits, while both parts of R_s lie within plus or minus 18,432.
\|t_s\| and \|q_s\| stay below 2^31 and S, \|T\| and \|2P t_min\| below 2^36, so the
rule needs no division.

With G the decimation length (64 at the 4,096 rate, 256 at the 16,384 rate), boundary s
falls in decimated sample n_s = floor(b_s / G). Its alternate v_s is the value that sample
takes when the samples from b_s on are negated. With e_s the sum of x_k for k = G n_s to
b_s - 1 (zero when b_s is a multiple of G) and r_s the sum over the whole of sample n_s,

  v_s = 2 e_s - r_s (4,096 rate),

  v_s = floor((2 e_s - r_s + 2) / 4) (16,384 rate),

each part separately. Both parts lie within the range of y(n). When a flip is flagged, the
corrected sequence is y(n) for n < n_F, v_F at n_F and -y(n) for n > n_F. Without a flip it
is y(n). The chirp transform runs on the corrected sequence, so the fine Doppler is that of
the window with the flip removed.

Transforms
~~~~~~~~~~

All three transforms have L = 4,096 points (``in_size`` 0) and the stage-scaling schedules
below, which are constants. The chirp transform yields M = 512 frequencies, spaced
64,000 / 2^14 = 3.90625 Hz apart, from 1,000 Hz below to 996.09375 Hz above the peak bin's
frequency.

===================  ========================  ===========  ===========
transform            input                     Q = 640      Q = 256
===================  ========================  ===========  ===========
chirp filter         h(n), n = 0 to 4,095      0x0FF        0x0FF
data, forward        g(n), n = 0 to 4,095      0xFFC        0xFF0
inverse              the product spectrum      0xE00        0xF00
===================  ========================  ===========  ===========

The data schedules do not halve the first two (Q = 640) or four (Q = 256) stages, whose
inputs are at most a quarter or a sixteenth of the transform long and cannot grow, so the
zero-padded data keep their dynamic range. No input can saturate the data transform or the
product. A full-scale sinusoid at the peak of an output frequency reaches about 85% of full
scale at the inverse output.

The rotations are computed as by ``kg_lib_cordic`` in rotation mode with 22-bit data and 20
iterations, as specified with the tracking unit. Let c be the bit length of the OR of
\|Re y(n)\| and \|Im y(n)\| over all n and of \|Re v_s\| and \|Im v_s\| over all s, whether or
not a flip is flagged, and y'(n) = y(n) x 2^(19 - c) for the corrected sequence y(n) (so every
part lies within plus or minus 2^19). The data input is

  g(n) = CORDIC(y'(n), theta_g(n)) for n < Q, zero for n >= Q,
  theta_g(n) = (2^26 n - 2^17 n^2) mod 2^32,

and the chirp filter input is

  h(n) = CORDIC((524,288, 0), theta_h(n - Q + 1)) for n <= Q + M - 2, zero otherwise,
  theta_h(i) = 2^17 i^2 mod 2^32.

The chirp filter is transformed first and its output H is kept at full width. Each output
sample G(i) of the data transform is multiplied by H(i) of the same index,

  P_re(i) = sat22(floor((G_re H_re - G_im H_im + 2^18) / 2^19)),
  P_im(i) = sat22(floor((G_re H_im + G_im H_re + 2^18) / 2^19)),

and P is fed to the inverse transform in natural index order. The inverse outputs of
indices Q - 1 to Q + M - 2 are the chirp outputs Z(j), j = 0 to M - 1. With the block
exponents e_h, e_g and e_i of the three transforms and the CORDIC gain K, the product of
sqrt(1 + 2^(-2i)) for i = 0 to 19 (about 1.6468),

  X(j) = Z(j) e^(-j pi j^2 / 2^14) 2^(e_h + e_g + e_i + c) / (524,288 x 4,096 K^2)

approximates SciPy's czt of y with M points, w = e^(-2 pi j / 2^14) and
a = e^(-2 pi j 256 / 2^14), the z-transform of y at the frequency of output j.

Peak and fine Doppler
~~~~~~~~~~~~~~~~~~~~~

Each chirp output gives the power m_j = r(Re Z(j))^2 + r(Im Z(j))^2, with r as in the
search (a 32-bit value). The peak J is the largest m_j, ties resolved towards the lowest j.
With A = m_(J-1), B = m_J and C = m_(J+1), the interpolation offset in 1/256 of an output
spacing is

  delta = floor(128 \|C - A\| / (2B - A - C)), negated when C < A,

and zero when J is 0 or M - 1 or when 2B - A - C is zero. It lies within plus or minus 128.
The fine Doppler (result word 4, in 1/256 Hz) is

  word 3 + 1,000 (J - 256) + floor((125 delta + 16) / 32).

When the chirp stage ran, the handoff uses word 4 in place of word 3 for the Doppler D of
its rates. Bit 21 is clear and word 4 is zero when the stage did not run (chirp disabled,
signal not detected or status other than 0).

Reuse of the search data
~~~~~~~~~~~~~~~~~~~~~~~~

Result bit 23 is set when the dwell read milliseconds 0 and 1, or when the chirp stage ran
on milliseconds that the search also read. That is every 16,384-point job whose dwell or
chirp stage ran, and every 4,096-point job with K above 4 whose dwell ran or K above 6 whose
chirp stage ran. The snapshot flags of the chirp window are ORed into word 14 bits [23:20].

Handoff
-------

A detected job with handoff enabled sends one start command. Its fields are:

==================  =====================================================================
field               value
==================  =====================================================================
ho_chan             job word 0 bits [29:24]
ho_gen              job word 6 bits [7:0]
ho_gen_check        job word 6 bit 8
ho_band, code id    the job's band and code descriptor
ho_timeline_gen     the band's timeline generation at the capture
ho_block            T = the band's current block (``band_count`` >> 11) plus HO_LEAD
ho_code_phase       code phase at the first sample of block T, see below
ho_code_rate        CODE_RATE(b) + floor((D x CODE_AID(b) + 2^23) / 2^24)
ho_carr_rate        floor((D x 6,878,665 + 2^23) / 2^24)
ho_carr_phase       carrier phase at the first sample of block T, see below
==================  =====================================================================

D is the coarse Doppler of result word 3, or the fine Doppler of word 4 when the chirp stage
ran. With the origin O of the snapshot (48 integer and
16 fraction bits), the interval is Delta = 2^27 T - O in 2^-16 samples. Delta is positive,
because the origin lies before the band's current block. The code phase at
the origin, in chips with 32 fraction bits, is

  phi_0 = ((N - p) mod N) x P x 2^(32-n),

where P is CODE_PERIOD(b), and the code phase at block T is

  phi = phi_0 + floor((ho_code_rate x Delta + 2^15) / 2^16),

whose whole chips are reduced modulo P. The carrier phase at the origin is taken as zero,
so ho_carr_phase is floor((ho_carr_rate x Delta + 2^15) / 2^16) modulo 2^32.

No command is sent, and the handoff status is 3, when the band's timeline generation
differs from the capture's (or the snapshot was loaded). Otherwise the correlator's
``ho_resp_status`` is recorded. No answer within 16 cycles is recorded as refused busy.
Handoff status 5 is recorded when handoff is enabled and the signal is not detected, and 0
when handoff is disabled or the job ended before its search.

Result record
-------------

The result is offered on ``res_valid`` and held until ``res_ready``. Word 9 counts the
cycles from the cycle the job left the queue to the first cycle of ``res_valid``. The
acquisition section of the record is:

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
12     31:0      dwell power Q of the best lag
13     31:0      dwell energy W
14     15:0      code phase of the best dwell lag
14     16        CFAR test passed
14     17        dwell ran
14     23:20     OR of the snapshot flags (``snap_ms_flags``) of every millisecond the job
                 read
14     29:24     exponent e_c of the code transform
15     31:0      handoff start block T, bits [31:0]
=====  ========  ==================================================================

A result that ends before the search (status other than 0) carries words 0, 1 and 9, and
zeros elsewhere. Words 10 and 11 are zero unless the snapshot came from a capture. Word 3
of a completed job is the coarse Doppler (2 centre + (2b - M + 1) S) x 128 of the peak's
bin b.

Events
------

===  =================  ==========================================================
bit  name               event
===  =================  ==========================================================
0    JOB_DONE           a result record was accepted on the result port
1    QUEUE_FULL         a host push was refused because the queue was full
2    HANDOFF_REFUSED    a result with handoff status 2, 3 or 4 was accepted
3    FLUSH_DONE         the last job marked by a FLUSH write yielded its result
===  =================  ==========================================================

Memories
--------

The code spectrum, the two product buffers, the non-coherent sum and the profile hold
16,384 words each in the large build (4,096 in the small build), in four banks of a quarter
each. Sample k lies in bank k[n-1:n-2] XOR k[1:0] at address k[n-1:2], so four consecutive
indices (natural order) and the four indices of one engine output beat fall into four
different banks. The engine delivers sample k of output beat p at the bit reversal of
4p + k, so the four indices of a beat differ in bits [n-1:n-2] only. The job queue is a
32-word memory of 257 bits (the descriptor and the reacquisition bit).

The chirp stage has memories of its own in both builds: the decimated sequence (1,024 words
of 38 bits), the chirp filter spectrum in engine output order (a memory of 1,024 words of 44
bits per lane), the product spectrum in four banks like the search buffers (4,096 samples of
44 bits) and the chirp output powers (512 words of 32 bits).

Measured performance
--------------------

Target 1 is measured by ``make test-acq-target1`` (20 trials) and ``make
test-acq-target1-100`` (100 trials). Each trial loads a 4.096 Msps snapshot written by the
NumPy generator (C/A code of satellite 1 at 40 dB-Hz, 3,200 Hz and a code phase of 1,000
samples, or noise alone) and runs one job of 77 bins spaced 263 Hz, four non-coherent
milliseconds, CFAR factor 6.0, the dwell at its reset factor of 3.0 and the chirp stage, with
the FFT engine and the code generator of this block. The same trials measure target 2, the
fine Doppler of every detected signal against the true 3,200 Hz.

The second-chance dwell was chosen from the NumPy model of the search and the dwell, on
1,100 signal and 844 noise snapshots from seeds other than those of the trials, and 6,844
noise-only dwells. Without it the model detects 98.8 % of the signals. Of the misses, ten in
1,100 fail the CFAR test and three fail the dwell. With it the model detects 99.55 %, and
the false-alarm rate is estimated at 0.1 %. It is the product of the CFAR pass rate of noise
(2.0 % at 6.0 and 97 % at 4.5) and the dwell pass rate of noise (4.2 % at 3.0 and none of
6,844 at 6.0). Lower CFAR and dwell factors alone gained no more than 0.4 % of detection at a
false-alarm rate of 0.2 %. The study was made before the chirp stage and the per-bin floor,
while the CFAR test took the mean of the whole surface. Its script is not in the tree, and
no make target repeats it.

The 100-trial run (``make test-acq-target1-100``) with the per-bin floor detected 99 of 100
signals, all within one sample of the true code phase, and raised 1 false alarm in 100
noise-only trials. With the chirp stage every job took 642,050 to 674,982 cycles, and the
fine Doppler RMS error was 4.29 Hz over the 99 detections (largest 9.96 Hz), with no
data-bit flip flagged. The run was made before the peak's products were split for timing,
which adds 46 cycles to every job and changes no result. The false alarm (noise trial 45)
passed the CFAR test at 6.36 times its bin's mean and the dwell at its full factor (16 Q / W
of 52.4). The miss (signal trial 23) has its peak on a noise cell (code phase 2,958, 5.49
times its bin's mean), which no dwell at the peak can recover. On the earlier release, whose
CFAR test took the mean of the whole surface, ``make test-acq-target1-100`` also detected 99
of 100 with one false alarm of the same dwell ratio. The same target on the RTL without the
second-chance dwell, before the chirp stage was built, detected 98 of 100. The margin on
the detection target is therefore one trial, and the false-alarm count is at its limit of 1
in 100.

The 20-trial run (``make test-acq-target1``) with the chirp stage and the per-bin floor
detected 20 of 20 signals, all within one sample, with no false alarm in 20 noise-only
trials. The fine Doppler RMS error was 3.27 Hz over the 20 detections (largest 6.37 Hz),
against 25 Hz, and no trial flagged a data-bit flip. Every job took 645,576 to 675,009
cycles, the longer ones with the chirp stage.

``make test-acq-levels`` runs the same job on one snapshot each of satellite 1 at 50, 55 and
60 dB-Hz, whose own energy raises its bin. All three were detected at code phase 1,000 in
bin 50, with the peak 89.8, 231.1 and 433.8 times the mean of its own bin.

Target 4 places a CW tone 40 dB above the noise next to the target 1 signal.
``make acq-tone-search`` runs the NumPy model of the search and the dwell on the snapshots of
trials 1 to 100 of ``make target4``, produced by the models of the front end, the canceller
and the resampler with the AGC at its reset values. The tone raised most bins, and 69 to 72
of the 77 bins were left out in every trial. The peak's bin was refused in 60 trials. No
trial was detected away from the satellite: 14 peaks away from it passed the CFAR test at
the full factor in a bin that was not refused (the largest at 7.04 times its bin's mean),
and the dwell confirmed none of them. The satellite was not detected in any trial either.
In the same 100 trials without the tone no bin was left out, 60 trials were detected within
one sample of the satellite and none elsewhere, and the bin of a peak on the satellite stood
at most 51.4 times the peak above the smallest bin sum, against the refusal's 128. The
satellite's post-correlation SNR under the tone is 15.0 dB below that of the same trials
without it (``make acq-tone-loss``, front-end section).

The flip test is measured on the windows of these trials by ``make acq-flip-margin`` after
``make test-acq-target1-100``. It rebuilds the chirp window of each of the 99 detected
signals from its snapshot, with the code wiped at the job's delay and one sample either
side, and applies the model's flip test, whose flag at the job's delay matches the record in
every trial. None of the 99 windows at the job's delay or one sample early is flagged, and
1 of 99 one sample late is (signal_72 in the records, whose lowest step lies at 1.06 of the
threshold and whose sum along at 1.02 of the signal condition). ``make acq-flip-study``
applies the model to windows of its own seeds, each with a code phase drawn at random and
its flip, if any, at boundaries 1 to 10 in turn. It fails when more than 1 in 100 windows
without a flip at the true delay is flagged or fewer than 95 in 100 flips are found at their
boundary and corrected. At 40 dB-Hz it flags 1 of 400 windows without a flip at the true
delay, 4 with the code wiped one sample early, 12 one sample late and 8 of 400 windows of
noise alone. It finds and corrects 385 of 400 flips: 318 of the 320 between whole code
periods, 35 of 40 at boundary 1 and 32 of 40 at boundary 10. A flip at an end boundary is
found less often because the step across it is formed with a partial period, and the misses
there have a shorter side of 75 to 2,997 samples. At 45 dB-Hz it flags none of the 200
windows without a flip at any of the three delays and 1 of 200 of noise alone, and finds 195
of 200 flips, the five misses at end boundaries with a shorter side of at most 306 samples.

The chirp path is measured by ``make test-acq-chirp``, which drives the chirp stage and the
FFT engine with 47 windows and checks every segment sum, alternate, chirp output, exponent,
flip flag and fine Doppler against the model. Each decimated sample enters as 64 or 256
wiped samples that share its sum, or two sums split at the flip where one falls inside it.
The outputs are compared with SciPy's czt of the sequence after the flip correction. The
sequences are, for both window lengths, full-scale uniform noise, full-scale values at the
corners of the square, Gaussian noise of standard deviation 6,000, a full-scale tone, a tone
in noise and values of at most 3, and a tone in noise whose sign flips at boundary 5 of a
10 ms window. For the flip test there are also, for both window lengths, a tone in noise
with the millisecond-sum signal to noise ratio of a 45 dB-Hz signal (31.6) whose sign flips
at each boundary in turn with the code phase in the middle half of the period, three tones
at the ratio of a 40 dB-Hz signal (10) without a flip, and flips at the first boundary with
code phases 3 and N - 2 and at the last with code phases 2 and N - 1. The other windows
have code phases drawn at random. Three windows of each length hold segment sums at the
ends of their range with the code phase at 0, whose parts after the shift are -2^14 or
2^14 - 1: two successive sums with both parts at -2^14 among sums at -2^13, sums at
2^14 - 1 followed by sums at -2^14 (a flip at boundary 6 of the 10 ms window and 3 of the
4 ms window), and a sequence of mixed signs. The model flags none of the windows without a
flip or of Gaussian noise, and no flip whose shorter side is 1 or 3 samples, which the test
does not require. It flags every other flip of the 10 ms window at its own boundary. In the
4 ms window it misses the flip at boundary 2 (code phase 11,160) and the one at the first
boundary with code phase N - 2. With four boundaries a flip weakens the reference of every other boundary, so
the window's sum along the references falls below the signal condition. These two misses
are reported as known and do not fail the test. The bench matches the model in every case,
in the flag and in every c_s, v_s, w_s, t_s and q_s. The lowest SQNR of the three passes
together was 74.6 dB with the 10 ms window (Gaussian noise) and 83.5 dB with the 4 ms
window, whose data fill a sixteenth of the transform. The chirp stage took 28,355 to 28,358
cycles from its start to its fine Doppler with the 10 ms window and 34,217 to 34,220 with
the 4 ms window in that bench, where the window arrives at one beat a cycle. Each output's
power is written six cycles after the engine gives the output, with its squares formed as
partial products in one cycle and summed in the next.
