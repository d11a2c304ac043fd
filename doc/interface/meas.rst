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
3      17        the epoch was raised at a pulse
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

Time transfer
~~~~~~~~~~~~~

The unit keeps a pulse schedule on band 0's timeline and drives ``pps_out``, a pulse per
programmed period, whose edges fall at scheduled sample indices. It also timestamps the
time-mark input on band 0's sample clock. Both are done in two parts. The schedule, the
registers and the time records are kept in the core. The comparison that raises the
output and the time-mark capture run in band 0's front-end clock domain (the FE side),
which keeps its own copy of the band sample index.

Times and periods are sample counts of band 0 with 32 fraction bits. A pulse time is an
integer of 48 bits (the band sample index, modulo 2^48) and a fraction of 32 bits. The
period has an integer of 26 bits and a fraction of 32 bits. The step has a two's
complement integer of 27 bits and a fraction of 32 bits. Sums are formed on the 80-bit
value (integer and fraction), the period zero-extended and the step sign-extended, and
wrap modulo 2^48 samples. A difference of two indices is taken modulo 2^48 and read as a
two's complement number, so a time more than 2^47 samples ahead of the count reads as
past.

FE side
^^^^^^^

The FE side is held in reset while ``fe_rst_n[0]`` or ``rst_n`` is low, together with
the write side of the band's FIFO, and it accepts samples from the fourth rising edge of
``fe_clk[0]`` after both are high (a three-stage reset synchronizer). Every assertion of
``fe_rst_n[0]``, however short, also reaches ``band_rst[0]`` in the core (see the front-end
section), so the FE side never restarts its indices without the core. In every ``fe_clk[0]`` cycle out of reset in which
``fe_valid[0]`` is high, one sample is accepted, whether the FIFO writes it or drops it.
Accepted samples are given consecutive indices from 0 after each reset. A cycle in which
the writer writes an overlong gap marker sets the next index to 0, and the sample of that
cycle, if any, is not given an index. Every accepted sample is delivered in the core with
this same index as its band sample index, because dropped samples come back as gap
samples. Samples lost to an overlong marker are the only ones that never arrive.

``pps_out`` is a register in the ``fe_clk[0]`` domain. It is low while the FE side is in
reset. For a pulse with integer index I and width W (in samples) that the FE side holds,
``pps_out`` rises at the ``fe_clk[0]`` edge that accepts sample I, so it is high from the
cycle after that sample is on the port. It falls at the edge that accepts the W-th sample
after sample I (sample I + W, unless an overlong marker restarts the indices in between,
which does not shorten a pulse already raised).
With ``fe_valid[0]`` high in every cycle, the output is high for exactly W cycles and its
rising edge leaves one ``fe_clk[0]`` period after the edge at which sample I was taken.
The pulse time's fraction F is not shown by the edge, which is therefore early by F x
2^-32 samples. F is the quantization error of the pulse and is given in its record.

The FE side holds one pulse at a time. It fires the pulse only if the pulse reaches it
before the cycle in which sample I is accepted. A pulse that arrives in that cycle or
later, by the index difference, is not fired and is reported late. The schedule makes the
pulse reach the FE side about one block (2,048 samples) ahead of I, so a pulse is late
only when the core's count lags the FE side by a block, which needs a run of dropped
samples of nearly that length. A pulse that the FE side holds when it writes an overlong
marker is discarded and never reported.

The time-mark input passes through a two-stage synchronizer in the ``fe_clk[0]`` domain,
and the input must hold each level for at least two ``fe_clk[0]`` cycles. A mark is taken
when the first stage samples the input high at an edge E after sampling it low at the edge
before. Its timestamp is the index of the first sample accepted at edge E or later, so
it names the sample that was on the port when the mark arrived, for any pattern of
``fe_valid[0]``. The synchronizer reads low in reset, so an input that is already high when
the FE side leaves reset gives a mark at the first edge that samples it. The timestamp crosses to the core through a
handshake. A mark taken while the previous one is still crossing is dropped and counted in
OVERRUNS. The crossing takes at most three ``fe_clk[0]`` cycles and eight core cycles, so
marks whose edges E are further apart than that are never dropped at the FE side.

Crossings
^^^^^^^^^

A frozen pulse (its integer index and width) crosses from the core to the FE side, the
FE side's report (fired or late) crosses back, and time marks cross to the core. The
three crossings are cleared by a reset of the core or of the FE side, so nothing in flight
survives either reset. A transfer also carries the number of timeline breaks of band 0
(modulo 4) as its sender counted them. The FE side counts a break when it writes an
overlong marker, the core when it reads one, and both restart at 0 on a reset of either
side. A transfer that arrives with a count other than the receiver's own is dropped
without any other effect, so a pulse, report or mark never crosses a break.

Pulse schedule
^^^^^^^^^^^^^^

The schedule is armed by a write of PPS_CTRL with ARM set. The first pulse is due at the
time in START, and each later pulse at the previous pulse's time plus the period. A step
written into STEP is added once, to the next pulse that is evaluated as frozen or missed
after the write. Pulse times are evaluated when band 0 delivers a sample. A pulse takes
the current value of a 32-bit sequence number when it is frozen or missed as passed, and
the number is then incremented. The core reset clears it, and an arm does not.

When band 0 delivers sample s in cycle d (``band_valid[0]`` high and ``band_rst[0]``
low, with ``band_count[0]`` = s) and the schedule is armed in cycle d, the sample is
evaluated. The evaluation takes the registers and the schedule state as they stand in
cycle d, so it sees every write answered in cycle d or earlier. It forms the pulse time

* T = BASE + PERIOD + STEP,

where BASE is START when no pulse has been frozen or missed since the arm (and PERIOD is
then not added), and otherwise the time of the last pulse frozen or missed, and STEP is
added only while a step is pending. With D = T_int - s (the index difference), the
outcome is:

==================  ================================================================
case                outcome
==================  ================================================================
D > 2048            nothing, the pulse is not yet due
D = 2048            the pulse is frozen (below)
D < 2048            the pulse has passed its freeze point: it is missed with reason
                    2 (passed), unless the previous evaluation also found a passed
                    pulse, in which case the schedule disarms, TIME_ERR is set and
                    no record is made
==================  ================================================================

A frozen pulse is missed with reason 1 (spacing) when the last pulse handed to the FE
side is known and T_int lies less than 8,192 samples or not more than that pulse's width
beyond it (by the index difference, so a pulse before it also counts). Otherwise it is
handed to the FE side with its integer index T_int and the width WIDTH. The last pulse
handed over is kept across a disarm and an arm, and it is forgotten at a core reset and at
every ``band_rst[0]``. A freeze or a passed pulse needs a free entry in the time queue.
When there is none, the schedule disarms and TIME_ERR is set, and the pulse gets no record
and no sequence number.

After a freeze or a passed pulse, T becomes BASE, the pending step is consumed (if the
evaluation added it and STEP has not been written since cycle d), and the sequence number
is incremented. NEXT takes T_int after every evaluation. The outcome takes effect at the
end of cycle d+7, and the next evaluation sees it. A sample delivered while an evaluation
is in progress is not evaluated, which cannot happen while band 0 delivers at most one
sample every eight cycles.

An evaluation is discarded, with no effect, when ``band_rst[0]`` is asserted in any of
the cycles d to d+7, or a write with ARM set is answered in cycles d+1 to d+8. A DISARM
answered in those cycles does not stop it, so a pulse frozen by it is handed over and
fires. A write answered in cycles d+1 to d+7 applies to the next evaluation, and so to the
next pulse when this one is frozen.

A handed-over pulse is in flight until its record is made. The record is fired when the
FE side reports that it raised the output, missed with reason 4 (late) when it reports the
pulse late, and missed with reason 3 (timeline) when ``band_rst[0]`` is asserted before
the report arrives. A report and a ``band_rst[0]`` in the same cycle give reason 3.

A write of PPS_CTRL with ARM set clears the pending step and the schedule's passed
state, sets BASE to START with no period added to the first pulse, sets NEXT to the
integer part of START, and arms the schedule from the cycle in which it is answered.
DISARM disarms it from that cycle. The schedule is also disarmed, with TIME_ERR set, in
the first cycle of each assertion of ``band_rst[0]`` in which it is armed (a front-end
reset of band 0 or a timeline break), so the host must arm it again after either. An arm
answered while ``band_rst[0]`` is held takes effect, and its first evaluation is at the
first sample after the release.

Pulse epochs
^^^^^^^^^^^^

While PPS_CTRL.PULSE_EPOCH is set, every handed-over pulse arms a measurement epoch at
band 0's sample T_int, from cycle d+9 of its freeze on. The epoch is decided in
the cycle in which band 0 delivers that sample, as a periodic epoch is, and is refused by
the same rules. Its index in band 0 is T_int, and in band 1 the band's next sample index
in the decision cycle. The measurement record sets word 3 bit 17 for an epoch raised at a
pulse. The armed pulse epoch is cancelled by ``band_rst[0]`` and by a write that clears
PULSE_EPOCH. PULSE_EPOCH excludes the periodic and the time-mark epochs: a write of
PPS_CTRL that sets it while CTRL.PERIODIC or CTRL.TM_EPOCH is set is refused, and so is a
write of CTRL that sets either bit while it is set. The core-domain time mark of TM_LO and
TM_HI is kept in both modes.

Time records
^^^^^^^^^^^^

Every frozen or passed pulse and every time mark that reaches the core gives one time
record (type 4) in the measurement ring, unless a core or a soft reset of the unit comes
first (see Resets of the time transfer). The records wait in a queue of four entries.
An entry is taken by a pulse at its freeze or when it is missed as passed, and by a time
mark when it arrives. A pulse handed to the FE side keeps its entry until its record is
made, so its record always finds room. A time mark that finds no free entry makes no
record and is counted in OVERRUNS, and it still updates MARK_LO, MARK_HI and MARKS. Entries are freed when the DMA engine takes the record,
which it holds until the record is visible in the ring (see Rings). Records made in one cycle enter the queue in the order in-flight pulse, pulse of an
evaluation, mark.

Cycles here are those of the unit's internal ports (see the design document). An
evaluation of a sample delivered in cycle d makes its record in cycle d+7. A report on
``pps_report_valid`` or a mark on ``pps_mark_valid`` in cycle r makes its record in cycle
r, and so does a ``band_rst[0]`` in cycle r that ends a pulse in flight. A record made in
cycle m is in the queue from cycle m+1, so ``time_valid`` is high from m+1 when no older
record waits, and PULSES, MISSES, MARKS, MARK_LO, MARK_HI and the PPS_IRQ bit of the
record's event show it from m+1. ``pps_irq`` follows PPS_IRQ and PPS_IRQ_EN one cycle
later, from m+2.

=====  ========  ==================================================================
word   bits      field
=====  ========  ==================================================================
0      3:0       record type, 4
0      5:4       kind: 0 fired, 1 missed, 2 mark
0      10:8      reason of a miss: 1 spacing, 2 passed, 3 timeline, 4 late
1      31:0      pulse sequence number, or for a mark the value of MARKS after it
2      31:0      pulse index T_int or mark timestamp, bits [31:0]
3      15:0      bits [47:32] of the same
4      31:0      pulse time fraction, the quantization error in 2^-32 samples
5      31:0      period fraction in force at the evaluation
6      25:0      period integer in force at the evaluation
7      25:0      width handed to the FE side, 0 for reasons 1 and 2
=====  ========  ==================================================================

Words 4 to 7 of a mark's record and words 8 to 15 of every time record are zero.

Time registers
^^^^^^^^^^^^^^

The time registers follow the rules of the unit's other registers. The period and the
step are written fraction first. A write of PERIOD_FRAC or STEP_FRAC is held, and the
write of PERIOD_INT or STEP_INT takes the held fraction with it, so a half-written value
is never used. Reading NEXT_LO or MARK_LO latches bits [47:32] in the latch shared with
TM_LO and EPOCH_LO.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x080    PPS_CTRL         RW      0           [0] ARM and [1] DISARM, write 1, read 0,
                                              [2] PULSE_EPOCH
0x084    PPS_STATUS       RO      0           [0] ARMED, [1] IN_FLIGHT, [2] STEP_PENDING,
                                              [6:4] queue entries in use, 0 to 4
0x088    START_FRAC       RW      0           first pulse time, fraction
0x08C    START_LO         RW      0           first pulse time, integer [31:0]
0x090    START_HI         RW      0           first pulse time, integer [47:32] in [15:0]
0x094    PERIOD_FRAC      RW      0           period fraction, held until PERIOD_INT
0x098    PERIOD_INT       RW      40920000    [25:0] period integer, takes PERIOD_FRAC
0x09C    STEP_FRAC        RW      0           step fraction, held until STEP_INT
0x0A0    STEP_INT         RW      0           [26:0] step integer, two's complement,
                                              takes STEP_FRAC and makes the step pending
0x0A4    WIDTH            RW      4092000     [25:0] pulse width in samples
0x0A8    NEXT_LO          RO      0           integer of the last evaluated pulse time
                                              [31:0], latches [47:32]
0x0AC    NEXT_HI          RO      0           the latched bits [47:32] in [15:0]
0x0B0    MARK_LO          RO      0           last time mark's timestamp [31:0], latches
                                              [47:32]
0x0B4    MARK_HI          RO      0           the latched bits [47:32] in [15:0]
0x0B8    PULSES           RO      0           fired pulse records
0x0BC    MISSES           RO      0           missed pulse records
0x0C0    MARKS            RO      0           time marks that reached the core
0x0C4    OVERRUNS         RO      0           time marks dropped at the FE side or for a
                                              full queue
0x0C8    PPS_IRQ          W1C     0           [0] PULSE, [1] MARK, [2] TIME_ERR
0x0CC    PPS_IRQ_EN       RW      0           one enable per PPS_IRQ bit
=======  ===============  ======  ==========  ==============================================

PERIOD_FRAC and STEP_FRAC read the fraction in force, not the held one, and STEP_INT and
STEP_FRAC read the last step written. The counters are 32 bits and wrap. OVERRUNS adds
two when both kinds of drop fall in one cycle.

These writes are answered with an error and change nothing, besides those of the unit's
general rule:

* PERIOD_INT with bits [25:0] below 8,192 (four blocks) or not above WIDTH;
* WIDTH with bits [25:0] zero or not below the integer of the period in force;
* PPS_CTRL with ARM and DISARM both set, with ARM set while ARMED, or with PULSE_EPOCH
  set while CTRL.PERIODIC or CTRL.TM_EPOCH is set;
* CTRL with PERIODIC or TM_EPOCH set while PPS_CTRL.PULSE_EPOCH is set.

PPS_IRQ bits are set by one-cycle events and stay set until a one is written to them. A
write of one and an event in the same cycle leave the bit set. PULSE is set when a fired
record is made, MARK when a time mark reaches the core, and TIME_ERR when the schedule
disarms itself. The unit's ``pps_irq`` output is the OR of the PPS_IRQ bits whose
PPS_IRQ_EN bit is set, and it is shown in the host's IRQ_LEVEL bit 1.

Requests that meet
^^^^^^^^^^^^^^^^^^

==================================  =========================================================
requests                            outcome
==================================  =========================================================
PERIOD_INT or STEP_INT write and    the write applies to the frozen pulse when it is
a freeze of sample s in cycle d     answered in cycle d or earlier, and to the next pulse
                                    when it is answered in d+1 or later
STEP_INT write answered in cycles   the step stays pending for the next pulse, and the
d+1 to d+7 of a freeze that         frozen pulse consumes the step it evaluated with
consumes a step
WIDTH write and a freeze            as for PERIOD_INT, the frozen pulse takes WIDTH as it
                                    stands in cycle d
ARM and an evaluation in progress   the evaluation is discarded, the arm wins
DISARM and an evaluation in         the evaluation completes, a frozen pulse fires
progress
START write after ARM               no effect on the armed schedule, START is taken at
                                    the arm
band_rst[0] and a report in one     the pulse is missed with reason 3
cycle
band_rst[0] and an evaluation       the evaluation is discarded and the schedule disarms
ARM answered in cycle a and the     the schedule stays armed and TIME_ERR is not set when
first cycle of band_rst[0]          that cycle is before a, it disarms with TIME_ERR when
                                    it is a or later
in-flight record, evaluation        all three records are made, in that order, each taking
record and a mark in one cycle      its own entry (the in-flight one its reserved entry)
freeze and a mark on the last       the freeze takes the entry, the mark is dropped and
free entry in one cycle             counted in OVERRUNS
PPS_IRQ write of one and its event  the bit stays set
==================================  =========================================================

Resets of the time transfer
^^^^^^^^^^^^^^^^^^^^^^^^^^^

====================  ====================================================================
reset                 outcome
====================  ====================================================================
front end of band 0   ``pps_out`` goes low at once and the FE side forgets its pulse and
                      its timeline. The crossings are cleared. In the core the schedule
                      disarms with TIME_ERR (if armed), a pulse in flight is missed with
                      reason 3, and the last handed-over pulse is forgotten. The
                      registers, counters and queued records are kept. After the release
                      the FE index restarts at 0 with the core's band 0 count.
core                  ``pps_out`` goes low at once and the FE side is held in reset until
                      the third ``fe_clk[0]`` edge after the release. The crossings are
                      cleared. Every register, counter and queued record takes its reset
                      value or is lost, and no record is made for a pulse in flight.
soft reset            as a core reset for the measurement unit and band 0's front end.
                      The schedule is disarmed and the time queue is emptied by the
                      engine reset, so the records still queued and the pulse in flight
                      are lost without a record. The queue is not drained first, because
                      the measurement ring can be stopped by the error response that the
                      soft reset is meant to clear, and the soft reset must end. A time
                      record that the DMA engine took before the engine reset is kept and
                      written after the release. PULSES, MISSES and MARKS restart at 0,
                      and the host must write the schedule again and arm it.
====================  ====================================================================

A register access in the first cycle after either release is answered normally.
