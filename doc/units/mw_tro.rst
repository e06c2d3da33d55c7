mw_tro, TCP ordering
====================

mw_tro sits between mw_flw and mw_anc and decides, for every packet, which payload bytes are
scanned. It keeps a TCP slice per cache slot with the flow's next and base sequence numbers.
At START it compares the segment with the next sequence number and writes its decision and
scan range into the START record. The slice that results is held in a register until the
packet's END and written back only when the END status is good, so a bad frame leaves no
trace. Every other record passes unchanged, apart from EVICT, which takes the slice.

With the ``HOLD`` parameter set, a segment beyond next is held. Its frame moves to a DRAM
held slot, and when next reaches a held entry all held frames of the flow are re-injected
through mw_prs while later packets of the flow wait in a deferred queue. Without ``HOLD`` a
gap takes the fail mode at once and the held-segment ports stay idle. The top level sets
``HOLD`` to 1.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``up_*``
     - in
     - record
     - Records from mw_flw
   * - ``dn_*``
     - out
     - record
     - Records to mw_anc, START with the fields below filled in
   * - ``fail_mode``
     - in
     - 16
     - Bit g is 1 when rule group g fails closed
   * - ``init_done``
     - out
     - 1
     - High from the second cycle after reset. There is no sweep, because every slot is
       written by a FILL before a packet uses it
   * - ``evt``
     - out
     - 8
     - Event pulses, see below
   * - ``hold_evt``
     - out
     - 9
     - Held-segment event pulses, counters 55 to 63
   * - ``pbf_req_*``, ``pbf_rsp_*``, ``free_*``
     - out, in
     - 
     - Hold-move reads of mw_pbf and the release of a moved frame's cells
   * - ``mem_wr_*``, ``mem_wdat_*``, ``mem_b_*``
     - out, in
     - 
     - Held frames written to DRAM, bursts of one cell (at most four beats), all with tag 0
   * - ``mem_rd_*``, ``mem_rdat_*``
     - out, in
     - 
     - Held frames read back, bursts cut at 4 KiB, one ``mem_rdat_free`` per beat sent on or
       dropped
   * - ``rij_*``
     - out, in
     - 
     - Re-injected frames to mw_prs
   * - ``rij_lost``
     - out
     - 1
     - The frame had a read error after its header beats, so mw_prs ends it with
       ``FSTAT_LOST``. Valid with ``rij_last``
   * - ``rij_kept``, ``rij_epoch``
     - out
     - 1, 8
     - The frame on ``rij_*`` belongs to a kept job and takes ``rij_epoch`` as its stamp, so
       mw_prs raises no stamp for it (see Split resend). Constant over the frame, valid with
       ``rij_valid``
   * - ``drain_*``
     - out
     - 
     - Decision channel to mw_flw: ``DRAIN_PASS``, ``DRAIN_MARK``, ``DRAIN_END``
   * - ``drain_freed``
     - in
     - 2
     - Marks whose handler mw_flw has freed, 0 to 2 a cycle (``drain_free_count`` of mw_flw)
   * - ``flush_valid``, ``flush_ready``, ``flush_flow``, ``flush_kind``
     - out, in, out, out
     - 1, 1, 24, 2
     - Hold-timeout flush request to mw_flw, one outstanding at a time
   * - ``hold_timeout``
     - in
     - 16
     - Ticks a first hold may wait, 0 for no timeout
   * - ``held_base``, ``tick``
     - in
     - 40, 16
     - DRAM base of the held slots (4 KiB aligned), and the tick stored at the first hold
   * - ``held_done``
     - in
     - 1
     - One pulse per good END of a held packet decided by mw_vdt (``held_done_valid``)
   * - ``held_sent_valid``, ``held_sent_epoch``
     - out
     - 1, 8
     - One pulse per frame of a kept job, other than the kept frame, whose first beat mw_prs
       has taken, with the job's epoch (to mw_csr)
   * - ``held_lost_valid``, ``held_lost_epoch``
     - out
     - 1, 8
     - One pulse per kept frame lost at re-injection and dropped before mw_prs, with its epoch
       stamp (to mw_csr)

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Parameter
     - Default
     - Meaning
   * - ``SLOTS``
     - 8,192
     - Cache slots
   * - ``HOLD``
     - 1
     - Held segments on
   * - ``HELD_FLOWS``
     - 16,384
     - Held-flow indices (four held slots each)
   * - ``DRAINS``
     - 4
     - Flows draining at once
   * - ``DEFER_RECORDS``
     - 16 x ``DRAINS``
     - Records in the deferred queue (a START and an END per packet)

TCP slice
---------

The slot RAM (``mw_slot_ram``, ``SLOTS`` x 236 bits) holds the TCP fields of the context in
their ``mw_ctx.vh`` order, followed by the held-segment fields (``CX_HELD_VALID`` to
``CX_HELD_CNT``), the four owed marks (``CX_HELD_OWED``), the epoch of the flow's last
decided packet (``CX_TRO_EPOCH``) and the stale mark (``CX_TRO_STALE``, the last bit of the
volatile beat).
A held entry is 30 bits: the low 16 bits of the segment's stream offset and its 14-bit
payload length, and it is empty when the length is 0. ``CX_HOLD_TICK`` keeps the tick of the
first hold. The timeout itself reads the copy in the held-flow table, so it works for flows
that are not cached. All of these fields travel in the context when the flow is evicted.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Bits
     - Meaning
   * - ``CX_TCP_STATE``
     - 3
     - NONE, SYN, OPEN, FIN or RST
   * - ``CX_SEQ_VALID``
     - 1
     - The sequence numbers are set
   * - ``CX_NEXT_SEQ``
     - 32
     - Sequence number of the next byte expected
   * - ``CX_BASE_SEQ``
     - 32
     - Sequence number of stream offset 0
   * - ``CX_ANOM``
     - 1
     - A partial overlap was seen in this flow
   * - ``CX_TRO_EPOCH_VALID``
     - 1
     - ``CX_TRO_EPOCH`` is set. Always 1 in an EVICT, 0 in a new flow's FILL
   * - ``CX_TRO_EPOCH``
     - 8
     - Epoch stamp of the last packet of the flow decided with a good END
   * - ``CX_TRO_STALE``
     - 1
     - The saved chains are older than an epoch change that carried no chains

FILL writes the slice from the record. EVICT reads it into the record and then clears the
slot. A START reads the slice of its slot, and the packet's good END writes the new one.

Decision
--------

The first payload byte of a segment has sequence number ``first = TCP_SEQ + SYN`` (a SYN takes
one sequence number, so a SYN with payload starts at ISN + 1). The first segment of a flow
(``CX_SEQ_VALID`` = 0, or ``ST_NEWFLOW``) sets base and next to ``first``. A byte's stream
offset is its sequence number minus base, modulo 2^32. Each later segment is placed against
next with modular 32-bit differences, so a flow may cross 2^32.

.. list-table::
   :header-rows: 1
   :widths: 24 14 34 14 14

   * - Segment (length L > 0)
     - Action
     - Scan range
     - New next
     - Events
   * - ``first`` = next
     - SCAN
     - offset 0, L bytes, stream offset ``first - base``
     - ``first + L``
     - in-order
   * - starts before next, ends after it
     - SCAN
     - offset ``next - first``, the rest, stream offset ``next - base``, ``ST_TRO_ANOM`` set
     - ``first + L``
     - anomaly
   * - ends at or before next
     - NOSCAN
     - none
     - unchanged
     - retransmission
   * - beyond next, group open
     - SCAN
     - offset 0, L bytes, stream offset ``first - base``, ``ST_TRO_DISC`` set
     - ``first + L``
     - out-of-order, fail open
   * - beyond next, group closed
     - DROP, reason ``TRO_RSN_OOO``
     - none
     - unchanged, no write-back
     - out-of-order, fail closed

A FIN takes one more sequence number when its segment sets a new next (in order, overlap or
fail open) and when it is a zero-length segment at next. A zero-length segment is NOSCAN and
counts no ordering event. RST is counted on every RST segment of a flow, and its payload is
scanned like any other.

The state becomes RST on a RST and stays there, otherwise FIN on a FIN and stays there,
otherwise SYN while only SYN segments have been seen, otherwise OPEN. ``CX_ANOM`` is sticky,
and ``ST_TRO_ANOM`` marks the one segment that overlapped.

Epoch change
------------

mw_tro decides ``ST_EPOCH_CHG`` for every START it passes on, replacing the bit that mw_flw
wrote at the lookup. The bit is set when the packet has a slot, is not the first of a new flow
(``ST_NEWFLOW``), and its epoch stamp differs from ``CX_TRO_EPOCH``. Every good END of a packet
with a slot writes its stamp to ``CX_TRO_EPOCH``, whatever the decision (UDP, NOSCAN, DROP,
hold), so the field tracks the packet that the units behind last committed. A re-injected
frame compares like any other, with its own stamp. That is the epoch of the kept pass for
every frame of a kept job (see Split resend) and the one it took at re-injection for every
other held frame.
A deferred START is
compared when it leaves the queue, not when it first reaches stage 3.

We decide the bit here because mw_tro's deferred queue is the one place where the decision
order differs from mw_flw's lookup order. Take a flow with 213 held (epoch 0), and its gap
closer 263 and a follower 264 (both epoch 0) arriving just before a swap. 264 passes mw_flw
and is deferred, 213 comes back stamped epoch 1, and the decision order is 263, 213, 264. At
the lookup 264 matched the stored epoch 0, but the chains and set it continues are those that
213 left under epoch 1. mw_tro sets ``ST_EPOCH_CHG`` on 213 (0 to 1) and again on 264 (1 to 0).

mw_ver keeps the saved chains at a packet that carries none (not scanned, held, UDP), even
when its START has ``ST_EPOCH_CHG``. Such a packet sets ``CX_TRO_STALE`` at its good END, and
the next packet that carries chains (TCP, SCAN, a slot and a scan length above 0) is flagged
as well, whatever its epoch. The END of a carrying packet or of a new flow's first packet
clears the mark. Example: a segment of epoch 0 saves chains, a segment of epoch 1 beyond a
gap is held and flagged, and the gap closer of epoch 1 is flagged again, so it does not resume
the chains of epoch 0. mw_rul has already emptied the set at the held segment, so for mw_rul
the second flag only repeats that.

A FILL takes ``CX_TRO_EPOCH`` and ``CX_TRO_STALE`` when ``CX_TRO_EPOCH_VALID`` is set, and
otherwise ``CX_EPOCH`` from the static beat, which mw_flw sets to the first packet's stamp for
a new flow, and no stale mark. The stored epoch of mw_flw can differ from ours after a drain,
because mw_flw writes it in lookup order, so a FILL from DRAM never uses it while ours is
valid.

Packets without TCP flow state are decided as follows. The group is ``ST_HDR_GROUP``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Packet
     - Decision
   * - UDP with a slot
     - SCAN of the whole payload with ``ST_TRO_DISC`` = 1 and stream offset 0, no state
   * - ``FLW_FULL`` or ``FLW_DRAM_ERR``, group open
     - SCAN of the whole payload with ``ST_TRO_DISC`` = 1 and stream offset 0, counted fail open
   * - ``FLW_FULL`` or ``FLW_DRAM_ERR``, group closed
     - DROP with ``TRO_RSN_TABLE_FULL`` or ``TRO_RSN_DRAM_ERR``, counted fail closed
   * - ``FLW_NONE`` and unused codes
     - NOSCAN, no slot access

An empty payload is always NOSCAN. ``ST_PAY_LEN`` is read as mw_prs writes it (17 bits). A
length of 16,384 bytes or more can only come from a truncated frame, whose END is bad, and is
NOSCAN with no state change. ``ST_SCAN_OFF``, ``ST_SCAN_LEN`` and ``ST_STREAM_OFF`` are
zero unless the action is SCAN, and ``ST_TRO_REASON`` is zero unless it is DROP.

Example: a SYN with sequence number 1000 sets base and next to 1001. A segment at 1001 with
100 bytes is scanned from stream offset 0. A retransmission at 1051 with 100 bytes then
overlaps by 50, so its last 50 bytes are scanned (``ST_SCAN_OFF`` = 50) from stream offset
100, the anomaly flag is set, and next becomes 1151.

Pipeline
--------

Four stages move together whenever the output skid buffer has room, so a record enters every
cycle. Stage 0 reads the slot RAM, stage 1 takes the read data, stage 2 does the sequence
arithmetic, and stage 3 decides, writes back and hands the record to the skid buffer. Writes
happen only in stage 3. The slot RAM (``mw_slot_ram``) forwards a write that lands in or after
the cycle of a read, and stage 2 takes a write of stage 3 in the same cycle, so two packets of
one flow can follow each other with no bubble. The pending slice of a START waits in a
register for its END, which the packet-serial stream puts in the next record.

Stage 2 also compares the segment with the four held entries (``mw_tro_held``) and hands
stage 3 registered results: where the scan starts and stops, whether a held run covers every
new byte, whether an entry lies before the run, is reached or is at next, whether the segment
is a copy of held bytes or an entry starts inside it, the free entry for a hold, each entry's
distance from next and the nearest one. Each pick among the four entries is made from
pairwise compares of their distances and ends, which do not wait for the segment's bytes.
Which entries join end to start is such a compare too, so the run is found by three rounds
of single-bit logic after the compares against the segment. The scan start and stop are
picked from per-entry values that already have the gap subtracted, so no subtract follows
the picks. Stage 3 then only chooses the action and adds the scan length to next. The held
fields that an END writes when its drain cannot start (owed marks and cut entries) are also
built in stage 3 and kept with the pending slice, so the END chooses between registers.

Everything stage 2 needs from the slice alone is made by ``mw_tro_order``: the subtracts of
next and base from the segment start and end, the segment classes (in order, end after next,
inside the 64 KiB window), the trim, and for the held entries their distances from next,
their ends and the pairwise order of starts, ends and joins. We make it a stage early and
pick the result instead of the slice, so the forward no longer sits in front of the
arithmetic. The segment start and end (``first`` and ``first + L``) are also summed in stage
1 and registered. Two kinds of copy are made, and each sees a fixed set of writes:

.. list-table::
   :header-rows: 1
   :widths: 22 36 42

   * - Copy
     - Made from
     - Writes it sees
   * - stage 1
     - the slot RAM read data, registered with the record
     - every write to the slot up to and including the cycle in which the record leaves
       stage 1, through the RAM's own forward
   * - END, no drain
     - pending slice with the owed marks and cut entries
     - the good END in stage 3 while the record is in stage 2, when its drain does not start
   * - END, partial drain
     - pending slice without its owed entries
     - the same END when it starts a drain of its owed entries alone
   * - END, full drain
     - pending slice with its held fields cleared
     - the same END when it starts a full drain
   * - FILL
     - the slice of the FILL in stage 3
     - that FILL
   * - FLUSH
     - the registered slice of the FLUSH
     - the FLUSH write, one step late
   * - EVICT
     - an all-zero slice (constant)
     - the EVICT in stage 3

The END, FILL, FLUSH and EVICT copies are made in stage 2 from registers, in parallel with
the forward select. The select (the write enable without the stall, and a match of the slot)
and the drain start then pick exactly one of them, by the same choice that makes the RAM write
data, or the registered stage-1 copy when stage 3 writes no slice of this slot. No write
lands while the stages stall, because every write enable carries the advance, so the
stage-1 copy stays exact while a record waits in stage 1 or 2. The used and owed bits of the
entries in the stage-1 copy are taken again in stage 2 from the registered read data, which
sees the same writes, because the RAM read leaves no time for them in stage 1. The whole slice still goes
through the forward into stage 3, where the decision and the pending slice take it.

Stage 0 takes nothing in the cycle after a FLUSH, and the FLUSH writes its slice one step
late, when that empty cycle is in stage 3, so the nearest-entry search of a timeout never
reaches the slot RAM's write data. The record then in stage 2 takes the write through the
FLUSH copy. FLUSH records are rare, and the empty cycle costs no throughput. The held entries
of a good END are cleared on the drain start without the stall, which the write enable
already carries.

As an example, take two packets of one flow back to back. When the second START is in stage
2, the first packet's END is in stage 3 and writes the slot. The stage-1 copy of the second
START predates that write, so the END copy is picked. Its held entries are those of the
first packet's decision (with owed marks and cuts), unless the END starts a drain, in which
case the partial or full drain copy is picked. The third packet's START, two records
further back, reads the slot in the cycle of that write, gets it through the RAM forward and
keeps its stage-1 copy.

``make synth-mw_tro`` meets 2.5 ns by 242 ps before placement (area 470,764 um2). The worst
path runs from the pending slice of mw_tro_pend (``u_pend.tro_pend_slice[5]``) into the skip
register of the stage-3 pipeline (``u_pipe.tro_skip[5]``), 59 cells with the two flip-flops.
The lost-frame rules and kept jobs added the 65,536 x 1 write-error RAM and nine bits (kept
mark and epoch) to each of the 65,536 entries of the length RAM. With the forward in front of the compares an earlier design gave -775 ps.

Stage 0 takes records from mw_flw or from the deferred queue, and changes source only between
packets. The stages also stop for a record that must go into a full deferred queue (which the
checker flags) and for a hold that finds the move queue full. A deferred record goes into the
queue instead of the skid buffer.

The unit is built from the modules below. ``mw_tro`` itself holds the slot writes, the
hold-timeout FLUSH, the event outputs and the output skid buffer, and connects the rest. The
slice word and the event bits are in ``mw_tro_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``mw_tro_pipe``
     - Stages 0 to 3, input select, slot RAM, stage-2 forward and arithmetic
   * - ``mw_tro_order``
     - Sequence arithmetic and held-entry order of one slice, for stage 1 and each forward
   * - ``mw_tro_held``
     - Held entries against the segment, in stage 2
   * - ``mw_tro_decide``
     - Stage-3 decision, new slice, owed marks and cut entries
   * - ``mw_tro_pend``
     - Pending change, drain order and the slice an END writes
   * - ``mw_tro_defer``
     - Deferred queue
   * - ``mw_tro_drain``
     - Drain entries and the decision channel to mw_flw
   * - ``mw_tro_alloc``
     - Held-flow index allocator
   * - ``mw_tro_move``
     - Hold moves from mw_pbf to DRAM, and the write-error flag of each held slot
   * - ``mw_tro_rij``
     - Re-injection reads, the frames to mw_prs and the lost frames
   * - ``mw_tro_scan``
     - Held-flow table and the hold-timeout scan

Held segments
-------------

A TCP segment whose first byte lies beyond next is compared with the four held entries. One
that lies wholly inside an entry, or inside a run of entries that join end to start, is a
copy of held bytes (below). Otherwise it is held when first + L - next, modulo 2^32, is below
65,536, no held entry starts inside it (after its first byte and before its end), an entry
is empty, the move queue has room, and the flow has a held-flow index or the allocator
offers one. A segment
that starts inside held entries keeps only its bytes beyond them, so its entry starts at the
farthest end of those entries. Held entries therefore never share a byte. The START leaves
with ``TRO_HOLD`` and no scan range, and the change waits for the END. At the good END the entry is written, the allocator's
offer is taken for a first hold, and a move job is queued. The move engine reads the frame a
cell at a time through ``pbf_req_*`` and writes each cell to DRAM as one burst at
``held_base + 9,216 x slot``, where the slot is the held-flow index times four plus the entry.
It then frees the cells through ``free_*``. The frame length, the kept mark and the epoch
stamp (see Split resend) go to a 65,536-entry length RAM at the slot.

Every write of mw_tro uses tag 0, so its B responses come back in request order. A 64-entry
FIFO keeps the slot of each burst that waits for its response, and a burst's AW waits while
it is full, which mw_mem's limit of 64 outstanding writes never lets happen. At the frame's last B
response we write whether any of its bursts got SLVERR or DECERR to a 65,536 x 1
write-error RAM at the slot, and the move counts the frame in ``written``. Every frame writes
its flag, so the RAM needs no clear.

A held entry keeps its bytes against every later copy. We never scan a byte of a held entry
from another frame, and no other frame carrying such a byte leaves before the held copy has
been decided. The only exceptions are bytes that a fail-open outcome or a frame that wins
over held entries has already scanned, described below. The entries that start inside a
segment's new bytes decide how it is scanned. Those that reach the segment end, directly or
through entries that join end to start, form the held run, and the others lie before it.
The outcomes are:

* No entry starts inside the new bytes. The new bytes are scanned whole.
* Every new byte lies in the run, which starts at next. The segment is a copy of held bytes.
* Entries start inside, all of them belong to the run, and the run starts after next. The
  new bytes before the run are scanned and the frame is held behind the run, a tail hold
  (see Split resend below).
* An entry lies before the run (or there is no run). One scan range cannot cover the new
  bytes on both sides of it, so the segment is scanned in two passes (see Split resend
  below).

A copy of held bytes, at next or beyond it, is dropped (``TRO_DROP`` with reason
``TRO_RSN_HELD_COPY``) because the held copy wins. Nothing changes: next, the entries and the
TCP state stay, and the good END writes only the epoch. It counts ``TRO_RETRANS`` and
``TRO_HELD_COPY`` (and ``TRO_RST`` on a RST), and mw_vdt counts the frame by ``VDT_DROP_TCP``.
Its good END asks for the drain like the wait rule of Drains, which starts a drain when an
entry lies at next or entries are owed, so a copy that arrives while the flow waits for a
drain entry starts the drain once one is free.

For example, with next at 600 and 650 to 699 held, copies of 650 to 689 and of 650 to 699
are dropped. A copy of 600 to 699 is scanned for 600 to 649 and held, and comes back after
650 to 699, behind next. A copy of 600 to 749 is scanned for 600 to 649 at once and held,
and it is scanned again for 700 to 749 when it comes back behind the held copy.

A segment beyond next that takes fail open starts its scan after the farthest end of the
entries that it starts inside or that lie wholly inside it, and scans on to its end, over any
held run. Next moves to the segment end (one more for a FIN). So the frame wins for the bytes
that it shares with a run, and the receiver gets exactly the bytes we scanned. For example,
with next at 5,100, every entry taken and 5,200 to 5,299 held, a fifth segment 5,250 to 5,349
is scanned from 5,300 (``ST_SCAN_OFF`` = 50). With 5,400 to 5,499 held instead, a fifth
segment 5,350 to 5,449 is scanned whole, next becomes 5,450, and the held copy is scanned
from 5,450 when it comes back.

A drain starts at the packet's good END in three cases. An in-order or overlapping segment
leaves an entry starting at or before the new next (it reached or passed it). Any other
segment that commits, is dropped by the wait rule or is a copy of held bytes finds an entry
starting exactly at next. Or a segment takes fail open, or wins over held entries, while the
flow holds segments. In the last case entries behind the new next come back as old data and
pass unscanned, an entry that next lies inside is scanned from next, and entries beyond it
are held again. The held
entries are cleared from the slice, the entries are ranked by distance from next, and a job
for the re-injection engine names the held-flow index, the slots in that order and the drain
entry. The engine waits until every move queued before the job has had its last write
accepted by mw_mem, reads each frame's length and then its lines (bursts cut at 4 KiB), and
sends the frames to mw_prs with ``rij_last`` and ``rij_keep`` from the length. A frame starts
once its first four beats are in the 288-beat read buffer and its write-error flag has been
read (see below), and its beats then leave as they arrive, so mw_prs and the scanner work on
a long frame while the rest of it is still being read. The reads of the oldest frame were
issued before those of any later one, so these waits cannot deadlock. After the last frame of
the job the index goes back to the allocator, so a
new hold of the flow during the drain takes a fresh index (a drain of owed entries alone
keeps it while other entries stay held, see below).

A held frame is lost when a write burst of its hold move or a beat of its re-injection read got
an error response (SLVERR or DECERR). Nothing else makes a frame lost, so the DRAM responses
alone decide it, not the timing. The engine reads the write-error flag of the slot when the
frame's first beat arrives, once ``written`` has reached the job's stamp (the same modular
compare as for the read start). mw_mem never issues a read of a line that has an accepted write
without its B response, so this wait is as good as never taken, but the order does not rest on
it. The engine also ORs the error responses of the frame's first four beats, which hold the
256 bytes that mw_prs parses into the START, and apart from them those of the later beats.

Where the lost frame is dropped depends on where its error lies:

* A write error, or a read error on one of the first four beats, is known before the frame
  starts. Its beats are dropped from the buffer and nothing of it goes to mw_prs, because a
  START parsed from a bad header could name another flow.
* A read error on a later beat is known only at the last beat, which waits for it. The frame has
  gone to mw_prs with a good header, and its last beat carries ``rij_lost``. mw_prs ends it with
  ``FSTAT_LOST``, so every unit treats it as a bad frame and commits nothing, and mw_vdt drops it
  and frees its cells without a counter of its own.

Either way the frame is never forwarded and raises no alert, ``TRO_REINJ`` does not count it,
and ``TRO_HELD_ERR`` counts it once, when its last beat leaves the buffer. The error responses
themselves are counted by mw_mem (``MEM_RD_ERR``, ``MEM_WR_ERR``). Once the block is idle,
``TRO_HELD`` - ``TRO_REINJ`` - ``TRO_HELD_ERR`` frames are still held, apart from those of
flows lost while they hold.

The drain goes on as if the lost frame had been decided (see Drains), and the index goes back
to the allocator after the last frame of a releasing job, lost or sent. A lost frame is never
decided, and the drain start has already cleared the held entries, so next stays at the lost
frame's first byte and the sender's resend fills the gap, scanned in order. Later frames of the
same job come back beyond next and are decided as usual, held again under a fresh index or
given the fail mode. A later frame that takes fail open (no free index, or a fail-open timeout
drain) skips the gap with ``ST_TRO_DISC`` like any fail-open segment, and the sender's resend
of the lost bytes then lies behind next and passes unscanned as old data. For example, with
next at 600 and 650 to 699 and 700 to 749 held, the gap closer 600 to 649 starts a drain, and
the read of 650 returns SLVERR. That frame is dropped, 700 comes back beyond next and is held
again, and the resend of 650 to 699 is scanned in order and starts a drain of 700.

The held-flow allocator gives out indices 0 to ``HELD_FLOWS`` - 1 in order after reset and then
reuses returned ones from a FIFO, so it needs no sweep.

Split resend
------------

A segment at or over next whose new bytes hold an entry before the run (the fourth outcome
above) is usually a sender's coalesced go-back-N retransmission, and one whose new bytes end
in a held run (a tail hold, the third outcome) a resend of the segments ahead of a held one.
We scan both in two passes, so that every held entry inside keeps its bytes, the new bytes
around it are still scanned in sequence order, and the frame leaves only after the held
copies have been decided.

Pass 1 is decided at arrival. Counted in bytes from next, let d be the start of the nearest
entry inside the new bytes, e the farthest end of the entries before the run, and c the start
of the run, or the count of new bytes when there is no run (so d < e < c). A tail hold has
no entry before the run, and d = c. Pass 1 needs an empty entry position and a drain that
starts at the frame's own good END. The drain can start when a drain entry is free and fewer
than ``DRAINS`` marks are outstanding, or when the slot's own drain runs (the frame is
re-injected or comes from the deferred queue) and the END extends it, and in both cases the
job queue has room. When d > 0 and both hold, the START and its good END do the following.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field or effect
     - Pass 1
   * - ``ST_TRO_ACT``
     - ``TRO_SCAN``, with ``ST_TRO_SPLIT`` (START bit 787) set
   * - Scan range
     - offset ``next - first`` (0 in order), d bytes, stream offset ``next - base``
   * - ``ST_TRO_ANOM``, ``ST_TRO_DISC``
     - 1, 0
   * - New next
     - ``next + d``, and a FIN takes no sequence number
   * - Held entry
     - Split: offset ``(next - base + e)`` modulo 2^16, length ``c - e``, in the
       lowest-numbered empty entry. Tail hold: the lowest-numbered empty entry position,
       whose DRAM slot takes the frame. It has no bytes and never reaches the slice
   * - Events
     - ``TRO_ANOMALY`` and ``TRO_HELD``, no ``TRO_INORDER``
   * - Good END
     - ``CX_ANOM`` set, the move queued, and the drain started, with the held entries
       cleared. The move is queued ahead of the drain job, which waits for it. The move
       frees the cells only once ``held_done`` has counted this END, because mw_anc may
       still be reading them for the scan

The START tests the drain room, and its END is the next record in stage 3. Only an END or a
FLUSH takes a drain entry, a mark or a job, and neither can come between the two, so the
room seen at the START is still there at the END. The checker asserts that the drain
starts (``a_last_drains``).

Pass 1 is a real scan. mw_anc, mw_ver and mw_rul see an ordinary SCAN, so content events,
rule checks, the chains and the matched set advance over the d bytes. mw_vdt keeps the frame
for its copy and leaves the cells to the move (see mw_vdt for the verdicts it carries to the
copy). The header-only action is left to the copy, which mw_hcl matches again, so a
header-only alert is made once.

The drain ranks the entries by distance from next as usual, except that the frame's own
entry goes last. The first run lies at the new next and is scanned in order. Entries beyond
it come back beyond next and are held again. The frame comes back last, and this copy (pass
2) is decided like any segment. Its new bytes now start at the end of the first run. When
they still hold an entry before the run, or end in a held run, the copy is split or held
behind the run again, which extends the running drain, so no second ``DRAIN_MARK`` is sent.
Each pass peels off one run, and the held copy wins for every run. Otherwise its new bytes
are scanned as an overlapping segment, or the copy lies behind next (always so after a tail
hold) and is NOSCAN, and mw_vdt gives the frame its verdict on this copy, once.

The copy's START carries ``ST_TRO_COPY`` (START bit 788), so mw_vdt knows the frame it kept at
pass 1. The good END of pass 1 stores the frame's ``TCP_SEQ`` and payload length in the drain
entry that it starts or extends, and the re-injected START of that slot with the same two values
takes the bit. Its END clears them, and a copy that is split again stores them anew, so every
later copy carries the bit too. Every other START has it at 0, including the held copies of the
same drain, a MAC copy of the resend deferred behind the drain, and the frames of drains that no
split started or extended. We match the values instead of counting the frames still to come,
so a frame lost at re-injection has no part in it.

Each pass is a packet of its own for the TCP state and the counters. Pass 1 commits its new
next and entry at its good END, a FIN or RST takes the state at pass 1, and ``TRO_RST``
counts a RST at each pass, as for any held segment and its copy. A bad END at pass 1 changes
nothing and the frame is dropped by mw_vdt as usual.

Every pass of one frame is decided under one rule version, the epoch of its first pass. A
held frame is kept when one of its passes has already been decided: pass 1 of a split resend
or tail hold, or a copy (``ST_TRO_COPY``) that is split or held again. The move of a kept
frame writes the kept mark and the ``ST_EPOCH`` of that START to the length RAM. The job that
the kept pass's good END pushes, whether it starts the drain or extends it, is a kept job and
carries that epoch. Every frame of a kept job goes out with ``rij_kept`` set and the job's
epoch on ``rij_epoch``, which mw_prs takes as the frame's stamp: the held and owed frames
ranked ahead of the kept frame as well as the kept frame itself, which is last. So the whole
job is decided under one rule version, and no ``ST_EPOCH_CHG`` appears inside it. The jobs of
every other drain (gap closers, fail-open wins, hold timeouts, any END that is not a kept
pass) go out with ``rij_kept`` at 0 and are stamped again at re-injection, so a simply held
frame does not hold back a swap.

mw_csr counts the frames in flight under each epoch, and mw_tro keeps those counts right for a
kept job. The kept frame stays counted from its first pass and is counted out when mw_vdt is
done with its copy, also when the copy ends with ``FSTAT_LOST``, or by ``held_lost_valid``
with its stamp on ``held_lost_epoch`` when it is lost before mw_prs. Every other frame of the job was counted out at its own held END, so mw_tro counts it in
again under the job's epoch (``held_sent_valid``, ``held_sent_epoch``) when mw_prs takes its
first beat on ``rij_*``. It is counted in at that handshake rather than at mw_prs's stamp, so
the count is up before the kept frame behind it can leave or be lost. A frame of a kept job
that is lost before mw_prs was never counted in again and counts nothing, and one that ends
with ``FSTAT_LOST`` was counted in at its first beat and is counted out by mw_vdt.

For example, with N+50 to N+99 held and the split resend N to N+149 under epoch 0, a swap
before the re-injection leaves both frames of the job under epoch 0. N+50 is counted in again
under epoch 0 as it goes out, the copy behind it keeps the count of the frame's first pass,
and the count of epoch 0 reaches zero only after both have been decided.

A lost copy ends its drain entry like any lost frame (see Drains). Its copy mark is cleared
when a loss of the entry is applied, or at the copy's END when it ends with ``FSTAT_LOST``, so a
later frame with the same ``TCP_SEQ`` and payload length cannot take ``ST_TRO_COPY``. mw_vdt's carried verdicts for the slot stay as they are,
because only a START with ``ST_TRO_COPY`` reads them and the next pass 1 of the slot
overwrites them.

When d = 0 the nearest entry starts at next and pass 1 has no byte to scan. The frame is then
held as a plain hold (``TRO_HOLD``, no scan range) with the same entry, next stays,
``ST_TRO_ANOM`` is set and ``TRO_ANOMALY`` and ``TRO_HELD`` count. An entry lies at next only
while its flow waits for a drain entry, and the plain hold needs the same drain room as pass
1, so its END starts the drain with the frame last.

A frame that has an empty entry position but no drain room, and a frame with d = 0 and no
empty entry position, take the wait rule of Drains instead, because a frame held in the slice
would later be ranked by offset and come back ahead of a run that it overlaps. The frame is
dropped with ``TRO_RSN_OOO`` under either mode and changes nothing. It counts ``TRO_ANOMALY``
and ``TRO_HOLD_OVF`` (no fail-mode counter), and its good END asks for the drain. The sender
resends, and the first resend that finds the drain room is held. A frame held by a split
pass therefore never waits in the slice, and its flow cannot be evicted between pass 1 and
its copy, because a draining slot is not evicted.

With d > 0 and all four entries taken (owed ones included), or for a frame of a hold-timeout
drain, the frame cannot be held, and it wins under either mode. It is scanned from next to its
end (``ST_SCAN_OFF`` = ``next - first``, ``ST_TRO_ANOM`` set, no ``ST_TRO_DISC``), next becomes
the segment end (one more for a FIN), and every held entry drains as at a fail-open gap.
Entries it covers come back behind next as old data, and one it covers in part is scanned
from next. It counts ``TRO_ANOMALY`` and, with ``HOLD`` = 1 outside a timeout drain,
``TRO_HOLD_OVF``, and no fail-mode counter. Every byte of the frame is scanned in order, so
nothing leaves unscanned. Its new bytes always end within 64 KiB of next and the flow
already has a held-flow index, and a full move queue only makes the START wait.

Example: next at N, N+50 to N+99 held, and the resend N to N+149. Pass 1 scans N to N+49
(``ST_SCAN_LEN`` = 50), next becomes N+50, and the frame is held with the entry N+100 to
N+149. The drain sends N+50, which is scanned in order, and then the frame, whose copy is
scanned for N+100 to N+149 (``ST_SCAN_OFF`` = 100, ``ST_TRO_ANOM`` set, ``TRO_ANOMALY``) and
forwarded unless a rule drops it. Both fail modes do the same. With N+30 to N+89 held and
the resend N to N+89 instead, the tail hold scans N to N+29, next becomes N+30, and the
drain sends N+30, scanned in order, and then the frame, which lies behind next (NOSCAN,
``TRO_RETRANS``) and leaves after the held copy's verdict.

With 650 to 699 and 750 to 799 held and next at 600, a resend of 600 to 849 is scanned for 600
to 649 and held with the entry 800 to 849. The drain scans 650 to 699, holds 750 to 799 again
and sends the frame, which is split again (700 to 749 scanned, next 750, entry 800 to 849).
The drain goes on with 750 to 799, scanned in order, and the frame, now scanned for 800 to
849. With 650 to 699 and 800 to 899 held instead, the same resend is held with the entry 700
to 799. The drain scans 650, holds 800 again and sends the frame. Its copy is scanned for 700
to 799 and held behind the run (next 800), and the extended drain sends 800 to 899, scanned in
order, and then the frame, which lies behind next.

Drains and the deferred queue
-----------------------------

A drain takes one of ``DRAINS`` entries, which keep the slot, the re-injected frames still to
be decided and the packets waiting in the deferred queue. mw_tro sends ``DRAIN_MARK`` when it
takes the entry. A START from mw_flw whose slot has an entry and which is not re-injected is
deferred: the START and its END go into the deferred queue whole, nothing goes out, and the
slice is not touched. An END of a re-injected frame counts the entry down. While an entry has
no frame to come and packets in the queue, the queue is read at the next packet boundary, and
its packets go through the pipeline again and are decided as usual. The queue gives out one
packet at a time and takes the next only after the last one's END has been decided, because
that END may extend the drain, and then the packets behind it wait for the new frames.
``DRAIN_END`` is sent at the END that leaves the entry with nothing to come and nothing queued,
and the entry is freed.

A frame lost at re-injection (see Held segments) counts the entry down too. One that ends
with ``FSTAT_LOST`` does so at its END like any re-injected frame. For one dropped before
mw_prs, the engine reports it with the entry that its job started or extended, and the entry adds it to a
pending count. A pending loss is still among the frames to come, so no END can end the entry
meanwhile and the queue stays shut. One pending loss is applied a cycle, in a cycle in which
stage 3 holds no record of the entry's slot, so it never meets a decision, a deferral or a
queue release of that entry. When the loss leaves nothing to come and nothing queued, the
entry is freed and ``DRAIN_END`` goes out with the drain's slot and flow. That needs a cycle
in which the channel sends nothing else (no END or FLUSH in stage 3 and no second message
waiting), and the loss waits for one. When packets wait in the queue, it releases them as
usual and the last one's END ends the drain. The losses are applied from registers, so the
stage-3 paths do not grow. A MAC START of the slot that reaches stage 3 after the end is
decided as after any ``DRAIN_END``.

A loss can also be applied while stage 3 is empty between a deferred START and its END, for
example behind a long MAC frame whose END has not reached mw_tro. The queue may then release
that START before its END has been queued. This is safe, because stage 0 changes source only
between packets, so it waits on the empty queue while the END moves through the stages into
it, and then takes the END from the queue.

Only the packets that pass mw_flw's lookup before the ``DRAIN_MARK`` takes effect there are
deferred, because later ones park in mw_flw. They are the records in mw_flw's last stage and
output FIFO, the three stages of mw_tro, and those that enter while the mark travels, at most
seven packets a drain. The queue keeps eight packets for
each drain entry, and the checker asserts that it never fills. A full queue would stop mw_tro
in front of the re-injected frames that empty it.

Every START from mw_flw with a slot sends one ``DRAIN_PASS`` at the decision on its END,
whether the packet is scanned, held, trimmed or deferred, and whatever the END status. When
that END starts a drain the ``DRAIN_MARK`` goes first, and when it ends one the PASS goes
before the ``DRAIN_END``. The messages are registered and sent one a cycle in the order of
the decisions. An END with two messages sends the second in the next cycle, and an END or
FLUSH that follows at once waits that cycle in stage 3. A PASS at the START would leave the
slot unguarded while the END travels to mw_tro, so a miss could take the slot before the mark
arrives. A FLUSH record with ``FLW_HIT`` status is counted in flight by mw_flw too, and sends
its ``DRAIN_PASS`` at its own decision in stage 3, after the ``DRAIN_MARK`` when it starts a
timeout drain and also when it changes nothing. The ``FLW_NONE`` answer sends none.

Example: next at 1,100 with 1,200 to 1,299 and 1,300 to 1,349 held. A segment 1,100 to 1,199
is scanned, and its good END sends ``DRAIN_MARK`` and queues both held frames. A MAC segment
at 1,350 that follows at once is deferred. The re-injected 1,200 and 1,300 come back through
mw_prs and mw_flw and are scanned in order, then 1,350 is taken from the queue and scanned, and
its END sends ``DRAIN_END``.

mw_flw needs a handler for each mark, and the handler of an ended drain stays taken while
mw_flw releases the frames parked during the drain. So mw_tro also counts its marks
outstanding, up by one at each ``DRAIN_MARK`` and down by ``drain_freed``, and a drain
starts only while fewer than ``DRAINS`` marks are outstanding, as well as only in a free entry.
A drain entry can thus be free while its drain cannot start yet.

A drain that should start while every entry is taken, or while ``DRAINS`` marks are
outstanding, does not start, and the held entries stay. Those that next has passed wholly are marked owed (``CX_HELD_OWED``, one bit per entry)
in the slice that the END writes. An owed entry lies behind next, where its 16-bit offset no
longer places it, so the decision leaves it out: it cuts no new bytes, is never a duplicate
and only keeps its place among the four. Next lands inside an entry when a fail-open segment
or a frame that wins over held entries ends inside it, or when a FIN takes the sequence
number of an entry's first byte. The END
then cuts the entry down to its bytes beyond the new next (its offset becomes next's and its
length shrinks by the bytes passed), so it lies at distance 0 like any entry at next. Its
frame still comes back whole, as an overlap that is scanned from next. While a flow owes a drain, every good END that commits wants
the drain, and so does the hold timeout's FLUSH, and the first of them that finds a free
entry starts it. The owed entries go first in the drain order and come back as old data.
When nothing but the owed entries is due at that END, the drain takes them alone, and the
other entries stay held under the same held-flow index, which the job then does not give
back. Their held-flow table entry and first-hold tick stay too, so they keep their timeout,
and a hold during that drain uses the kept index and an entry freed by the owed job. A
segment held while the drain was owed is therefore not sent round and held again. An
entry that next has reached but not passed needs no mark, because it still lies at distance
0 and the next good END finds it there.

While such an entry lies at next, nothing is missing before the held bytes and the flow only
waits for a drain entry. A segment beyond next that cannot be held then takes neither fail
mode, because a fail-open skip would pass held bytes that were sent once and in order. It is
dropped with ``TRO_RSN_OOO`` under either mode and counts ``TRO_OOO`` and ``TRO_HOLD_OVF``, and
its good END asks for the drain like a committing END. The sender resends the segment, and
the first resend whose END finds a free drain entry starts the drain. A frame of a hold
timeout drain still takes its fail mode. A frame over held entries whose drain cannot start
takes the same rule (Split resend), and so does the END of a copy of held bytes, which asks
for the drain without a fail-mode count. For example, with every drain entry taken, next at
5,100 and 5,200 to 5,299 held, 5,100 to 5,199 is scanned and leaves the entry at next, and
5,300 to 5,599 are held in the other three entries. A fifth segment 5,600 to 5,699 is dropped.
Once a drain entry is free, its resend is dropped again and starts the drain, 5,200 to 5,599
come back and are scanned in order, and the next resend of 5,600 is scanned in order.

The owed and cut marks are judged from each entry's distance to the old next and the length
of the jump, never from the 16-bit offsets against the new next. A fail-open segment that
ends 64 KiB or more beyond next counts as a jump of 65,536 bytes. Every held entry ended
less than 64 KiB beyond the old next, so such a jump marks all of them owed. For example,
with next at 0 and 10,000 to 10,099 held, a fail-open segment at 70,000 moves next to 70,100
and marks the entry owed, so a later segment at 75,536 is not taken for a copy of it.

A flow's frames leave mw_tro, and so mw_vdt, in the order in which mw_tro decides them. While
a drain is owed, every packet of the flow is decided as it arrives and leaves at once. The
packet whose good END finds a free entry (or the FLUSH) starts the drain and leaves ahead of
it. The drain then sends the owed frames in sequence order, then the other held frames by
distance from next, and after them the packets deferred behind the drain in arrival order. The
owed frames are in sequence order as long as next has moved less than 64 KiB past them, and
in an order that is not specified after that (``interface.rst`` does not yet state that
this order is free, which is open). They pass unscanned either way. A drain started
at once would have sent the owed frames ahead of the packets decided meanwhile.

Example: a flow holds 5,200 to 5,549 in four entries with next at 5,100, and a fifth segment
at 5,600 takes fail open while four other flows drain. Next becomes 5,650 and the four
entries are marked owed. The flow's in-order segments at 5,650 and 5,750 are scanned whole
and leave at once, and their ENDs find no free entry either. When one of the other drains has
ended, the next good END of the flow (say 5,850) starts the drain. The frames leave as 5,650,
5,750, 5,850 and then the four held frames, which come back behind next and pass unscanned.

Example of a fail-open segment that ends inside a held entry: a flow holds 5,200 to 5,299,
5,400 to 5,499, 5,600 to 5,699 and 5,800 to 5,899 with next at 5,100, and a segment 5,350 to
5,449 takes fail open while every drain entry is taken. It is scanned whole, next becomes
5,450, the first entry is owed and the second is cut to 5,450 to 5,499, which lies at next.
Copies of 5,450 to 5,479, of 5,430 to 5,489 and of 5,470 to 5,489 are dropped as copies of
held bytes, and the first of them whose END finds a free drain entry starts the drain.
5,200 comes back as old data and 5,400 to 5,499 is scanned from 5,450 in order.

A drain lasts from its ``DRAIN_MARK`` to its ``DRAIN_END``. Without other traffic the first
re-injected START reaches stage 3 229 cycles after the mark, whatever the frame's length, and
the drain ends 256 to 337 cycles after it (the last three drains of ``make test-top-mix``, with
160-cycle DRAM reads). Under egress backpressure the re-injected frames move through the
pipeline at the egress rate like every other frame. The 12 drains of ``make test-top-smoke``
then took 1,937 cycles (88 packets) on average and the 13 of ``make test-top-mix`` 1,026
cycles (48 packets). The re-injected frames waited at mw_prs's re-injection port for 54% and
6% of that time. From the start of a hold move to the free of its cells took 6 to 263 cycles,
and from a drain start to the first DRAM read of its job 4 to 608 cycles, which includes the
wait for the jobs and moves ahead of it (``make test-top-smoke``, and 6 to 153 and 4 to 34
cycles in ``make test-top-mix``). These figures come from a build of those targets with an
event probe in mw_tro, which is not kept in the repository.

The spare half of ingress is 32 bytes a cycle. Under 64-byte frames at line rate, a drain of
four 9,000-byte held segments (``make test-top-drain-rate``) moved the frames to DRAM at
31.4 bytes a cycle (100.6 Gb/s) and re-injected them at 45.0 bytes a cycle (144.0 Gb/s). The
drain took 1,763 cycles, and ingress was stalled for 552 of them. Re-injection is not
paced to the spare half, so this misses the requirement of no ingress backpressure at line
rate.

Hold timeout
------------

The held-flow table has one entry per held-flow index with the flow index, the tick of the
first hold, the rule group of that packet and the mark described below (a ``mw_ram_1r1w`` of
``HELD_FLOWS`` x 46 bits).
It is written at a first hold and cleared when the flow's frames drain or are dropped. A
background scan reads one entry a cycle over the indices given out since reset and stops at
an entry whose age (``tick`` minus its tick, modulo 2^16) exceeds ``hold_timeout``. It then
asks mw_flw for a FLUSH of that flow and waits until the FLUSH record, matched by its flow
index, has passed stage 3. A ``hold_timeout`` of 0 stops the scan.

mw_flw serves one FLUSH request at a time, so the scan cannot ask for the next flow before
the answer. The wait is bounded instead: mw_flw must answer an accepted request, and the
record must pass stage 3, within 8,192 cycles in which mw_tro's pipeline moves. The checker
``mw_tro_chk`` asserts this bound (``a_flush_wait``). A flow whose timeout falls due is
therefore asked for within one scan pass (one cycle per held-flow index given out) plus
8,192 moving cycles for every FLUSH that the scan asks for ahead of it. With flows A and B
due at once and A found first, B waits for A's answer and is then asked for, so B waits at
most one pass and 8,192 moving cycles, whatever A's flow does. A FLUSH of a flow that mw_flw cannot
find still comes back, as ``FLW_NONE``, so it cannot stop the scan.

The request in service names the held-flow index whose entry the scan found, so the FLUSH
record needs no field for it. The scan notes whether any write reached that table entry
between its read and the answer. If none did, and the FLUSH does not find the flow holding
under that index, the entry is stale: the flow or its held entries were lost to a DRAM error
response, or its flow index now names another flow. A ``FLW_HIT`` answer with no held entries
or another index shows this at once. mw_flw also answers ``FLW_NONE`` when a DRAM read of the
FLUSH fails, so a first ``FLW_NONE`` only sets a mark in the table entry and changes nothing
else, and the scan asks again on its next pass. A ``FLW_NONE`` for a marked entry shows a
stale entry. A stale FLUSH clears the entry and returns the index to the allocator, and
changes nothing else (no fail mode, no drain, no ``TRO_HOLD_TIMEOUT``). A FLUSH whose entry
was written meanwhile changes nothing at all, and the scan finds the entry again with its new
contents. The returned index waits in a register for a cycle in which the re-injection engine
returns none, which it always finds long before the next FLUSH can come back.

For example, a flow holds under index 5, and a DRAM write error has lost its directory way, so
mw_flw no longer finds it once it is evicted. Its FLUSH comes back as ``FLW_NONE`` and marks
entry 5, and the next one clears it, so index 5 goes back to the allocator and the scan stops
asking for the flow. Had the flow been there and the first answer a read error, the second
FLUSH would have found it and taken its fail mode as usual. The held frames of a lost flow are
never forwarded and no counter counts them. If instead a new flow takes the flow index and
holds under index 9, the FLUSH for index 5 finds index 9 in the slice, clears entry 5 and
leaves the new flow alone, which times out on its own first-hold tick.

At the FLUSH record, a flow that still holds segments takes the fail mode of the group kept
in the table. Both fail modes clear the entries and start a drain of all of them, and the
drain entry is marked so that none of its frames is held again. A re-injected frame that
still lies beyond next then takes its group's fail mode like a fifth held segment, so the
timeout releases every held segment of the flow.

* Fail open moves next to the nearest held entry that is not owed, which lies beyond next
  (an entry at next is the case below). The first re-injected
  frame that is scanned carries ``ST_TRO_DISC``, so the units behind drop their carried
  stream state, and every later gap is skipped with ``ST_TRO_DISC`` too. The mark is cleared
  at that frame's good END, so when the frame ends with ``FSTAT_LOST`` the next scanned frame
  carries it instead.
* Fail closed leaves next where it was, so every re-injected frame beyond next is dropped with
  ``TRO_RSN_OOO`` and gets its verdict and its count in mw_vdt like any other packet. Each
  frame dropped this way is also counted by ``TRO_HELD_DROP`` at its decision. A frame that
  lies at next when it comes back is scanned in order and not counted.

Owed entries come back first and pass as old data under either mode. A flow whose entries
are all owed has nothing waiting beyond next, so its FLUSH starts the owed drain and takes
no fail mode (no ``TRO_HOLD_TIMEOUT``). Under fail open the same holds when the nearest entry
that is not owed lies at next, which happens to an entry that a fail-open segment stopped at
and to an entry that a good END reached while every drain entry was taken. There is no gap to skip, so the FLUSH
starts a plain drain with no ``ST_TRO_DISC`` and no ``TRO_HOLD_TIMEOUT``. The frame at next
continues the stream and counts in order, and a frame that still lies beyond next when it
comes back is held again under a fresh index and waits for a timeout of its own. Under fail
closed that FLUSH takes the fail mode, and the frames that reach next in turn are scanned in
order while those beyond a gap are dropped. Every one of these drains needs a drain entry.
When all are taken, the FLUSH changes nothing and the scan asks for the flow again on a later
pass. A FLUSH of a flow that holds nothing, or of another kind, passes unchanged.

Example: with every drain entry taken, 9,100 to 9,199 reaches a held 9,200 to 9,299 and
9,300 to 9,399 is held behind it. At a fail-open timeout both come back, are scanned without
``ST_TRO_DISC`` and count ``TRO_INORDER``. Under fail closed, with 3,600 to 3,699 at next and
3,700 to 3,799 and 3,900 to 3,999 held, the first two are scanned and only 3,900 is dropped
and counted by ``TRO_HELD_DROP``.

A frame re-held during a drain takes a fresh index and can time out while that drain still
runs (under long egress backpressure or a small ``hold_timeout``). Its FLUSH changes nothing,
and the scan asks for the flow again on a later pass, after the drain has ended. The frames
of the running job still to come lie beyond the re-held one, because the job sends by
distance. A fail-open skip of next to the re-held frame would let them move next past it, and
it would then come back behind next unscanned. For example, with 13,200, 13,400 and 13,600
draining and 13,400 held again behind next at 13,300, the FLUSH waits until 13,600 has come
back (and been held again too), and the timeout drain then sends 13,400 and 13,600 in that
order.

Events
------

Events of a packet are counted at its good END, so a bad frame counts nothing. A held
segment is counted by ``TRO_OOO`` and ``TRO_HELD`` when it is held (a plain hold over held
bytes and pass 1 of a split resend or tail hold by ``TRO_ANOMALY`` and ``TRO_HELD``), and its
re-injected copy is decided and counted again like
a new packet. The copy usually lies at next by then and counts
as in order.

A hold timeout counts held copies a second time as out of order, with their fail mode, as
follows. Under fail open, every re-injected frame of the timeout drain that is scanned counts
``TRO_OOO`` and ``TRO_FAIL_OPEN`` in place of ``TRO_INORDER`` or ``TRO_ANOMALY``, although next
was moved to the first of them. Only the first frame scanned after the skipped gap carries
``ST_TRO_DISC``. A frame that follows it with no gap continues the stream and is scanned
without the flag, so a string across their boundary is still found. A frame that lies beyond
next again takes fail open like a fifth segment, with ``ST_TRO_DISC``. Under fail closed every
re-injected frame beyond next is dropped and counts ``TRO_OOO`` and ``TRO_FAIL_CLOSED``.
Owed frames and frames that next has passed count ``TRO_RETRANS`` under either mode.

Example: 3,700 to 3,799 and 3,800 to 3,899 are held with next at 3,600, and the timeout takes
fail open. Next moves to 3,700. The first copy is scanned with ``ST_TRO_DISC``, the second
follows it without the flag, and both count ``TRO_OOO`` and ``TRO_FAIL_OPEN``, neither of them
``TRO_INORDER``. Had the second copy been 3,900 to 3,999, it would also carry
``ST_TRO_DISC``.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Counter
     - Counts
   * - 0
     - ``TRO_INORDER``
     - segments with new bytes at next
   * - 1
     - ``TRO_RETRANS``
     - segments wholly before next, and copies of held bytes
   * - 2
     - ``TRO_ANOMALY``
     - partial overlaps, frames over held entries (held, waiting for a drain, or scanned
       whole with no free entry)
   * - 3
     - ``TRO_OOO``
     - segments beyond next at their decision, held ones included
   * - 4
     - ``TRO_FAIL_OPEN``
     - fail-open outcomes (gap, table full, DRAM error)
   * - 5
     - ``TRO_FAIL_CLOSED``
     - fail-closed outcomes (gap, table full, DRAM error)
   * - 6
     - ``TRO_RST``
     - RST segments of flows with a slot
   * - 7
     - ``TRO_DROP_SEQ``
     - always 0. Segments covering a saved drop sequence are dropped and counted by mw_vdt

``hold_evt`` carries the held-segment events.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Counter
     - Counts
   * - 0
     - ``TRO_HELD``
     - segments held (gaps, plain holds over held bytes, pass 1 of a split resend or tail
       hold), at their good END
   * - 1
     - ``TRO_HOLD_OVF``
     - gaps that took the fail mode because the segment could not be held (fifth segment,
       no free index, 64 KiB or more beyond next, or a held entry starting inside it), and
       such gaps dropped while held bytes at next wait for a drain entry, and frames over
       held entries that waited for a drain or were scanned whole because no entry was free
       (not in a hold-timeout drain), at the good END
   * - 2
     - ``TRO_REINJ``
     - frames sent to mw_prs
   * - 3
     - ``TRO_DEFER``
     - packets from mw_flw put in the deferred queue
   * - 4
     - ``TRO_DRAIN``
     - drains started (``DRAIN_MARK`` sent)
   * - 5
     - ``TRO_HELD_ERR``
     - held frames lost to DRAM error responses, one per frame when its last beat leaves the
       re-injection engine's buffer
   * - 6
     - ``TRO_HOLD_TIMEOUT``
     - FLUSH records that took the fail mode (some entry not owed, and under fail open none
       at next)
   * - 7
     - ``TRO_HELD_DROP``
     - held frames dropped by a fail-closed timeout, at their good END
   * - 8
     - ``TRO_HELD_COPY``
     - copies of held bytes dropped, at their good END

Not built
---------

Two questions are open. The 8,192-cycle FLUSH wait is an assumed bound, not derived from
mw_flw. A FLUSH of a flow that mw_flw must fetch from DRAM behind other fetches, or of a flow
parked behind its own drain, has no stated bound, and whether mw_flw parks a FLUSH is not
written down. The held frames of a flow that is lost while it holds are discarded
uncounted at its stale FLUSH (a known issue).

mw_tro does not see the drop sequence that mw_vdt keeps, so a segment that covers it is
decided as usual (its new bytes are scanned and next advances) and is then dropped by mw_vdt.

The chains left behind by a flagged packet that carries none are dropped, and counted by
``VER_CHAIN_DROP``, only at the flow's next carrying packet, which may come much later or
never when the flow ends first.

Test
----

``make test-tro`` drives records from C++ against a TCP model kept in the testbench, written
from the rules above, and compares every output record bit for bit and the event counts.
Directed sequences on three flows (SYN, in order, a bad END, a retransmission, an overlap, a
gap, FIN, a zero-length segment, RST, a flow across 2^32, UDP) are checked against
hand-worked scan ranges and then repeated with every group closed. Packets carry the current
epoch, which moves on now and then, or the one before it, so the model also checks
``ST_EPOCH_CHG``, ``CX_TRO_EPOCH`` and ``CX_TRO_STALE`` through EVICT and FILL. Random phases add up to
9,000-byte segments around next, FILL and EVICT at 16 slots, table-full and DRAM-error
packets, output backpressure, idle gaps, a reset with records in flight and a FILL offered in
the first cycle after reset. A second build at 8,192 slots runs the directed phase and one
random phase. The checker ``mw_tro_chk`` holds the output handshake, the START-END order, the
scan range within the payload and the commit at END. Both builds run with ``HOLD`` = 0.

``make test-tro-hold`` builds mw_tro with ``HOLD`` = 1 at 16 slots, once with two held-flow
indices (which adds a pool-full case) and once with 64, and drives it with models of mw_pbf's
hold reads, mw_mem (read credit, 4 KiB checks, 20-cycle reads, B responses in request order
after each burst's data, reads held while an overlapping write has no B response, and error
responses chosen by frame and beat, with random data on error beats) and mw_prs's
re-injection port, with 30% backpressure on every port. The
directed part checks, against hand-worked results: holds and their cell frees, a gap closer
with a packet deferred behind the drain, the re-injected bytes and their order, the channel
messages (``DRAIN_PASS`` per START and per FLUSH, one mark, one end), tail holds
over a held copy that an overlapping segment runs into and over one that ends with the new
bytes, whose frames come back last and behind next, a bad END on the gap closer, two holds
from one byte, the fifth hold under fail closed and fail open, both timeout outcomes, and a
reset while a frame is being re-injected followed by a FILL in the first cycle after it.
An epoch part defers two packets of epoch 0 behind a drain whose re-injected frame
is stamped epoch 1, and checks ``ST_EPOCH_CHG`` on the re-injected frame and on the first
deferred packet after it, on the next packet of epoch 1, after an EVICT and a FILL that
carries a different stored epoch of mw_flw, across a bad END, and on a gap closer after a
flagged hold, with the stale mark through EVICT and FILL.
A further directed part keeps all four drain entries taken and makes two flows owe a drain,
one by a fifth segment under fail open and one by a segment beyond next that a held entry
starts inside, which is scanned only after the held bytes. It
checks that nothing is re-injected while no entry is free, that the owed marks leave in the
EVICT record and come back with the FILL, that a later good END starts the drain and takes
only the owed entry when a segment beyond next was held meanwhile, and that for a third flow
the hold timeout's FLUSH starts it without counting a timeout. The
second build also makes twelve holds while mw_pbf refuses hold reads, so that holds wait for
the move queue. The random part sends 1,500 segments on four flows (in order, gaps, fills of
gaps with overlap, coalesced retransmissions, go-back-N resends with new data after the
highest byte sent while the flow holds one to three segments, duplicates and 5% bad ENDs,
two flows fail open and two fail closed), feeds every re-injected frame back as mw_flw
would, and compares each flow's
decisions, the re-injected frames, the freed cells and the counters with a TCP model written
from this page. It keeps at most two packets of a draining flow in flight, as mw_flw's
parking will. The model takes the drain room as given when a frame over held entries is
decided, which holds for four flows unless a mark is still outstanding. In the run of ``make
test-tro-hold`` 47 of the resends are split or held behind a run. The checker adds the held-segment handshakes, at most four held entries per
slot, drains only at a good END or a timeout, drain jobs in sequence order, a record sent
once when stage 3 stops, a deferred queue that never fills, and the FLUSH wait bound
(``a_flush_wait``).

Two more directed parts cover the held-segment cases of this page. With every drain entry
taken, a fail-open segment 5,350 to 5,449 ends inside a held 5,400 to 5,499. The test checks
that it is scanned whole, that copies of 5,450 to 5,479, 5,430 to 5,489, 5,470 to 5,489 and
5,450 to 5,499 are dropped with ``TRO_RSN_HELD_COPY`` and counted by ``TRO_RETRANS`` and
``TRO_HELD_COPY``, that a later copy's END starts the drain, which sends the owed frame, the
one cut at next and the two beyond it in that order, and that the one cut at next is scanned
from 5,450. A
fail-open hold timeout of two contiguous copies checks that both count ``TRO_OOO`` and
``TRO_FAIL_OPEN`` and that only the first carries ``ST_TRO_DISC``. Both parts fail on the
design before these rules were built. A last part takes the hold timeout of an entry at next
with every drain entry taken. Under fail open it checks the plain drain of the example above
(no ``ST_TRO_DISC``, in-order counts, no ``TRO_HOLD_TIMEOUT``), and under fail closed that
``TRO_HELD_DROP`` counts only the frame beyond the gap. It fails on the design that took the
fail mode at such a FLUSH and counted every entry at the FLUSH. The same part then jumps next
70,000 bytes under fail open past a held entry and checks that a segment at the entry's
16-bit offset is held, not taken for a copy. A partial-drain part holds a segment deferred
behind the drain of an owed entry alone, checks that it is held under the kept index and
re-injected with its own bytes, and that the hold timeout counts from the first hold. A
last part times out a frame held again while its drain still runs and checks the example of
Hold timeout. It fails on the design that extended the running drain at that FLUSH.
A gone part holds a segment, evicts the flow and answers its FLUSH twice with ``FLW_NONE``,
times out a flow whose first FLUSH answer is ``FLW_NONE`` and whose second finds it, then
lets a new flow take the same flow index and hold under another index, and answers the old
entry's FLUSH with ``FLW_HIT``. It checks that the stale FLUSHes neither drain nor count a
timeout, that the scan does not ask again after them, that the flow found at the second FLUSH
gets its held frame back, and that both stale indices are given out again (with two
held-flow indices, a third hold would find the pool full otherwise). It fails on the design
that kept stale entries.
A wait part takes every drain entry, leaves a held entry at next behind an in-order segment
and holds three more, and checks that a fifth segment is dropped without a fail-open outcome,
that its resend starts the drain once an entry is free, and that the four held frames and the
next resend are scanned in order. It fails on the design that skipped next past the held
entries.

An overtake part checks first copy wins against held entries and the split resend. Under
fail closed, with next at 600 and 650 to 699 held, pass 1 of a copy of 600 to 749 scans 50
bytes with ``ST_TRO_SPLIT`` and ``ST_TRO_ANOM``, counts ``TRO_ANOMALY`` and ``TRO_HELD`` and no
fail mode, and the drain sends the held frame and then the copy, which is scanned from offset
100. Under fail open a copy of 600 to 849 over 650 to 699 and 750 to 799 is split twice and
scanned for 600 to 649, 700 to 749 and 800 to 849 between the held copies, and a copy of 600
to 849 over 650 to 699 and a run from 800 to 899 comes back after the run, which is held
again, is held behind it in the extended drain, and comes back last behind next. With four
entries taken the copy of 600 to 749 is scanned whole under either mode and counts
``TRO_HOLD_OVF`` and no fail mode. A split-wait part holds an entry at next while every
drain entry is taken and checks that a resend over it is dropped without a fail-mode count,
that once a drain entry is free the next resend is a plain hold whose END starts the drain
with the frame last, and that with four entries taken such a resend is dropped and asks for
the drain, which its next resend starts. The harness
pulses ``held_done`` 5 to 64 cycles after each good held END leaves, in order, and fails
when the cells of a split frame are freed before that pulse.

A copy part checks the copies of held bytes and the tail hold. Copies beyond next inside one
entry and inside two joined entries (one with RST) are dropped with ``TRO_RSN_HELD_COPY``,
count ``TRO_RETRANS`` and ``TRO_HELD_COPY``, start no drain and leave next where it was. With
every drain entry taken and an entry at next, copies at and over next are dropped, and once
an entry is free a copy beyond next starts the drain. A tail hold over two joined entries
scans up to them with ``ST_TRO_SPLIT`` and the stream offset of next, counts ``TRO_ANOMALY``
and ``TRO_HELD`` only, and its drain sends both entries and then the frame, which comes back
behind next. With every drain entry taken a tail hold (fail open) and a split resend (fail
closed) are dropped with ``TRO_RSN_OOO`` and count ``TRO_ANOMALY`` and ``TRO_HOLD_OVF``, and
their resends are held once an entry is free. With four entries taken a frame over a held
run, and a split resend over an entry and a run, are scanned whole under either mode, and
the entries come back behind next or are scanned from it. The part fails on the design that
forwarded copies of held bytes and scanned runs from the copy.

In the same part a fifth segment 5,250 to 5,349 over a held 5,200 to 5,299 is scanned from
5,300. Under fail closed a segment 5,250 to 5,449 is not held behind a held 5,400 to
5,499 and counts ``TRO_HOLD_OVF``, and a segment 5,450 to 5,549 is held with its entry from
5,500, which the EVICT record shows, comes back after 5,400 and is scanned from 5,500. The
part fails on the design that let later copies overtake held entries. The checker asserts
that held entries never share a byte (``a_held_apart``) and that a scan never covers a byte
of a held entry that is not owed (``a_scan_not_held``), which the same design also fails.
A segment that overflows the held entries is left out of the second, and a frame held over
entries must start its drain at its good END (``a_last_drains``).

A lost-frame part holds a 600-byte frame (11 beats) and closes the gap with an error on beat 0,
3, 4, 5 or 10 of its re-injection read, on beats 3 and 8 or 6 and 9, or on the B of one or two
of its hold-move bursts, and a 100-byte frame (3 beats) with an error on its last beat. A write
error or a read error on one of the four header beats must keep every beat of the frame off
``rij_*``. A frame whose read errors all lie on later beats must come out whole with
``rij_lost`` on its last beat, and the testbench, playing mw_prs, feeds it back with an END of
``FSTAT_LOST``. No other frame may carry ``rij_lost``. Either way ``TRO_HELD_ERR`` counts the
frame once and ``TRO_REINJ`` not at all, the drain ends with ``DRAIN_END``, the resend is
scanned in order from the lost frame's first byte, and ``TRO_HELD`` - ``TRO_REINJ`` -
``TRO_HELD_ERR`` gives the frames still held. A clean frame then takes the same held slot, and
with two held-flow indices two flows hold at once, so a lost job that kept its index would
show. Further cases lose the middle frame of three, early and late, whose third frame comes
back beyond next and is held again, and a frame with packets deferred behind it, which are
released and end the drain, once with the deferred END arriving 300 cycles after its START.
They lose the first or second frame of fail-open and fail-closed timeout drains, and five flows
in turn and four at once lose their frames while a later drain still starts. When the first
frame of a fail-open timeout drain is lost late, its START and the second frame's START must
both carry ``ST_TRO_DISC``. ``make test-tro-copy`` checks ``rij_kept`` and ``rij_epoch`` on
every frame of a kept job (the copy of a split resend, of a tail hold and of a copy split
again, and the held frames ahead of them) against the epoch of the kept pass's START. It checks
one ``held_sent`` pulse, in order, for each such frame but the kept one, no epoch change inside
a kept job, ``rij_kept`` = 0 for gap, timeout and plain-hold drains, and ``held_lost`` with the
pass-1 epoch for a lost split or tail-hold copy. A split copy lost late on beat 5 of 8 must
still carry ``ST_TRO_COPY``, raise no ``held_lost``, and leave a MAC copy of the resend
deferred behind it unmarked and scanned from the same next. These parts fail on the design that
re-injected frames read back with an error. In the random part a flow sends nothing between its
``DRAIN_END`` and the free of its mark, because the testbench model takes the drain room as
given.
