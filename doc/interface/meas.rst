Measurement unit
----------------

The measurement unit (``kg_meas_top``) raises measurement epochs and turns the
correlator's latch reports into measurement records. An epoch is raised every programmed
number of samples of the reference band, or at a rising edge of the time-mark input. It is
sent to the correlator with ``epoch_valid`` and one sample index per band, and
``epoch_pulse`` is asserted in the same cycle. The correlator then reports one latch per
owed service and raises ``latch_band_done`` once per band. One epoch is in collection at a
time.

In this section cycle numbers are core cycles. An input "in cycle t" is the value sampled
at the rising edge that ends cycle t, and a register written by that edge shows its new
value from cycle t+1.

Epochs
~~~~~~

Each band's position is kept from its stream. The next sample index of band b in cycle t is
``band_count`` + 1 of the band's last ``band_valid`` cycle before t. It is 0 when
``band_rst`` was asserted after that cycle (or in it), and after the engine reset until the
band delivers a sample. A sample delivered in cycle t therefore carries the next sample
index of cycle t.

The periodic generator runs while CTRL.PERIODIC is set. The epoch is armed at a sample
index of the reference band (CTRL.REF_BAND). A write of CTRL that sets PERIODIC, or that
changes REF_BAND while PERIODIC stays set, arms it at N + PERIOD, where N is the reference
band's next sample index in the cycle in which the write is answered. An epoch is decided in
the cycle in which the reference band delivers the armed sample (``band_valid`` with
``band_count`` equal to the armed index and ``band_rst`` clear). The armed index then
advances by PERIOD, taken in that cycle, whether the epoch is accepted or refused. In every
cycle in which the reference band's ``band_rst`` is asserted the armed index is set to
PERIOD, so the first epoch after a band reset falls on sample PERIOD. A band reset in the
answer cycle of an arming write wins. The armed index settles two cycles after an arm or an
epoch, which is shorter than the eight-cycle sample spacing, so no armed sample is missed.

The time-mark input passes through a two-stage synchronizer. A rise is taken in the cycle
that begins at the second rising clock edge at which the input is sampled high (the mark
cycle). The input must hold each level for at least two core cycles. In the mark cycle the
next sample index of every band is stored in TM_LO and TM_HI, and TM_COUNT is incremented.
When CTRL.TM_EPOCH is set, an epoch is decided in the mark cycle.

The epoch's index is the armed index in the reference band of a periodic epoch. In every
other band, and in every band of a time-mark epoch, it is the band's next sample index in
the decision cycle. The index of a band held in reset is 0.

An epoch decided in cycle d is sent with ``epoch_valid``, ``epoch_index`` and
``epoch_pulse`` in cycle d+1, and its collection is open from cycle d+2. An epoch is
refused when, in its decision cycle, a collection is open, a band is held after a time-out
(see Collection time-out), or an epoch is being sent. A time-mark epoch decided in the
same cycle as a periodic epoch is refused too, whatever happens to the periodic one. A
refused epoch sends nothing to the correlator and does not assert ``epoch_pulse``. Two
epochs refused in one cycle add two to REFUSED.

Collection and records
~~~~~~~~~~~~~~~~~~~~~~

A collection closes when ``latch_band_done`` has been seen for every band while it is open.
It is no longer open from the cycle after the last one. An epoch decided in that last cycle
is still refused. A ``latch_band_done`` outside a collection is ignored.

Every ``latch_valid`` produces exactly one measurement record, with ``meas_valid`` asserted
for one cycle two cycles later (a report in cycle L gives its record in cycle L+2). The unit
reads the channel's C/N0, lock flags and monitor state by driving ``stat_rd_chan`` with
``latch_chan`` in cycle L, and takes ``stat_cn0``, ``stat_lock`` and ``stat_mon`` in cycle
L+1. The epoch fields of the
record are those of the collection open in cycle L. A report in a cycle with no collection
open still gives a record, with the fields of the last epoch whose collection opened before
it, and is counted in LATE. Before the first epoch these fields are zero.

The band and generation of the record are those of the channel's last ``start_valid``
before cycle L. They are kept in a table that the engine reset does not clear, so a report
for a channel with no start since the reset carries stale or undefined values (the
correlator reports only started channels). A band number of 2 or more, or of 1 in the
one-band build, gives a zero index. The fields of the measurement record are filled as
follows.

=====  ========  ==================================================================
word   bits      source
=====  ========  ==================================================================
0      3:0       3
0      13:8      ``latch_chan``
0      15:14     band of the channel's last start
0      23:16     generation of the channel's last start (``start_gen``)
0      26:24     ``latch_status``
1      31:0      EPOCH_COUNT after the epoch was accepted (1 for the first epoch)
2-3    47:0      the epoch's index in the channel's band
3      16        the epoch was raised by the time mark
4      31:0      ``latch_code_phase`` [31:0]
5      15:0      ``latch_code_phase`` [47:32]
6-7    63:0      ``latch_carr_phase``
8      31:0      ``latch_carr_rate``
9      31:0      ``latch_code_rate``
10     15:0      ``stat_cn0``
10     23:16     ``stat_lock``
11     31:0      ``latch_periods``
12-14  95:0      ``stat_mon``
15     --        0
=====  ========  ==================================================================

Every bit not listed is zero. The status and the latched values are copied as reported,
so a not-latched report (status 1 to 4) gives a record with zero phases and rates.

Collection time-out
~~~~~~~~~~~~~~~~~~~

The correlator closes a band's part of a collection even when the band is in reset or
silent, after its DEAD_TIMEOUT at most. The unit still bounds every collection, so that a
band that never answers cannot stop the epochs for good. A collection stays open for at
most TIMEOUT cycles, the value of TIMEOUT when the epoch is sent. If it opens in cycle o
and not every band has answered by cycle o+TIMEOUT-1, it closes after that cycle, TIMEOUTS
is incremented, and every band without ``latch_band_done`` becomes held.

While any band is held, epochs are refused as if a collection were open. A held band is
released in the cycle after its ``latch_band_done`` arrives. A band is held for TIMEOUT
cycles at most (the value of TIMEOUT in the last open cycle). Holding keeps the
records right in the usual case of a late band. Its reports arrive with no collection open,
so they are counted in LATE and carry the fields of the timed-out epoch, and no new epoch
can be sent to the correlator while the band's own collection there is still open (the
correlator ignores such an epoch for that band). Only a band that stays silent past the
second time-out is given up. If it answers after that, its late reports carry the fields
of whichever epoch is then current, and its late ``latch_band_done`` closes that band's
part of the next collection.

The reset value of TIMEOUT, 2^25 cycles (about 74.5 ms), is longer than the correlator's
slowest closure with its largest DEAD_TIMEOUT. A time-out raises no event, because the
unit's two event bits are taken.

Registers
~~~~~~~~~

Offsets are within the measurement window. A request in cycle R is answered in cycle R+2.
A read returns the register's value in cycle R+1, and a write takes effect from cycle R+2.
A read of an undefined offset, a write of a read-only register or of an undefined offset,
a write with ``rb_wstrb`` other than 1111, and a refused value are answered with an error
and change nothing. Undefined bits read as zero and are ignored on writes. A 64-bit value
is read low word first. Reading TM_LO(b) or EPOCH_LO(b) latches its bits [47:32] in one
latch shared by all of them, and a read of any TM_HI or EPOCH_HI returns that latch.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    CTRL             RW      0           [0] PERIODIC, [1] TM_EPOCH, [2] REF_BAND
                                              (1 is refused in the one-band build)
0x004    PERIOD           RW      4092000     epoch period in reference band samples,
                                              values below 8192 (four blocks) are refused
0x008    EPOCH_COUNT      RO      0           accepted epochs
0x00C    REFUSED          RO      0           refused epochs
0x010    STATUS           RO      0           [0] collection open, [1] a band is held,
                                              [9:8] bands done in the current or last
                                              collection, [13:12] bands held
0x014    TM_COUNT         RO      0           time-mark rising edges
0x018    LATE             RO      0           latch reports with no collection open
0x01C    TIMEOUT          RW      0x02000000  collection time-out in core cycles, values
                                              below 0x00020000 are refused
0x020    TM_LO(b)         RO      0           at 0x020 + 8 b, band b index at the last time
                                              mark [31:0], latches [47:32]
0x024    TM_HI(b)         RO      0           the latched bits [47:32] in [15:0]
0x040    EPOCH_LO(b)      RO      0           at 0x040 + 8 b, band b index of the last
                                              epoch whose collection opened [31:0],
                                              latches [47:32]
0x044    EPOCH_HI(b)      RO      0           the latched bits [47:32] in [15:0]
0x060    TIMEOUTS         RO      0           collections closed by the time-out
=======  ===============  ======  ==========  ==============================================

Offsets of a band beyond the build's bands are undefined. EPOCH_COUNT and EPOCH_LO change
in the cycle in which the collection opens. REFUSED, TM_COUNT and the event bits follow
their decision by two cycles, LATE and TIMEOUTS count from the cycle after the report or
the time-out. The counters are 32 bits and wrap. A write of PERIOD takes effect when the
armed index next advances or is armed.

Events
~~~~~~

=====  ==============================================================================
bit    event
=====  ==============================================================================
0      an epoch was sent to the correlator (in the cycle after ``epoch_valid``)
1      one or two epochs were refused (two cycles after the decision)
=====  ==============================================================================
