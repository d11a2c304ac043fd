==================
Kriens-GNSS design
==================

Kriens-GNSS is one core clock domain fed by one front-end clock domain per band (two in the
large build, one in the small build). Each band's samples cross into the core through an
asynchronous FIFO and run through a sample path (front-end interface, interference
canceller) that never stalls. The canceller output of each band is written into a sample
ring, from which the correlator lanes serve the channels in 2,048-sample blocks. The same
stream feeds the resampler, which captures snapshots for the acquisition controller. The
acquisition controller runs jobs on the shared FFT engine and hands detected signals to
channels. Dumps from the lanes go to the tracking unit, whose NCO updates go back to the
channels. The measurement unit latches every channel at an epoch, and the host interface
writes three record streams to memory.

::

   fe L1 --[cdc fifo]--> kg_fe --> kg_ic --+--> ring L1 --+
   fe L5 --[cdc fifo]--> kg_fe --> kg_ic --+--> ring L5 --+--> lanes --> dumps --> kg_trk
                                           |              ^ mailbox        |        |
                                           +--> kg_rs --> snapshot --> kg_acq <--> kg_fft
                                                                  | handoff|        |
                                   kg_cg (acquisition and lanes) -+--------+        |
   kg_meas (epoch latch from the lanes) ---------------------------> kg_host <------+
   pps_out <-- kg_fe_pps (band 0) <--[handshakes]--> kg_meas (pulse schedule, time records)

Units
=====

==========================  =======  ===========================================================
unit                        prefix   contents
==========================  =======  ===========================================================
front-end interface         kg_fe    CDC FIFO with gap markers, blanking, DC removal, histogram,
                                     AGC loop, gain word
interference canceller      kg_ic    two LMS notches per band, requantizer to ring codes
resampler and capture       kg_rs    carrier mixer, prefilter, Farrow interpolator, snapshot
code generator              kg_cg    descriptors, code memory, acquisition generator
FFT engine                  kg_fft   radix-2^2 pipeline, four samples per cycle
acquisition controller      kg_acq   job queue, search, CFAR, peaks, dwell, chirp stage, result,
                                     handoff
correlator engine           kg_corr  sample rings, scheduler, lanes, context RAM, mailbox
tracking unit               kg_trk   discriminators, loops, C/N0, lock, reacquisition
measurement unit            kg_meas  epoch generator, time mark, latch collection, records,
                                     pulse schedule and time records (with kg_fe_pps in band 0)
host interface and DMA      kg_host  AXI4-Lite registers, interrupts, AXI4 master, rings
shared blocks               kg_lib   RAM wrappers, synchronizers, CDC FIFO, CORDIC
==========================  =======  ===========================================================

Unit boundaries
===============

The boundaries below are internal to the block and are given here for the designers and
for the bound checkers. Every unit other than the host interface takes the core clock and
the engine reset, which is the core reset combined with the soft reset of the host
interface. The host interface takes the core reset alone.

Register bus
------------

The host interface turns each AXI4-Lite access into one register bus request to the unit
whose window is addressed. ``rb_req`` is asserted for one cycle with ``rb_write``,
``rb_addr`` (the byte offset in the 4 KB window), ``rb_wdata`` and ``rb_wstrb``. The unit
answers with exactly one ``rb_ack`` pulse, one to 16 cycles later, with ``rb_err`` and
``rb_rdata``. ``rb_rdata`` is zero in every other cycle and on writes, so answers can be
ORed. A unit answers every request, with ``rb_err`` set for an offset it does not define or
an operation it refuses. Only one request is outstanding at a time. The host interface
answers SLVERR itself if no acknowledge arrives within 32 cycles. Band units decode
``rb_addr[11:10]`` as the band, and only the addressed band answers.

Events
------

Each unit has an ``evt`` vector of one-cycle pulses, which the host interface collects in
IRQ_STATUS.

Sample streams
--------------

A band stream carries one sample per ``valid`` cycle with its 8-bit I and Q, its four flags
(gap, saturation, blank, settle) and its 48-bit band sample index. Valid cycles are at
least eight cycles apart. No stage stalls the one before it. ``band_rst`` is the core-domain
level of a band's front-end reset, ``timeline_gen`` the band's timeline generation and
``timeline_break`` a pulse when it changes.

Capture and load
----------------

The acquisition controller starts a capture with a one-cycle ``cap_start`` and holds
``cap_band``, ``cap_rate``, ``cap_freq`` and ``cap_tag`` for the whole job. The resampler
answers with exactly one ``cap_done`` or ``cap_abort`` pulse. ``cap_origin`` is the band
sample index of snapshot sample 0, with the resampler's group delay removed, valid from
``cap_done``. A load is started with a one-cycle ``ld_req`` with ``ld_addr`` and
``ld_words``. The host interface then writes the snapshot buffer with ``ld_wr_valid``,
``ld_wr_addr`` (from zero) and ``ld_wr_data``, and answers with exactly one ``ld_done`` or
``ld_err`` pulse, seen by both the acquisition controller and the resampler. The
resampler sets the snapshot metadata from the held ``cap_*`` fields and its valid bit on
``cap_done`` or ``ld_done``, and clears the valid bit at ``cap_start``, ``ld_req`` and on an
abort or load error. ``snap_rd_en`` reads one 128-bit word at ``snap_rd_addr``, returned
``KG_SNAP_RD_LAT`` cycles later on ``snap_rd_data``. The snapshot is read only while no
capture or load is in progress.

Acquisition code generator
--------------------------

``gen_start`` names a code descriptor, a rate and a starting code phase (whole chips in
bits [47:32], fraction in [31:0]). The generator then offers four code samples per beat
with ``gen_valid``, taken with ``gen_ready``, for sample times spaced by one sample at the
rate, and marks the last beat of every transform length with ``gen_last``. It runs until
the next ``gen_start``. Bit k of ``gen_chips`` is the sample k of the beat, 0 for +1 and 1
for -1. ``gen_period`` gives the acquisition controller the code period of the descriptor,
after the clamping rule, from the fourth cycle after ``gen_start``.

Lane code ports
---------------

A lane reads a code descriptor with ``lane_desc_rd_en`` and ``lane_desc_rd_id``, returned
``KG_DESC_RD_LAT`` cycles later. It reads 32 chips of code memory with ``lane_mem_rd_en``
and ``lane_mem_rd_addr`` held until ``lane_mem_rd_ack``, which comes with the data. The
code memory serves the lanes in round-robin order.

FFT engine
----------

The acquisition controller feeds four samples per cycle in natural order with ``in_valid``
and marks the first beat of a transform with ``in_first``, where the size (0 for 4,096,
1 for 16,384), direction and stage-scaling schedule are sampled. Output beats carry the
index of each of their four samples in ``out_index``, the transform's block exponent in
``out_exp`` and ``out_first`` and ``out_last``. ``flush`` completes the transforms in
flight without further input. The FFT engine section of the interface gives the order,
latency and scaling.

Handoff
-------

The acquisition controller sends a start command with a one-cycle ``ho_valid``. The
correlator answers within 8 cycles with one ``ho_resp_valid`` and a status (accepted,
refused busy, refused timeline, refused generation). The command names the channel, band,
code descriptor, the band timeline generation of the capture, the block at which it
applies, and the code phase, code rate, carrier phase and carrier rate at the start of that
block. With ``ho_gen_check`` the command is refused unless the channel's generation equals
``ho_gen``.

Tracking
--------

Dumps go from the correlator to the tracking unit with ``dump_valid`` and ``dump_ready`` as
whole dump records. The same record is offered to the host interface with
``dma_dump_valid``, which never waits. ``start_valid`` tells the tracking unit of every start
with the channel, its new generation and its configuration record, and
``chan_stop_valid`` of every stop. The tracking unit writes the update slot with a one-cycle
``upd_valid``, tagged with the code period count of the epoch at which it applies and the
channel generation, or a stop request with ``upd_stop``. Reacquisition jobs go to the
acquisition queue with ``reacq_valid`` and ``reacq_ready``, and the job is retried while the
queue is full. ``stat_rd_chan`` reads a channel's C/N0, lock flags and shape-monitor state
(``stat_mon``) one cycle later. ``recfg_valid`` tells the tracking unit of every reconfigure
that the correlator applies, with the channel and its new spacings, and the configuration
record of a start carries the spacings too. The tracking unit's ``mon_irq`` level goes to
the host interface, which shows it in IRQ_LEVEL.

Epoch latch
-----------

The measurement unit raises ``epoch_valid`` for one cycle with the epoch's sample index in
every band. The correlator reports one ``latch_valid`` per owed service, with a latch or a
not-latched status, and raises ``latch_band_done`` for one cycle per band when every owed
service of that band has reported.

Time transfer
-------------

The pulse schedule lives in the measurement unit (``kg_meas_pps_sched``), and the part that
must follow band 0's sample clock lives in band 0's front-end interface
(``kg_fe_pps``). Time is band 0's sample index, which both domains count. The FE side keeps
a timeline counter of the samples accepted at the port, dropped ones included. It restarts
at 0 after a reset of either domain and after an overlong gap marker, exactly where the
core's count restarts, so the two counts name every delivered sample alike. The FIFO's
writer sees a core reset through its own reset synchronizer and clears its pointers, its
drop count and any unsent marker, so no sample written before the reset reaches the new
timeline. The bound checker compares the two counts for every sample.

The schedule evaluates the current pulse at every sample of band 0. Its time is the base
(START after an arm, otherwise the last pulse's time) plus the period plus a pending step,
an 80-bit sum of 48 integer and 32 fraction bits that is formed in 32-bit pieces, one per
cycle. The integer is compared with the sample index by the sign of the 48-bit difference,
also in two pieces, so the count's wrap after 79.6 days changes nothing while pulse times
stay within 2^47 samples of the count. The whole evaluation takes eight cycles, the
shortest sample spacing, so it completes before the next sample and sees the state that
the previous one left.

A pulse is frozen one block (2,048 samples) before its index. From the freeze on, writes
of the period, the step and the width apply to the next pulse. A frozen pulse that lies
less than four blocks or not more than the last pulse's width after the last pulse handed
to the FE side is recorded as missed and not handed over, so the FE side never holds two
pulses and its output always has a low interval between pulses. A pulse whose freeze point
has passed when it is first evaluated (after an arm or a step into the past) is recorded
as missed, and when the next one has passed too the schedule disarms with a time error
instead of walking through the past. A pulse missed at the freeze still advances the base,
so the schedule keeps its phase.

The frozen pulse's integer index and width cross to the FE side through a handshake
synchronizer. The FE side compares its timeline counter with the index and raises
``pps_out`` at the edge that accepts that sample, which gives a fixed delay from the
sampling instant when the front end delivers one sample per clock. It reports fired or
late back through a second handshake synchronizer, and the core then makes the record.
Both synchronizers are cleared by a reset of either domain, and every transfer carries a
two-bit timeline tag that the FE side advances when it writes an overlong marker and the
core when it reads one. A reset of either side clears it on both sides. A transfer whose
tag is not the receiver's own is dropped, so a pulse never fires on a timeline it was not
scheduled on, and the core records a pulse in flight across a break as missed. A frozen
pulse therefore gets exactly one record.

Time marks are synchronized in the FE domain by two flops, and the timeline index is
delayed by two registers beside them, so the index taken at the detected rise is the one
that was on the port at the edge where the mark was first sampled. The timestamp crosses to
the core by a third handshake synchronizer with the same tag.

Time records go through a queue of four entries in the measurement unit
(``kg_meas_pps_queue``) to the host interface, which holds the one it is writing until its
write response returns OKAY, as it holds a result. An entry is reserved at each freeze and
kept by the pulse until its record is made, so a frozen pulse never finds the queue full
when its report arrives. The queue offers its head with ``time_valid`` and ``time_rec``,
taken with ``time_ready``. The FE side's ports are ``pps_hand_valid``, ``pps_hand_ready``,
``pps_hand_index`` and ``pps_hand_width`` toward band 0, and ``pps_report_valid``,
``pps_report_late``, ``pps_mark_valid``, ``pps_mark_index`` and ``pps_overrun`` back from it,
all in the core clock.

In pulse-epoch mode each handed-over pulse arms a measurement epoch at its own index, which
gives every channel's code and carrier phase at the pulse's sample. The mode excludes the
periodic and the time-mark epochs, so that a pulse and a mark steered onto the same second
never refuse each other's epochs.
