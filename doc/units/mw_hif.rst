mw_hif, host rings
==================

mw_hif writes alert records from mw_vdt into the alert ring in host memory through the
256-bit AXI4 master, advances ``ALERT_PROD`` as the writes complete and raises the ring's
interrupt by count and by timer. A record that finds the ring full is dropped and counted, so
the data path never waits for the host. It also copies mirrored frames from the packet buffer
into buffers that software posts on the mirror ring (``mw_hif_fetch`` and ``mw_hif_mirror``),
with their own completion index and interrupt. The interrupt logic of each ring is one ``mw_hif_moderate``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``al_valid``, ``al_ready``, ``al_data``
     - in
     - 512
     - Alert records from mw_vdt, record byte 0 in bits 7:0
   * - ``mir_valid``, ``mir_ready``, ``mir_handle``, ``mir_len``
     - in, out, in, in
     - 1, 1, 12, 14
     - Mirror request from mw_vdt: the frame's first cell and its length
   * - ``mir_done``
     - out
     - 1
     - One pulse per request taken, in request order, once the frame's cells are no longer
       needed
   * - ``pbf_req_*``, ``pbf_rsp_*``
     - out, in
     - 12, 2048
     - Mirror read client of mw_pbf
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out, in
     - 64, 256
     - Host writes, ID 0, INCR bursts of one to eight 32-byte beats
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out, in
     - 64, 256
     - Descriptor reads, ID 0, INCR bursts of one to eight beats, as many in flight as the
       store has room for. ``rready`` is 1 out of reset
   * - ``alert_base``, ``alert_size_log2``, ``alert_cons``
     - in
     - 64, 5, 16
     - Alert ring registers from mw_csr
   * - ``mirror_base``, ``mirror_size_log2``, ``mirror_post``
     - in
     - 64, 5, 16
     - Mirror ring registers from mw_csr
   * - ``irq_count``, ``irq_timer``, ``irq_ack``
     - in
     - 16, 16, 2
     - Moderation registers, ``irq_ack`` pulses with the bits software wrote as 1
   * - ``irq_enable_next``, ``swap_irq_next``
     - in
     - 2, 1
     - ``IRQ_ENABLE`` bits 1:0 and the enabled drain interrupt, as they will be after the
       coming edge
   * - ``alert_prod``, ``mirror_prod``, ``irq_status``
     - out
     - 16, 16, 2
     - Ring status for mw_csr
   * - ``irq``
     - out
     - 1
     - Interrupt pin, a flop holding ``IRQ_STATUS & IRQ_ENABLE`` of the current cycle
   * - ``evt``
     - out
     - 7
     - Event pulses, see below

``WRITES_MAX`` (default 256) sets the number of writes that may wait for their B response.

Operation
---------

A record enters a two-entry queue. At the head of the queue we compare the fill level of the
ring with its size. The fill level is the count of records given a slot minus ``ALERT_CONS``,
modulo 2^16, and it includes writes still waiting for their B response, because their slots
are taken. When the fill level is at least 2^``ALERT_SIZE_LOG2`` the record is dropped.
Otherwise record k (counting the records given a slot since reset) goes to address
``ALERT_BASE + 64 * (k mod size)``, as one AW with ``awlen`` 1 and ``awsize`` 5 and two W
beats, bytes 0 to 31 first. The record moves to a W buffer when its AW is issued, so the
next record is decided while the beats go out, and the unit takes one record every two cycles
when the host is ready.

B responses come back in issue order because every write uses ID 0. Each one advances
``ALERT_PROD`` by one in the next cycle, so software that sees ``ALERT_PROD`` pass record k
finds record k in memory. While no mirror copy runs, the unit keeps up with one record per
64-byte frame at line rate (one every 2.69 cycles) as long as the host answers a write within
about 680 cycles, because 256 writes may be outstanding. Mirror bursts share that count. With 16, a host that answers in
60 cycles would hold the records to one every four cycles and stop the stream when every small
frame alerts. ``make test-hif`` offers a record in every cycle to a host that is always
ready and answers each write after 60 cycles, and measures 2.00 cycles a record.

For example, with ``ALERT_SIZE_LOG2`` = 4, ``ALERT_CONS`` = 3 and 17 records written, records
17 and 18 go to slots 1 and 2. A record that arrives while these two still wait for their B
response finds a fill level of 16 and is dropped, although ``ALERT_PROD - ALERT_CONS`` is
still 14.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - ``ALERT_SIZE_LOG2`` above 15
     - taken as 15, because a 16-bit index cannot tell a ring of 2^16 from an empty one
   * - ``ALERT_BASE`` bits 5:0
     - ignored, the ring starts at the 64-byte boundary below
   * - ``BRESP`` of SLVERR or DECERR
     - the slot is used and ``ALERT_PROD`` advances as for OKAY, and the record counts as
       written. Later writes are already in flight to the following slots, so the index
       cannot stop. ``HIF_WRITE_ERR`` counts the error
   * - B response with no write in flight
     - ignored (a protocol error of the host, flagged by the checker)
   * - Reset
     - ``ALERT_PROD`` returns to 0 and the writes in flight are forgotten, so software
       must reset ``ALERT_CONS`` too

Mirror copies
-------------

``mw_hif_fetch`` reads descriptors ahead into a store, and ``mw_hif_mirror`` runs copies as a
three-stage pipeline, so one copy's cells are read while the one before it is still being
written. The stages are the request queue, the reader and the writer, and each works on one
copy at a time in request order.

``mw_hif_fetch`` keeps the store filled. It compares its read limit, the larger of
``MIRROR_POST`` and ``taken`` (which ``mw_hif_mirror`` passes over), with ``fetched`` and
issues one AR for the next n slots by the rules in ``interface.rst`` (at most eight, not past
the ring end or a 4 KiB boundary, and only when the store has room for all n). The store is a
64-entry RAM (``mw_ram_1r1w``) of 73-bit entries: buffer address bits 63:8, buffer size and
the error flag of the beat. An entry sits at its slot index modulo 64, and three 16-bit
indices run over it: ``fetched``, the write index (the slot of the next R beat that is kept)
and the head. The store's room counts the beats still in flight, so every R beat has a place
and ``rready`` stays high. Reads are bounded only by that room, not by their number, so a
driver that posts one descriptor at a time gets up to 64 one-beat reads in flight, one every two
cycles. We sized the store for reads answered after 400 cycles: 64 entries last 688 cycles at
one copy every 10.75 cycles, a quarter of 64-byte frames at line rate.

The head is read from the RAM every cycle at the slot it holds next, and it is shown to the
reader one cycle later if that slot had been written before the read. The RAM returns old data
for an address written in the same cycle, so a descriptor written in cycle t is at the head in
cycle t + 2 at the earliest.

When ``fetched`` is found past the read limit (by 1 to 64), ``MIRROR_POST`` has been moved back,
and the slots from the limit on are discarded in one cycle. ``fetched`` is set to the limit,
and the write index too when it is past the limit. Held entries past the limit are then simply
outside the store and are overwritten by the next reads. Beats in flight are kept while the
write index is behind ``fetched`` and dropped after that, because the beats still wanted were
issued first. A new read waits until the beats in flight equal ``fetched`` minus the write
index, so no dropped beat is ever followed by a kept one. The head is never discarded: the
reader pops only for a copy counted in ``taken``, and the limit is at least ``taken``.

For example, with slots 10 to 17 in flight as one read, slots 4 to 9 held and ``taken`` = 6,
software moves ``MIRROR_POST`` back to 12. ``fetched`` goes from 18 to 12, the write index
stays at 10, and of the eight beats the first two are kept and the last six dropped. Once they
are in, slots from 12 on are read again as software posts them.

A request from mw_vdt is taken into a four-entry queue whenever the queue has room. At the
take we work out ``MIRROR_POST - taken`` modulo 2^16. When it is 0 or more than the ring size
no descriptor is posted for the copy (the second case after software has moved ``MIRROR_POST``
back), so the request is marked as dropped and ``HIF_MIRROR_DROP`` counts it in the next cycle.
Otherwise ``taken`` advances. A dropped request still passes through the queue, because ``mir_done`` must pulse in
request order.

The reader takes the head of the queue. For a dropped request it pulses ``mir_done`` at once.
Otherwise it waits for the store's head, which is this copy's descriptor, pops it and works
out the bytes to copy: the frame length cut to the buffer size, or none after a read error.
The copy's fields go into a four-entry write queue, and the reader then reads the frame's
cells through the mirror client of mw_pbf, starting at the handle and following the
next-cell field of each response. A cell is requested only while fewer than two cells are in
flight or held in the two-entry cell buffer, because responses cannot wait. ``mir_done``
pulses when the response of the last cell needed arrives (or at the pop for a copy of no
bytes), so mw_vdt may free the frame while its bursts still go out, and the reader moves to
the next request.

The writer takes the write queue's head. Each held cell becomes one write burst of up to
eight beats at the buffer address plus 256 times the cell number, and the last beat of the
copy strobes only the frame's bytes. After the last data beat the completion is written as a
one-beat burst over the descriptor slot, and its B response advances ``MIRROR_PROD``. Copies
with no bytes write the completion only.

With the store filled, a copy starts as soon as its request is taken, and the write channel
sets the rate: one AW and its beats per 256 bytes, then the completion. When the store runs
empty, a copy waits for its read.

Write channel
-------------

Alert records and mirror bursts share the AW and W channels a whole burst at a time. A burst
is granted when the AW register is free, the W beats of the previous burst have all been
sent and the kind queue has room. When both sources wait, they alternate. The kind queue
(``WRITES_MAX`` entries) records whether each burst was an alert record, mirror data or a
completion, and each B response pops it. Only alert B responses advance ``ALERT_PROD`` and
only completion B responses advance ``MIRROR_PROD``.

The grant is by burst, not by beat. While copies of 256 bytes or more wait back to back, an
alert record (two beats) alternates with a mirror burst of eight, so records go out at one
per ten cycles at best. mw_vdt holds four records and stops its stream when they are all
waiting, so 64-byte frames that all alert cannot keep line rate while long copies run.

Interrupt moderation
--------------------

We count the records written (B responses) since ``IRQ_STATUS`` bit 0 was last cleared and
time the wait from the first of them. The bit is set when the count reaches ``IRQ_COUNT``, or
when ``256 * IRQ_TIMER`` cycles have passed since the first record's B response
(``IRQ_TIMER`` = 0 turns the timer off). Both conditions are checked every cycle against the
current register values, and the bit is set in the second cycle after the B response that
meets them (``256 * IRQ_TIMER + 2`` cycles after the first B response for the timer).
``IRQ_COUNT`` = 0 acts as 1: at least one record must have been written since the clear.

Writing 1 to ``IRQ_STATUS`` bit 0 clears the bit in the next cycle, resets the count and
stops the timer, whether or not the bit was set. A record whose B response comes in the cycle
of the clear counts toward the next interrupt. Records written before a clear do not count
again, so software should read ``ALERT_PROD`` after it clears the bit. Bit 1 works the same
way for the mirror ring, counting completion B responses.

The ``irq`` pin is sampled by an interrupt controller in its own clock domain, so it must never
glitch between edges. We drive it from one flop and load that flop with the values that the
three status bits and ``IRQ_ENABLE`` take at the same edge. Each moderator gives its
next status bit, and mw_csr gives the next ``IRQ_ENABLE`` bits and the next enabled drain
interrupt. The pin therefore equals ``IRQ_STATUS & IRQ_ENABLE`` in every cycle, with no added
delay. For example, when bit 0 is cleared in the cycle in which the drain interrupt is
set, the pin stays high through the edge.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Counter
     - Counts
   * - 0
     - ``HIF_ALERT``
     - B responses of record writes, OKAY or not, one cycle after the response
   * - 1
     - ``HIF_ALERT_DROP``
     - records dropped because the ring was full, one cycle after the decision
   * - 2
     - ``HIF_MIRROR``
     - B responses of completions, OKAY or not
   * - 3
     - ``HIF_MIRROR_DROP``
     - copies dropped because no descriptor was posted
   * - 4
     - ``HIF_MIRROR_DESC_ERR``
     - copies that start with a descriptor whose read was answered with an error
   * - 5
     - ``HIF_MIRROR_TRUNC``
     - copies cut to the buffer size
   * - 6
     - ``HIF_WRITE_ERR``
     - B responses with SLVERR or DECERR, of any burst

Once the unit is idle, ``VDT_ALERT`` equals ``HIF_ALERT + HIF_ALERT_DROP``, and the mirror
requests mw_vdt made equal ``HIF_MIRROR + HIF_MIRROR_DROP``.

Test
----

``make test-hif`` runs a C++ host memory model against the unit. The model takes AW and W
with random backpressure, answers in order after a random latency, sometimes with SLVERR,
and stores a record when it answers OKAY. A software model consumes records at random and
checks that every slot below ``ALERT_PROD`` holds the expected record. The testbench checks
that each record is either written to the next slot at the right address or dropped, and a
drop only when the ring was full; that no write lands on an unconsumed slot; that
``ALERT_PROD`` follows the B responses; the event counts; and ``IRQ_STATUS`` and the ``irq``
pin cycle by cycle against the moderation rule, with the bench acting as mw_csr for
``IRQ_ENABLE`` and the drain interrupt. Phases cover a record in the first cycle after reset,
a ring at an address with unaligned low bits, filling until full, heavy backpressure with
200-cycle B latency, error responses, interrupts by count with random clears and by timer,
``IRQ_COUNT`` = 0, the pin with ``IRQ_ENABLE`` bit 0 cleared in the cycle bit 0 rises and
with bit 0 cleared in the cycle a random drain interrupt rises (at least 25 of each), a ring
of 2^15 records filled to overflow with ``ALERT_SIZE_LOG2`` = 16, and random traffic with
resets in mid-traffic. The test runs at ``WRITES_MAX`` 256 and 2.

The mirror test (``test_hif_mirror.cpp``, run by the same target) adds a packet buffer model
that answers cell reads two cycles after the grant, frees a frame's cells at ``mir_done`` and
writes new bytes into them, and fails any read of a cell outside an open copy. The host model
also answers AR with the descriptor bytes in its memory at the handshake, one beat per slot
and sometimes with an error, and applies each write with its strobes at the B response. It
keeps its own ``fetched`` by the interface's rules, sets it back when ``MIRROR_POST`` moves
back, and checks when each AR is first presented that the read starts there, stays below the
larger of ``MIRROR_POST`` and ``taken``, and stops at the ring end and at 4 KiB. Software posts descriptors with buffers filled
with a marker byte. At each completion the test checks the completion fields and every byte
of the buffer against the frame and the marker past the copy. Phases cover frames of 60 to
9,216 bytes, lengths at the 32- and 256-byte edges, buffers smaller than the frame, copies
with no descriptor posted, heavy host backpressure with 150-cycle latency and slow cell
grants with alert records on the same channel, a fast host, descriptor read errors on
descriptors posted after the ones already read ahead are used up, ``MIRROR_POST`` moved back
behind the descriptors taken (two copies dropped, the three held descriptors read again once it
is restored), four of eight held descriptors withdrawn and posted again with new buffers, with
``arready`` high and with it held low so that the withdrawn slots are still in the waiting
read (the copies use the new buffers, the old buffers stay untouched, and exactly the four
slots are read again), two copies taken while their reads wait behind a low ``arready`` and
``MIRROR_POST`` then moved back below them (both complete, none dropped), one descriptor
posted at a time on a ring of 128 behind a 400-cycle host (at least 30 one-beat reads must be
in flight at once), and six resets in mid-copy
with a request and an alert offered in the first cycle after each. At least ten reads of
several beats are required. The
mirror interrupt is checked at count 1 and the event counts at the end.

A cycle-based simulator cannot show a glitch, so ``make test-hif-pin`` checks the structure
instead. Yosys reads the full design, flattens it and requires the ``irq`` port of mw_top to be
driven by the Q output of one flop with asynchronous reset.

The checker ``mw_hif_chk`` holds the AXI master rules (burst form, no burst across 4 KiB,
contiguous strobes only in a last beat, reads of at most eight beats within 4 KiB), the link
between in-flight alert writes and ``ALERT_PROD``, the drop and event rules, the ``irq`` line,
the descriptor store (never more than 64 held or in flight, held entries and kept beats adding
up to that count, reads only below the larger of ``MIRROR_POST`` and ``taken`` and only with no
dropped beat in flight), ``mir_done`` in request order and at most two cells ahead.
