Host interface and DMA
======================

The host interface holds the AXI4-Lite slave, the host window registers, the interrupt
status and the register bus master for the other eight windows. Its DMA engine writes the
three record rings through the AXI4 master and reads snapshots into the snapshot buffer.
Only a core reset resets it. It drives the engine reset of every other unit.

Register access
---------------

The slave holds one write address, one write data word and one read address. The write
address and data are taken in either order, and a write is complete once both are held.
The held requests are served one at a time. When a complete write and a read are both
waiting, the write is served first unless the read was taken in an earlier cycle than the
write became complete. A write is not started while its B response waits for BREADY, and a
read is not started while its R response waits for RREADY.

A request is checked in this order, and the first failing check answers SLVERR without a
register bus request and without any change:

#. the address is not word aligned;
#. a write has ``WSTRB`` other than 1111;
#. the window (address bits [15:12]) is 9 to 15;
#. the window is 1 to 8 while a soft reset holds the units (from the end of the drain to
   the release of the engine reset).

A host window access is answered by the host interface itself, three cycles after it is
started. A request to windows 1 to 8 is sent on the register bus with the full 16-bit
address. It is answered with the unit's ``rb_err`` (SLVERR when set) and ``rb_rdata``, or
with SLVERR when no ``rb_ack`` arrives within 32 cycles of ``rb_req``. A time-out counts in
RB_TIMEOUTS. After a core reset the engine reset is released three cycles after the host
interface, and a request to windows 1 to 8 waits in its holding register until then.

Only the acknowledge of the window that was requested is taken, together with that
window's ``rb_err`` and ``rb_rdata``. An acknowledge that arrives after its request has
timed out is dropped and changes nothing, whether the interface is idle, serves a host
window access or waits for another window. The one case it can corrupt is a late
acknowledge from a window that has a newer request outstanding, which is taken as the
answer to that request. Units answer within 16 cycles, so a late acknowledge only follows a
unit fault, and the time-out it caused is visible in RB_TIMEOUTS.

Host window registers
---------------------

These registers complete the host window of the interface. Every offset not listed, and
offset +0x1C of each ring, answers SLVERR. A write to a register that is not writable (RO
or RC) answers SLVERR and changes nothing. Undefined bits read as zero and are ignored on
writes.

=======  ==============  ======  ========  ===================================================
offset   name            access  reset     description
=======  ==============  ======  ========  ===================================================
0x008    CTRL            RW      0         [0] SOFT_RST, write 1 to start a soft reset; a
                                           write while one is in progress is ignored; reads 0
0x00C    STATUS          RO      0         [0] SOFT_RST_BUSY, [1] LOAD_BUSY, [2] LOAD_ERROR
                                           (the last load ended on an error response),
                                           [5:4] LOAD_RESP (the first error response of that
                                           load)
0x018    CYCLES_LO       RO      0         core cycles since the core reset, bits [31:0];
                                           a read latches bits [63:32]
0x01C    CYCLES_HI       RO      0         bits [63:32] latched by the last CYCLES_LO read
0x020    RB_TIMEOUTS     RC      0         register bus time-outs, held at 2^32 - 1
0x024    IRQ_LEVEL       RO      0         [0] DISTORT, the tracking unit's ``mon_irq``,
                                           [1] TIME, the measurement unit's ``pps_irq``
0x028    IRQ_LEVEL_EN    RW      0         [1:0] enables of IRQ_LEVEL bits 1 and 0
=======  ==============  ======  ========  ===================================================

The ring registers behave as follows.

==========  ================================================================================
register    behaviour
==========  ================================================================================
BASE        Bits [5:0] are ignored on write. A new value is used from the next record issued.
SIZE        A write of a value above 16 answers SLVERR and keeps the old value. Bits [31:5]
            are ignored. A new value is used from the next record issued.
RD_INDEX    Any 32-bit value is taken. A legal update moves RD_INDEX forward, to at most
            WR_INDEX. After any other value the occupancy WR_INDEX - RD_INDEX, taken
            modulo 2^32, is compared as it stands, so the ring is seen as full.
CTRL        ENABLE is bit 0. A write with bit 1 set clears STOPPED and the error response.
STATUS      FULL is set when WR_INDEX - RD_INDEX, modulo 2^32, is 2^SIZE or more. It is
            computed from the indices of the previous cycle.
DROPS       A read returns the count and clears it. A drop is counted one cycle after it
            happens, and a drop counted in the cycle of the read counts towards the next
            read. The count stops at 2^32 - 1. The result ring reads 0.
==========  ================================================================================

Clearing ENABLE stops new records only. Records already issued complete, and each one is
made visible when its response is OKAY.

Records
-------

The DMA engine takes records from three sources. A result is taken with ``res_valid`` and
``res_ready`` into a one-record result buffer. Dumps and measurement records are one-cycle
pulses, each taken into its own first-in first-out queue of eight records. A pulse is
dropped and counted in DROPS when its queue is full, or when its ring is disabled or
stopped.

``res_ready`` is high when the result buffer is empty and the result ring is enabled, not
stopped and has a free entry. The buffer holds its record until the record's write
response is OKAY, so at most one result is in flight.

In each cycle the DMA engine takes at most one record for issue, in this fixed order of
priority: the head of the dump queue, the head of the measurement queue, the result buffer.
The real-time sources come first, and only the result source can wait. A record is issued
when its ring is enabled, not stopped and not discarding responses after an error, the
ring has a free entry, fewer than eight records are in flight in all and the previous
record's write data has been issued. The head of a dump or measurement queue is dropped and
counted instead when its ring is disabled, stopped or full. A ring has a free entry when

    issued - RD_INDEX < 2^SIZE (modulo 2^32)

where issued counts the records made visible and those in flight. After a write of
RD_INDEX, SIZE, BASE or CTRL of a ring, the ring's next record is considered one cycle
later, so a host write of RD_INDEX that meets a record is applied first. After a record is
issued, its ring's next record is considered two cycles later. A new record can be issued
every five cycles.

Each record is one INCR burst of four 16-byte beats with all strobes set, at
BASE + 64 (i mod 2^SIZE) where i is the record's index, modulo 2^32. Its write ID is the
ring number (0 results, 1 dumps, 2 measurements), so IDs 3 to 15 are never issued. Write
data may be offered before the address is accepted. BREADY is high outside reset.

Write responses
---------------

Responses of one ring return in order because they share an ID. A response is registered
before use, so it acts one cycle after its handshake. The interconnect must return each
response with the ID of a write in flight. A response with another ID (3 to 15) is taken,
matches no ring and changes nothing; the bound checker flags it as a protocol fault. An
OKAY response increments WR_INDEX of its ring. For the result ring it also empties the result buffer and
sets IRQ RESULT.

An error response (SLVERR or DECERR) sets STATUS.STOPPED and the error response of its
ring, and sets the ring's error interrupt bit. The record is not made visible and WR_INDEX
keeps its value, which is the failed record's index.

==========  ================================================================================
ring        outcome of an error response
==========  ================================================================================
results     The record stays in the result buffer and ``res_ready`` stays low. After
            CTRL.RESTART it is issued again at the same index.
dumps,      The record is dropped and counted in DROPS, and IRQ DUMP_DROP or MEAS_DROP is
meas        set. The ring's records still in flight are discarded when their responses
            return, OKAY or not, and each is counted in DROPS. The next record after
            CTRL.RESTART is written at the failed record's index, once every discarded
            response has returned.
==========  ================================================================================

Snapshot load
-------------

A one-cycle ``ld_req`` starts a load of ``ld_words`` 128-bit words from ``ld_addr`` (bits
[3:0] are ignored). The load is read with INCR bursts of 16-byte beats, read ID 0, at most
16 beats each, with at most four bursts outstanding. A burst ends at a 4 KB boundary, so
none crosses one. RREADY is high outside reset. Word k is written to the snapshot buffer
with ``ld_wr_valid`` at ``ld_wr_addr`` = k mod 4,096. One cycle after the last write the load
ends with ``ld_done``. A load of zero words ends with ``ld_done`` without any read.

On the first beat with an error response the load stops issuing bursts. That beat and the
beats after it are not written. When every outstanding burst has returned, the load ends
with ``ld_err`` and sets IRQ LOAD_ERR, STATUS.LOAD_ERROR and STATUS.LOAD_RESP.

Every ``ld_req`` is answered by exactly one ``ld_done`` or ``ld_err``, unless an engine
reset intervenes.

=====================================  =====================================================
``ld_req`` arrives                     outcome
=====================================  =====================================================
no load in progress, outside a soft    the load starts
reset or in its abort step
in the cycle in which a load ends      the ending load answers in the next cycle and the
                                       new load starts at once
while a load is in progress            refused: ``ld_err`` in the next cycle, with no IRQ
                                       and no change of STATUS; the load in progress goes
                                       on and answers as usual
in the drain or quiesce step of a      the load starts but issues no burst, and the reset
soft reset, with no load in progress   step abandons it like a load in progress
in the reset step of a soft reset      refused as above (the requester is held in reset)
in the release step, with no load in   the load starts and issues its bursts once the
progress                               release is complete
=====================================  =====================================================

Interrupts
----------

Bits 7:0 of IRQ_STATUS are set by the host interface's own events. DUMP_DROP and MEAS_DROP
are set by every drop, whatever its cause.

IRQ_LEVEL shows the tracking unit's ``mon_irq`` in bit 0 (DISTORT) and the measurement
unit's ``pps_irq`` in bit 1 (TIME) as they stand in the cycle of the read. The host cannot
clear them here. DISTORT falls when the tracking unit's MON_DISTORT bits are cleared or
their MON_DISTORT_EN bits are disabled, and TIME when the measurement unit's PPS_IRQ bits
are cleared or their PPS_IRQ_EN bits are disabled. IRQ_LEVEL_EN keeps bits 1:0 of a
write. IRQ_LEVEL sets no IRQ_STATUS bit.

``irq`` is a register. In every cycle it takes the OR of the IRQ_STATUS bits whose
IRQ_ENABLE bit is set and of the IRQ_LEVEL bits whose IRQ_LEVEL_EN bit is set, so it
follows a change of any of them one cycle later.

Soft reset
----------

A write of CTRL.SOFT_RST sets STATUS.SOFT_RST_BUSY and runs these steps.

#. Abort: ``sr_abort`` is raised to the acquisition controller in the cycle in which
   SOFT_RST_BUSY is set, and the controller ends every accepted job with one result (see
   the acquisition section). Records and loads are issued as usual. The step ends when
   ``sr_abort_done`` and an empty result buffer are seen in the same cycle. While the
   result ring is stopped by an error response, disabled or full, the step waits, so
   SOFT_RST_BUSY stays 1 until the host restarts the ring, enables it or frees space, and
   the abort records are then written in order.
#. Drain: no record or load burst is issued. Write data of issued records is completed,
   and every write and read response is awaited. Records keep arriving in the queues,
   and a result can be taken into the empty result buffer.
#. Quiesce: requests to windows 1 to 8 answer SLVERR from here on. The step waits for a
   register bus request in progress to be answered or to time out.
#. Reset: ``sr_abort`` falls and ``eng_rst_n`` is asserted for 16 cycles. A load in
   progress is abandoned without ``ld_done`` or ``ld_err``, because its requester is reset.
   The time records still queued in the measurement unit are lost with it, and a time
   record already taken into the DMA engine is kept (see the measurement section).
#. Release: SOFT_RST_BUSY is cleared, IRQ SOFT_RESET_DONE is set, and issue resumes with
   the records still queued.

The host window answers normally throughout, and every ring register keeps its value.
``eng_rst_n`` is the output of a three-stage reset register in the host interface. The
core reset clears it asynchronously, and the soft reset request clears it on the clock edge
at which ``sr_abort`` falls. It is released on the clock, three cycles after both have
ended, so no gate lies between a register and the asynchronous resets of the units.

Core reset
----------

While the core reset is asserted the slave drives no ready and no valid, and the master
drives no valid, BREADY or RREADY. Every register, queue and count takes its reset value.
The block releases ``rst_n`` through a three-stage reset synchronizer, so its logic leaves
reset at the third rising edge of ``clk`` after ``rst_n`` rises. AWREADY and ARREADY are
asserted from the next cycle, so a request that waits at the port through the release is
accepted at the fifth rising edge after ``rst_n`` rises, and the host window answers it at
once.
