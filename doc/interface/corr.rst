Correlator engine
=================

The correlator engine writes each band's sample stream into a sample ring and serves every
active channel once per 2,048-sample block with one of NLANE lanes. A lane takes two samples
per cycle for one channel, wipes the carrier, correlates five code replicas and closes a dump
at every code epoch. Between blocks the lane saves the channel's context into the context
RAM and restores the next channel. Every change from outside reaches a channel through its
mailbox, which has a command slot (host and handoff) and an update slot (tracking unit).

Sample ring
-----------

Each band has a ring of four blocks of 2,048 samples in 512 words of 128 bits. A sample with
band sample index n is byte ``n[3:0]`` of word ``n[12:4]``, with the I code in bits [3:0] and
the Q code in bits [7:4]. The block index is ``n >> 11`` and its slot is ``n[12:11]``.

Each slot has a flag word, the OR of the flags (gap, saturation, blank, settle) of every
sample written into the block. A block whose first sample seen since the last band reset is
not at offset 0 also gets its gap flag, and so does a block in which a sample index does not
follow the one before it. Samples that were never written keep the ring's old contents. A
block is complete when its sample at offset 2,047 is written. The band's complete count is
then the block index plus one. Block N may be served while the complete count is at most
N + 3, because block N + 4 reuses its slot.

A band reset (``band_rst`` asserting while the engine runs, or a change of ``timeline_gen``)
breaks the ring. The complete count and the flag words are cleared, a lane serving a channel
of the band is abandoned without saving, and every running channel of the band stops with
the band-reset and slip status bits. A channel whose start is still pending is no longer
scheduled, and its start is cleared as a missed command, as is every other pending command
for the band. No channel of the band is granted while ``band_rst`` is asserted.

The engine leaves its own reset with every band taken as in reset. A ``band_rst`` that is
still asserted at that point is therefore no break, whether it is released before, with or
after the engine's reset, and it raises no event. This matches the front end, which keeps the
timeline generation in the same case. The ring stays empty until ``band_rst`` is released.

Scheduler
---------

A channel is scheduled from the acceptance of its start until it stops, and it keeps its
band and the index of its next block. It is eligible when it is in no lane, no start
preparation is pending for it, and its next block is complete and not held by the band's
epoch hold (see Epoch latch). Free lanes take eligible channels in round-robin order: the search starts
at the channel after the last one granted, and the lowest-numbered free lane is filled
first, one grant per cycle. A channel is in at most one lane and is served for its blocks in
order, each exactly once. Its next block is incremented when the lane releases it.

A band reset wins over a start and a grant in the cycle in which it breaks the ring. A start
that the mailbox took as the reset began reaches the scheduler in that cycle and is not
scheduled (the mailbox clears its command as missed), and no channel of the band is granted
in that cycle. A grant whose channel's band breaks in the next cycle is dropped before its
service is sent, and the lane is not abandoned for the band it served before.

A channel whose next block N has not been granted when block N + 3 completes has missed
its deadline, because block N + 4 overwrites its slot. Such a block is still served, but
without samples: every sample value is taken as zero while both NCOs, the code generator and
the dumps advance as usual, so the phases stay exact. The miss is recorded when the block is
granted: the sticky deadline status bit is set, the deadline counter is incremented and
event 0 is raised. A lane checks the block again when its first sample pair is due, because
a memory code's wait for its code memory words can delay it, and serves the block without samples, with the
same record of the miss, when the complete count has reached N + 4 by then. Every dump that
holds a sample of such a block has bit 28 set. The grant reads the distance between the next block and the complete count one cycle late, so a
grant in the cycle after block N + 3 completes may still take block N with its samples,
which is safe because the first word of block N + 4 is written 176 cycles later.

Lanes
-----

A lane serves one block in 1,024 cycles of sample pairs. It reads the ring one 128-bit word
at a time through a round-robin arbiter per band and keeps two words ahead. The switch
between two services (drain, context save, grant, context restore, descriptor read) takes
15 cycles, measured by make test-corr-loaded-large as the shortest gap between the last
pair of one service and the first pair of the next. The first service after the start of
an LFSR code takes the same switch, because its generator state is prepared before the
grant (see Start preparation). make test-corr-starts-large measures at most 15 cycles over
the 60 switches into first services when every channel starts for the same block. A memory code fills its window at the first service and waits
for its code memory words, at every service. The results of a channel do not depend on which
lane serves it, or when.

Code NCO
~~~~~~~~

The code phase P is 48 bits: whole chips within the code period in [47:32] and a fraction
in [31:0]. The code rate r is the code rate word with bit 31 ignored, in 2^-32 chips per
sample, so a lane never advances more than one chip per sample pair. From sample s to s + 1,
P advances by r, and the whole chips wrap from period - 1 to 0. The sample at which they wrap
is a code epoch and increments the channel's 32-bit code period count K, which is zero at the
start.

Carrier NCO
~~~~~~~~~~~

The carrier phase is a signed 64-bit accumulation in 2^-32 cycles. Its low word is the
32-bit carrier phase and its high word counts whole cycles since the start. At the start it
is the command's carrier phase, zero-extended. From sample s to s + 1 it advances by the
sign-extended carrier rate word.

Code generator
~~~~~~~~~~~~~~

The lane keeps a window of six chips, from two before to three after the prompt chip, and
generates chips in order at the leading end. The chip sequence is continuous across code
periods: chip j of period p is the descriptor's chip j (LFSR pair or code memory, see the
code descriptor), inverted when the overlay is enabled and overlay bit (i mod length) is
one, where i is the overlay index of the period. The period holding the start chip has
overlay index q, the start's overlay phase, and each later period the next index, so the
period before the start chip has index q - 1 (length - 1 when q is 0). A phase at or above
the overlay length is taken as 0. A host start takes q from CMD_CONFIG, and a handoff start
takes q = 0, because acquisition does not resolve the overlay. An overlay length above 20
reads the missing overlay bits as zero. Code memory chip a is bit a[4:0] of word a[13:5],
and chip j of a kind-1 code is at address first chip + j, modulo 16,384.

The generator runs up to two chips ahead of the window and is saved with the context. Its
state at a start comes from the start preparation. For an LFSR code it holds the window
from two chips before the start chip and the two chips after it, so the lane only restores
it. For a memory code it names the first window chip and its overlay index, and the lane
fills the window from the code memory before the first sample pair.

Start preparation
~~~~~~~~~~~~~~~~~

When the mailbox accepts a start, the channel's start chip n, overlay phase and descriptor
number are handed to the start preparation, and the channel's preparation is pending from
the next cycle. The preparation serves one start at a time, the lowest pending channel
first. It reads the descriptor through lane 0's descriptor port in a cycle in which neither
lane 0 nor the mailbox reads, and computes the state of each LFSR at chip n - 2 (modulo the
period) in closed form: the LFSR's step, as a 16 by 16 matrix over GF(2), is raised to the
chip's position within the LFSR's short cycle (the chip index itself for a short cycle of
0), one bit of the position per cycle, and applied to the initial state. It then generates
the eight chips from n - 2 on with the lane generator's own chip step (the LFSR pair, the
short-cycle and period reloads and the overlay bit). A preparation takes 47 cycles from the
cycle its channel becomes pending when the descriptor port is free, so 64 starts taken
together are prepared one after another within 64 times 47 cycles, plus the cycles in which
the port is busy, well inside one block of 22,528 cycles.

A scheduled channel whose preparation is pending is not granted, so the command is applied
with a prepared state only. A start taken for a running channel in the cycle in which the
channel is granted for the start's block has no prepared state at the restore. That service
is handed back before it reaches the lane, with no deadline counted, and the channel is
granted again once its preparation ends. A start whose block would be due before its preparation ends
waits for it, and is served without samples, as any late block, if block N + 3 has completed
by its grant (see Scheduler). A start taken again for the same channel while its preparation
runs is prepared once more. The state is prepared from the descriptor as the preparation
reads it. A descriptor rewritten between the start and its first service changes the
period checks below, but not the prepared chips.

Descriptor checks
~~~~~~~~~~~~~~~~~

The lane reads the descriptor at every service. When its period is below 4 or above 10,230,
or the channel's whole chips are not below it, or the code period is shorter than a block
(see Dumps) at the code rate of the block or at the code rate of the update copied for it,
the lane processes no sample of the block and stops the channel: the generation is
incremented, ``chan_stop_valid`` is sent, the missed-command status bit and counter are set
and event 2 is raised.

Correlation
~~~~~~~~~~~

A sample with codes ci and cq has the values I = 2 ci + 1 and Q = 2 cq + 1. The carrier
table has 64 entries. Entry k is C(k) = floor(31 cos(2 pi k / 64) + 0.5) and
S(k) = floor(31 sin(2 pi k / 64) + 0.5). The entry of a sample is k = ((phi + 2^25) >> 26)
mod 64, where phi is the low word of its carrier phase, so the index is rounded to the
nearest entry. The wiped sample is

* I' = I C(k) + Q S(k)
* Q' = Q C(k) - I S(k)

which lies within +-930. The taps sit at code phase offsets d of +v, +e, 0, -e and -v
sixteenths of a chip (very early, early, prompt, late, very late), where e and v are the
channel's spacings, 0 to 24, so an early tap sees a chip before the prompt tap does. A
spacing above 24 is taken as 24. The tap phase is T = P + d 2^28, taken along the
continuous chip sequence, and its chip is chip floor(T / 2^32) of the sequence. With
BOC(1,1), the chip value is inverted when bit 31 of T mod 2^32 is one. A chip value of 0 adds I' and Q' to the tap's accumulators, and 1
subtracts them.

The ten accumulators are 32-bit two's complement and wrap on overflow.

Dumps
~~~~~

A code epoch closes a dump that holds every sample from the previous epoch (or from the
start) up to the sample before the epoch, and the epoch sample opens the next one. A dump
record is formed as given in the dump record of this document, with these values.

===========  ========================================================================
field        value
===========  ========================================================================
generation   the channel's generation
flags        OR of the flag words of every block that holds a sample of the dump
bit 28       a sample of the dump lies in a block served without samples
bit 29       a late NCO update was applied at the closing epoch
word 1       K after the closing epoch (the first dump after a start has K = 1)
words 2, 3   block index and offset of the closing epoch sample
words 4-13   the ten accumulators
words 14-15  code and carrier rate words that advanced the phases into the epoch sample
===========  ========================================================================

Every dump is offered to the host interface with ``dma_dump_valid`` for one cycle when it is
formed. It is also queued for the tracking unit. The dump queue holds one entry per channel.
A dump of a channel whose previous dump is still queued is not queued again, and the
dump-overrun counter is incremented. Dumps leave the queue in the order they were formed,
through ``dump_valid`` and ``dump_ready``.

A code period must span at least 2,048 samples, so that a block holds at most one epoch of
a channel and a lane never forms a second dump before its first has left. With period L
chips and code rate r (bit 31 ignored) this is r <= L 2^21, which allows exactly 2,048
samples. A host start or reconfigure that breaks the rule is refused with ``rb_err`` (see
Command slot). A handoff has no status for it and is taken as any other start, so the lane
stops the channel at the first service of the start. The lane also stops a channel whose
descriptor was rewritten to a shorter period, or whose copied tracking update carries a rate
that breaks the rule, at the first service that finds it (see Code generator).

Channel mailbox
---------------

Command slot
~~~~~~~~~~~~

The host (through the CMD register) and the acquisition handoff share one port into the
command slots. When both arrive in the same cycle the handoff is taken first, and the host
command is taken in the next cycle, after the handoff's outcome. A command names the block
of its band at which it applies. The slot holds one command and a pending bit. The timeline
generation is checked when the command is taken, and a band reset clears every pending
command of the band as missed, so a command never applies on another timeline.

A command is checked in this order when it is taken.

=====================================================  ============  ====================
case                                                   host          handoff
=====================================================  ============  ====================
channel at or above NCH, band at or above NB,          rb_err        refused busy
or invalid operation
slot pending                                           rb_err        refused busy
start for a channel scheduled on the other band        rb_err        refused busy
reconfigure for a channel that is not scheduled        rb_err        --
start or reconfigure whose code period is shorter      rb_err        --
than a block
``ho_gen_check`` and generation not ``ho_gen``         --            refused generation
timeline generation not the band's, or band in reset   missed        refused timeline
block passed                                           missed        missed
otherwise                                              pending       accepted
=====================================================  ============  ====================

For a host command the timeline generation is CMD_TIMELINE. The code period of a host start
is that of the command's descriptor, and that of a reconfigure is that of the descriptor of
the channel's last accepted start, with the command's code rate in both cases. The mailbox
reads the descriptor through lane 0's descriptor port before it takes the host command, in a
cycle in which lane 0 does not read. A host command counts as arriving when its descriptor
has been read.

A missed command is acknowledged (no ``rb_err``, or an accepted handoff), its slot is
cleared at once, the channel is not changed, the missed-command status bit and counter are
set and event 2 is raised. The block has passed when it is below the channel's next block
for a scheduled channel, or equal to it while a lane serves the channel, or more than three
blocks below the band's complete count for a channel that is not scheduled. A channel is in a lane from the cycle after its grant, and
the lane reads the command slot one cycle later, so a command is either seen by the service
of its block or refused as passed. A stop for a channel that is not scheduled is
acknowledged and changes nothing.

A start for a channel that is not scheduled schedules it on the band with its next block
set to the command's block. Every pending command is then applied by the lane that restores
the channel for the named block, before it processes any sample.

=============  =======================================================================
operation      outcome when applied
=============  =======================================================================
start          The generation is incremented. The channel takes the command's code
               descriptor, code phase, overlay phase, code rate, carrier phase, carrier
               rate and spacings, with K = 0 and empty accumulators, and ``start_valid`` is sent
               with the new generation and the configuration record. The configuration
               record comes from the command.
stop           The generation is incremented, the channel is no longer scheduled and
               ``chan_stop_valid`` is sent. The block is not served.
reconfigure    The code rate, carrier rate and spacings are replaced from sample 0 of
               the block. The phases, the open dump and the generation are kept, and
               ``recfg_valid`` is sent with the channel and the command's spacings
               (``recfg_spacing`` [4:0] e, [9:5] v).
=============  =======================================================================

A handoff start takes its spacings from HO_CONFIG and its code aiding ratio from HO_AIDING
of its band. The configuration record ``start_cfg`` has these fields.

=========  ==================================================================
bits       field
=========  ==================================================================
1:0        band
7:2        code descriptor
39:8       code rate word
71:40      carrier rate word
103:72     code aiding ratio, unsigned, 2^-32 units, code rate change per
           carrier rate change
108:104    early spacing e, as the command gives it
111:109    reserved, zero
116:112    very early spacing v, as the command gives it
127:117    reserved, zero
=========  ==================================================================

Update slot
~~~~~~~~~~~

Only the tracking unit writes the update slot, with ``upd_valid``. An update whose
generation is not the channel's is dropped. Otherwise it replaces the slot's contents and
sets its pending bit with a new sequence number. A lane takes a copy of the slot when it
restores the channel, after applying any command, and drops it if its generation is no
longer the channel's.

A stop request (``upd_stop``) is applied at that restore like a stop command, after a
reconfigure or stop command of the same block. A reconfigure so followed by a stop request
is applied and sends its ``recfg_valid``, although the block is not served. The stop's
``chan_stop_valid`` follows it. A stop that finds a start pending for a later
block leaves the channel scheduled for that start, and any other pending command is then
cleared as missed. An NCO update with tag t is applied at the
first code epoch with count K for which (K - 1 - t) mod 2^16 is below 2^15. It is on time
when that value is 0. Otherwise it is late: it is applied at that epoch, the closing dump
has bit 29 set, the late-update status bit and counter are set and event 1 is raised. The
new rates advance the phases from the epoch sample on, and at an epoch on sample 0 of a
block they replace the rates of a reconfigure of that block. When the lane releases the channel
it clears the pending bit only if it applied the update and the sequence number is still
the one it copied, so an update written during a service is kept. An update written after
the restore is not seen before the next service, and is late if its epoch falls within the
current block.

An applied stop request clears the update slot unless a newer update has replaced it. A stop
command, a band reset or a stop on the descriptor checks does not clear the update slot, so
UPD_PENDING can stay set on a stopped channel. The lane drops the stale update by its
generation, and the restore of the channel's next start clears UPD_PENDING.

Stops and generations
~~~~~~~~~~~~~~~~~~~~~

Every start increments the 8-bit channel generation, and so does every stop (host command,
tracking stop request and band reset). Every stop sends ``chan_stop_valid``. Stop notices
that arise together are sent one per cycle, lowest channel first.

Epoch latch
-----------

``epoch_valid`` opens a collection in every band whose previous collection is closed, one
cycle after it is raised. An epoch for a band whose collection is still open is ignored for
that band and counted in CNT_EPOCH_IGN. The epoch's block in band b is
``epoch_index >> 11`` and its offset is the low 11 bits.

The owed set of the band is the set of channels scheduled on the band whose next block is
at or below the epoch's block, fixed in the cycle after that block completes. A block is
not granted for 16 cycles after it completes, so an epoch that arrives within those 16
cycles still finds every owed channel unserved, and its owed set is fixed on arrival. An
epoch whose block completed earlier than that is too late to latch, and every channel
scheduled on the band reports KG_LATCH_DEADLINE. Each owed channel reports once with
``latch_valid``.

When the band's count jumps over lost samples, two or more blocks complete in one cycle, and
the hold covers each of them. A completion that comes while the band is still in hold starts
the 16 cycles again and keeps the blocks held before it, so every block completed since the
hold last lapsed waits until 16 cycles after the latest completion, and an epoch in any of
them that arrives in that time is latched. After four or more blocks complete within one
hold, every complete block of the band waits for it, because the blocks completed earlier
have missed their deadline.

=====================  ================================================================
status                 cause
=====================  ================================================================
KG_LATCH_OK            the lane served the epoch's block; code phase, carrier phase and
                       rates are those of the epoch sample
KG_LATCH_STOPPED       the channel stopped (command or tracking request) before the block
KG_LATCH_BAND_RESET    a band reset stopped the channel before or during the block
KG_LATCH_DEADLINE      the block was served without samples, or the epoch arrived too late
KG_LATCH_BAND_DEAD     the band was in reset or idle when the epoch arrived or while its
                       block was awaited
=====================  ================================================================

The latched values are the code phase P of the epoch sample, its 64-bit carrier phase, the
code and carrier rate words that advance the phases from the epoch sample to the next, and
the code period count K at the epoch sample (``latch_periods``). K counts the code epoch of
the epoch sample itself, so an epoch on a code epoch sample reports the K that the dump
closed at that sample carries in its word 1. A not-latched report carries zero values. ``latch_band_done`` pulses for a band in the cycle
after its last report, or at once when the owed set is empty.

A lane reports an owed channel when its service reaches the epoch sample, so reports are
not in channel order. A band is idle when it has delivered no sample for DEAD_TIMEOUT
cycles. An epoch that finds
its band in reset or idle closes that band's part at once and reports every channel
scheduled on the band with KG_LATCH_BAND_DEAD. A band that becomes idle while its block is
awaited is closed the same way, and a band reset while the block is awaited reports every
channel scheduled on the band with KG_LATCH_BAND_RESET. Either closure raises event 3. The
other band's collection is not affected.

Events
------

=====  ===============  ======================================================================
bit    name             event
=====  ===============  ======================================================================
0      DEADLINE         a block past its deadline was granted, or found late by its lane
1      LATE_UPDATE      a late NCO update was applied
2      MISSED_CMD       a command was cleared as missed, or a lane stopped a channel on its
                        descriptor checks
3      BAND_BROKEN      a band reset broke a ring, or a band's collection was closed as idle
=====  ===============  ======================================================================

Registers
---------

The correlator answers one cycle after the request. A write of CMD is answered when the
mailbox has checked the command, eight cycles after the request, or nine when a handoff was
taken first, and one cycle later when lane 0 reads a descriptor in the cycle the mailbox
would. A handoff is answered three or four cycles after ``ho_valid``. Unlisted offsets, the registers of a band at or above NB and
the channel registers of a channel at or above NCH answer ``rb_err``. Undefined bits read as
zero and are ignored on writes, except in HO_CONFIG, which returns every bit as written. The
command staging registers keep their values after a command.

======================  ==============  ======  ========  ================================================
offset                  name            access  reset     description
======================  ==============  ======  ========  ================================================
0x000                   CMD_CODE_FRAC   RW      0         start code phase, fraction of a chip
0x004                   CMD_CODE_CHIP   RW      0         [15:0] start code phase, whole chips
0x008                   CMD_CODE_RATE   RW      0         code rate word
0x00C                   CMD_CARR_PHASE  RW      0         start carrier phase, 2^-32 cycles
0x010                   CMD_CARR_RATE   RW      0         carrier rate word
0x014                   CMD_AIDING      RW      0         code aiding ratio of a start
0x018                   CMD_BLOCK_LO    RW      0         block of the command, bits [31:0]
0x01C                   CMD_BLOCK_HI    RW      0         [4:0] block of the command, bits [36:32]
0x020                   CMD_CONFIG      RW      0         [5:0] code descriptor, [9:8] band,
                                                          [14:10] overlay phase q of a start,
                                                          [20:16] early spacing e,
                                                          [28:24] very early spacing v
0x024                   CMD_TIMELINE    RW      0         [7:0] band timeline generation
0x028                   CMD             WO      --        [5:0] channel, [9:8] operation: 1 start,
                                                          2 stop, 3 reconfigure; reads 0
0x040 + 4 b             HO_CONFIG       RW      see text  [20:16] e, [28:24] v of handoff starts on band b
0x048 + 4 b             HO_AIDING       RW      0         code aiding ratio of handoff starts on band b
0x050                   DEAD_TIMEOUT    RW      0x10000   [23:0] idle cycles before a band is dead
0x060                   CNT_DEADLINE    RO      0         deadline misses, one per channel and block
0x064                   CNT_LATE        RO      0         late NCO updates
0x068                   CNT_MISSED      RO      0         missed commands
0x06C                   CNT_OVERRUN     RO      0         dumps not queued for the tracking unit
0x070                   CNT_EPOCH_IGN   RO      0         epochs ignored for a band
0x080 + 4 b             BAND_BLOCK      RO      0         complete count of band b, bits [31:0]
0x088                   BAND_STATUS     RO      0         [2b] band b in reset, [2b+1] band b idle
0x100 + 8 c             CHAN_STATUS     RO/W1C  0         channel c, see below
0x104 + 8 c             CHAN_BLOCK      RO      0         next block of channel c, bits [31:0]
======================  ==============  ======  ========  ================================================

HO_CONFIG resets to 0x10080000 (e = 8, v = 16). The counters are 32-bit and wrap. CHAN_STATUS has these fields. A write of ones clears the
sticky bits [12:8], and a start clears them too. An event in the cycle of a clear or of
the channel's start still sets its bit.

=======  ==============  ============================================================
bits     name            meaning
=======  ==============  ============================================================
0        SCHEDULED       the channel is scheduled (started, or its start is pending)
1        RUNNING         the channel's start has been applied and it has not stopped
2        CMD_PENDING     the command slot is pending
3        UPD_PENDING     the update slot is pending
4        IN_LANE         a lane is serving the channel
8        DEADLINE        sticky, a block of the channel missed its deadline
9        LATE            sticky, a late NCO update was applied
10       MISSED          sticky, a command for the channel was missed
11       BAND_RESET      sticky, a band reset stopped the channel
12       SLIP            sticky, carrier continuity was lost (set with BAND_RESET)
23:16    GENERATION      channel generation
25:24    BAND            band of the channel
=======  ==============  ============================================================
