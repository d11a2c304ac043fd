Measurement unit
----------------

The measurement unit (``kg_meas_top``) raises measurement epochs and turns the
correlator's latch reports into measurement records. An epoch is raised every programmed
number of samples of the reference band, or at a rising edge of the time-mark input. It is
sent to the correlator with ``epoch_valid`` and one sample index per band, and
``epoch_pulse`` is asserted in the same cycle. The correlator then reports one latch per
owed service and ``latch_band_done`` once per band. Only one epoch is in collection at a
time.

Epochs
~~~~~~

Each band's position is tracked from its stream: the next sample index of band b is
``band_count`` + 1 of its last ``band_valid`` cycle, or 0 when the band has delivered no
sample since the engine reset or since its last ``band_rst``.

The periodic generator runs while CTRL.PERIODIC is set. Setting it arms the next epoch at
the reference band's next sample index plus PERIOD. An epoch is raised in the cycle in
which the reference band delivers the sample whose index equals the armed value, and the
armed value then advances by PERIOD (the value of PERIOD at that time). While the
reference band's ``band_rst`` is asserted the armed value is PERIOD, so the first epoch
after a band reset falls on sample PERIOD.

The time-mark input passes through a two-stage synchronizer. Every rising edge of the
synchronized level stores the next sample index of every band in TM_LO and TM_HI and
increments TM_COUNT. When CTRL.TM_EPOCH is set, the edge also raises an epoch.

The epoch's index is the armed value for the reference band of a periodic epoch and the
next sample index for every other band and for every band of a time-mark epoch. Bit 16 of
record word 3 tells a time-mark epoch.

An epoch raised while another is in collection, and a time-mark epoch raised in the same
cycle as a periodic epoch, is refused. A refused epoch sends nothing to the correlator,
does not assert ``epoch_pulse``, increments REFUSED and raises event 1. The periodic
schedule advances over a refused epoch. An accepted epoch increments EPOCH_COUNT, whose
new value is the epoch count of its records, and raises event 0.

Collection and records
~~~~~~~~~~~~~~~~~~~~~~

An accepted epoch opens a collection, which closes in the cycle in which
``latch_band_done`` has been seen for every band. Every ``latch_valid`` produces exactly
one measurement record, two cycles later, with a one-cycle ``meas_valid``. The unit reads
the channel's C/N0 and lock flags with ``stat_rd_chan`` in the cycle of the report. A
latch report that arrives while no collection is open still gives a record, with the
fields of the last accepted epoch, and is counted in LATE.

The band and generation of the record are those of the channel's last start, which the
unit keeps from ``start_valid``. The fields of the measurement record are filled as
follows.

=====  ========  ==================================================================
word   bits      source
=====  ========  ==================================================================
0      26:24     ``latch_status``
1      31:0      EPOCH_COUNT of the epoch
2-3    47:0      the epoch's index in the channel's band
3      16        the epoch was raised by the time mark
4      31:0      ``latch_code_phase`` [31:0]
5      15:0      ``latch_code_phase`` [47:32]
6-7    63:0      ``latch_carr_phase``
8      31:0      ``latch_carr_rate``
9      31:0      ``latch_code_rate``
10     15:0      ``stat_cn0``
10     23:16     ``stat_lock``
11     31:0      0, because the latch report carries no code period count
=====  ========  ==================================================================

Registers
~~~~~~~~~

Offsets are within the measurement window. Every register answers two cycles after the
request. A read of an undefined offset, a write of a read-only register or of an undefined
offset, a write with ``rb_wstrb`` other than 1111, and a refused value are answered with an
error and change nothing. Undefined bits read as zero. A 64-bit value is read low word
first, and reading the low word latches the high word.

=======  ===============  ======  ==========  ==============================================
offset   name             access  reset       fields
=======  ===============  ======  ==========  ==============================================
0x000    CTRL             RW      0           [0] PERIODIC, [1] TM_EPOCH, [2] REF_BAND
                                              (1 is refused in a one-band build)
0x004    PERIOD           RW      4092000     epoch period in reference band samples,
                                              values below 8192 are refused
0x008    EPOCH_COUNT      RO      0           accepted epochs
0x00C    REFUSED          RO      0           refused epochs
0x010    STATUS           RO      0           [0] collection open, [9:8] bands done
0x014    TM_COUNT         RO      0           time-mark rising edges
0x018    LATE             RO      0           latch reports outside a collection
0x020    TM_LO(b)         RO      0           at 0x020 + 8 b, band b index at the last time
                                              mark [31:0], latches [47:32]
0x024    TM_HI(b)         RO      0           latched [15:0] of the index above
0x040    EPOCH_LO(b)      RO      0           at 0x040 + 8 b, band b index of the last
                                              accepted epoch [31:0], latches [47:32]
0x044    EPOCH_HI(b)      RO      0           latched [15:0] of the index above
=======  ===============  ======  ==========  ==============================================

The counters are 32 bits and wrap. A write of PERIOD takes effect when the armed epoch
advances.

Events
~~~~~~

=====  ==============================================================================
bit    event
=====  ==============================================================================
0      an epoch was raised and sent to the correlator
1      an epoch was refused
=====  ==============================================================================
