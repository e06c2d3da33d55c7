mw_flw, flow table
==================

mw_flw finds the cache slot of every TCP or UDP packet. It keeps the key of each of the 8,192
cached flows in a 4-way set chosen by the top 11 bits of the first hash, and compares the full
297-bit key of all four ways in one access. A hit leaves at once with its slot. A miss takes a
victim way and a miss handler, and the packet parks until the handler has sent the flow's FILL.
Later packets of that flow park behind it in arrival order. The flow table itself lives in DRAM
(bucket directory, contexts, matched-content sets and the overflow stash), and the handlers
read and write it through mw_mem.

The unit has eighteen modules:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Work
   * - ``mw_flw``
     - Pipeline entry, drain queue, park credit and events
   * - ``mw_flw_lookup``
     - Stages 1 and 2: set row read and write, decision, slot information, choice of the free
       handler
   * - ``mw_flw_decision``
     - Decision register between stage 2 and the handler table
   * - ``mw_flw_ways``
     - Key compare, victim choice and row update of one set
   * - ``mw_flw_out``
     - Stage 3, the record output and the FILL tokens between packets
   * - ``mw_flw_inflight``
     - Slots with STARTs between the lookup and mw_tro's decision
   * - ``mw_flw_miss``
     - Handler table: phases and the handling of read responses
   * - ``mw_flw_alloc``
     - Free handler, handlers held back for marks, bucket waits and release, FLUSH and visit
       takes
   * - ``mw_flw_sched``
     - Phase decode of the handler status and the scheduler that picks one handler a cycle
   * - ``mw_flw_read``
     - DRAM read requests, decode of directory lines and context beats, key compare
   * - ``mw_flw_visit``
     - AGE operations of the aging visits and the move-back of stash flows
   * - ``mw_flw_reloc``
     - The relocation in progress, its third bucket and the test that nobody else holds it
   * - ``mw_flw_dir``
     - Directory lines of the handlers, overflow stash, inserted lines and directory writes
   * - ``mw_flw_fill``
     - Context beats of the handlers and the FILL token
   * - ``mw_flw_write``
     - Directory sweep, write-backs, pending evictions and the write channel
   * - ``mw_flw_park``
     - Park buffer, with one list per handler and the wait list
   * - ``mw_flw_flush``
     - The FLUSH request in service and its handler's pipeline operations
   * - ``mw_flw_age``
     - Aging cursor and the visit budget of each tick

Lookup pipeline
---------------

Records from mw_hcl, replayed parked packets and slot invalidations enter one pipeline of three
stages. The entry switches between these sources only between packets, so the pipeline and
the output stay packet-serial.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Set row read (issued when the record is taken), key compare of the four ways.
   * - 2
     - Decision, set row write (LRU order, new tag), slot information read, choice of the
       free handler, park entry taken. A row written here and read by the next lookup in the
       same cycle is forwarded. An operation in stage 1 that reads the set being written
       waits one cycle there and takes the row from the forward register, and one that reads
       another set follows at once. The results for the handler table go into the decision
       register.
   * - 3
     - START or END out with slot and flow index, or the START written to the park buffer,
       or the victim's EVICT out. In the same cycle the handler table applies the decision
       register.

A START and its END pass the pipeline on consecutive cycles, so one packet is looked up
every 2 cycles. The unit test measures exactly 2.000 cycles per packet for back-to-back
hits, and 2.216 with aging visiting every bucket each tick (``line-rate-aging`` run of
``make test-flw``). Before stage 1 compared the sets, a START behind any operation that
writes a row waited a cycle, and the same run measured 2.304. The END of a packet follows the decision of its START: it is sent or parked with it.

Decision register
-----------------

The decision reads the handler table (active, generation, attached, replay and drain state of
the handlers on the four ways) and the free handler, but it no longer writes the table in the
same cycle. Every result for the handler table is registered at the end of stage 2 and applied
one cycle later. We did this because the set row, the decision and the allocation of a handler
(with its wait vector of 64 bucket compares) did not fit in one 2.5 ns cycle. The register
holds these results:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Applied one cycle after the decision
   * - Miss allocation
     - Handler, buckets A and B, fingerprint, slot, epoch, key and whether the slot is free
       already (no EVICT)
   * - Drain attach, hold, release
     - Handler and the slot of the mark
   * - FLUSH insert
     - Taken or given back, slot, and whether the slot is free already
   * - Aging result
     - Handler, cached, evicted
   * - Invalidation done
     - Handler

The set row, the slot information, the park entry and stage 3 are unchanged: they are still
written at the decision, so a new stage lies only between the decision and the handler table.
Three rules keep every decision equal to the one made with the table written at once:

#. While the register holds a miss allocation, a drain result or a FLUSH insert, stage 2
   keeps any operation other than an END (``OP_END``, ``OP_REPLAY_END``, ``OP_RETRY_END``)
   for one cycle. Every later decision therefore sees the handler table with all earlier
   results that it reads applied. A START is always followed by its END, so a miss costs
   no cycle, and back-to-back packets still take 2 cycles each. A MAC START right behind a
   drain or FLUSH insert operation waits one cycle. An aging or invalidation result does
   not hold stage 2. It only moves its own handler to the next phase (``PH_AGE_NEXT``,
   ``PH_CTX_REQ``, a relocation step, or ``PH_FAIL_DISPATCH``), and no decision reads that
   change: a visit is on no way, the invalidated way has already been cleared in the set
   row at stage 2, the decisions see a failed handler's replay state masked by its fail
   state, and a relocating miss handler counts as filling in every relocation phase. The ways that an aging visit evicts are written in the set row at its
   decision too, so a START right behind it sees them.
#. A FLUSH request or an aging visit takes a free handler only in a cycle in which stage 2
   holds no operation that can allocate (``OP_START``, ``OP_RETRY_START``, ``OP_DRAIN``) and
   the register holds no allocation, which means neither a miss allocation nor a drain
   attach. The handler that stage 2 chooses is therefore still free when the register
   applies it, and no one else takes it in between. Stage 2 chooses the lowest free handler
   of the table in its own cycle, not a registered one.
#. While the register holds a drain hold, the entry takes no replayed packet at a packet
   boundary, so no packet of the held handler enters after the mark.

A handler is not freed in a cycle in which a way of the set row at stage 2 names it, a drain
result in the register names it, or a START at stage 3 parks on it. Before the register,
only a handler that the decision chose to park on was kept at stage 2. An invalidation result
is applied only to a handler still in ``PH_FAIL``, because the entry can take a failed
handler's invalidation again while the first one's result is on its way. The entry takes
invalidations ahead of every other source at a packet boundary, so such repeats follow the
first one directly, with nothing between them, and clear the same way again.

Two conditions of stage 2 were loosened to shorten its stall path, with no change in
behavior under the protocol. A MAC START (not re-injected) waits at stage 2 when the park
buffer has no free entry, whether or not it would park. The park credit of mw_prs means this
never happens. Stage 3 waits for output room for a FLUSH find whether or not it matches.

The register is loaded from stage 2's advance every cycle, so each result is applied exactly
once, also while stage 3 waits for output room, and reset clears its valid bits. The handler
table applies it as the allocation of that cycle. A new handler's wait vector is built then,
and a handler that releases its buckets in the same cycle is left out of it. The relocation
test "a handler allocated in the same cycle" means this allocation, because a FLUSH or visit
take stands aside in a cycle in which a relocation candidate is tested, and a new handler
naming the claimed third bucket waits for the owner. A FLUSH
find that matches at stage 3 marks its way in flight for the stage 2 victim choice of the
same cycle, as a START leaving stage 3 does, so the START behind it cannot take that slot.

The following meetings across the new register were checked one by one:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Two packets of one flow or one set back to back
     - The second START is at stage 2 two cycles after the first, when the allocation has
       been applied. The set row is forwarded as before.
   * - A miss while the previous miss of its set is in the register
     - Cannot happen, because the operation behind a START is its END (rule 1).
   * - The victim's EVICT leaves in the cycle the allocation is applied
     - The ready mark of the EVICT is written after the allocation in the same cycle and
       wins, so the handler sees its slot ready.
   * - FILL, DRAIN_PASS
     - No FILL exists for a handler before its allocation. DRAIN_PASS changes the in-flight
       table, which stage 3 writes as before.
   * - FLUSH request or aging visit
     - Takes a handler only under rule 2, so it never takes the one that stage 2 chose.
   * - Drain mark or end behind a miss, drain or FLUSH insert
     - Waits one cycle by rule 1 and then sees the handler attached and in its phase.
   * - Handler freed and taken again
     - Stage 2 chooses only a handler that is free in its cycle. That handler has no
       packets and no operations, and by rule 2 nobody takes it before the register applies
       it. A handler freed in the cycle of the decision is not free to that decision.

The decision for a flow packet (parse status OK and FLOWPKT set) is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tag compare
     - Outcome
   * - Any, while the set has packets on the wait list
     - Park at the tail of the wait list.
   * - Hit, no handler on the way
     - Dispatch with ``FLW_HIT``. The way becomes most recently used.
   * - Hit, handler on the way
     - Park on that handler.
   * - Miss
     - Take a free handler, a park entry and a victim way. The way gets the key and the
       handler, and the packet parks. A valid victim leaves by an EVICT right away.
   * - Miss without a free handler, victim or pending-eviction entry
     - Park at the tail of the wait list.

A way has a handler on it while that handler is allocated, its generation equals the one
stored in the way, it is a handler that a set row can name (a miss, a drain, or a FLUSH after
its insert), and the handler's slot is this way. Freeing a handler increments its generation,
which releases every way it held without touching the set RAM. The 4-bit generation comes
round again after 16 frees, while an old way may still name the handler. The slot test
removes that case, because every handler that takes a slot writes that way's row with its
number and generation. For example, handler 3 fills flow F into way 2 of set 5 and is freed,
and after 16 more frees it serves a miss of flow G in another set with the generation that
way 2 still holds. F's next packet finds handler 3 active with a matching generation, but
handler 3 holds another slot, so the packet leaves as a hit. An aging visit or a FLUSH before
its insert is never on a way, because otherwise a visit taken by the same handler number at
a steady rate can find its own generation in the way it visits again and again, and the flow
is never aged. Packets that are not flow packets leave with ``FLW_NONE`` and slot 0.

The victim is the first free way, otherwise the least recently used way without a handler
on it and without a START in flight to mw_tro (see `In-flight table`_). Each set row ends with the number of the set's packets on the wait list (9 bits), which
the decision reads and writes with the row, so a packet joins the wait list behind any older
packet of its set. The wait list is one more list of the park buffer. While more than
``MARK_HANDLERS`` handlers are free, its head goes through the pipeline again as a START, and only after the decision does the
replay engine send its END (or drop back to idle). If the head now parks on a handler, its
entry moves to that list. If it still finds no handler or victim, it stays at the head and is
retried 15 cycles later. A new START that parks takes a free entry, and mw_prs's park credit
guarantees that one exists. The input therefore never waits for a handler, a park entry or a
victim, and re-injected frames behind a waiting miss always reach the lookup.

In-flight table
---------------

With ``DRAINS`` set, every START that leaves with a slot (a hit, a replayed packet with its
slot, a re-injected frame) is counted for its slot, and every DRAIN_PASS from mw_tro takes
one count back. A slot with a count is never a victim, so no START with that slot lies
between the lookup and mw_tro's decision when its EVICT is sent. Only a few slots are in
flight at once, so the counts sit in a 32-entry table searched by slot, not in a per-slot RAM.
The decision stage searches it for the four ways of its set and adds the START at stage 3,
which is counted as it leaves. A START waits at stage 3 while the table is full. mw_top sets
``DRAINS`` to 1 together with mw_tro's ``HOLD``, which sends the DRAIN_PASS messages.

Draining flows
--------------

A draining flow keeps a handler on its way, so its MAC packets park on that handler's list
by the ordinary rule and its way is never a victim. We call it the drain handler. DRAIN_MARK
and DRAIN_END from mw_tro wait in a 16-entry queue and enter the pipeline as one operation
each, between packets. At the decision stage a mark does one of the following:

* The way has a handler in dispatch (the flow's miss handler still replaying, or a drain
  handler releasing its list). That handler stops replaying and becomes the drain handler.
* The way holds the flow and has no handler. A free handler is attached to the way in the
  row write and becomes the drain handler. It holds no bucket. Without a free handler the
  mark stays at the head of the queue and is tried again 15 cycles later.

While a mark waits, the flow's MAC packets still reach mw_tro, which must defer them, so
``MARK_HANDLERS`` handlers (4, one for each drain entry of mw_tro) are held back for marks.
Misses, aging visits, FLUSH requests and the retries of the wait list take a handler only
while more than ``MARK_HANDLERS`` are free, and a mark may take any free handler. The count
of free handlers is registered. It is taken from the previous cycle's table less every
handler taken in that cycle (a miss allocation or drain attach applied from the register, a
FLUSH or a visit take), and an allocation still in the decision register counts as taken.
The handler of an ended drain stays taken while it releases its list,
so mw_tro's drain entries alone do not bound the handlers that marks take. mw_flw therefore
reports every mark whose handler is free again on ``drain_free_count`` (0 to 2 a cycle,
registered), and mw_tro starts a drain only while fewer than four of its marks are
outstanding. A register bit per handler records that a mark has taken it. A free is
reported when such a handler is freed, when a new mark holds a handler that is still
releasing for an older mark (the bit stays and now stands for the new mark), and a cycle
after a mark is dropped as stale. With this count a mark always finds a free handler, and
the bound checker asserts it.

An end lets the drain handler replay its list in order, and the handler is freed when the
list is empty, like a miss handler. New MAC packets of the flow keep parking behind the
list until then. A mark during the release stops it again. Re-injected frames (``ST_REINJ``)
pass the drain handler and the wait list and leave with the flow's slot. The slot of a
queued mark counts as in flight, because the DRAIN_PASS messages behind the mark take effect
at once. A mark or end for a way that no longer holds a draining or dispatching flow is
dropped, and the bound checker asserts against it.

Miss handlers
-------------

There are 64 handlers, one per missing flow. A new handler records every older allocated
handler that still holds one of its two candidate buckets and waits until each of them has
released its buckets. It then proceeds as follows:

#. Read directory lines A and B (one read if A equals B).
#. Collect the ways whose fingerprint matches, read their contexts one by one, and compare
   the full key and the valid bit. A context read waits while a write-back of that flow index
   has no B response.
#. If a directory line carries the overflow mark, search the stash fingerprints the same way.
   The search takes three cycles: the fingerprint is registered, all entries are compared
   in the next cycle, and the first match is taken in the third.
#. If nothing matched, insert the flow into the bucket with fewer valid ways (A on a tie),
   in its first free way, and write that directory line with the flow's other bucket in the
   way. With both buckets full, the flow takes a stash entry and the overflow mark is set in
   line A. With the stash full too, the handler tries to relocate a resident (below), and
   when none can move, the outcome is table full.
#. For a found flow whose context shows a non-empty matched-content set, read its
   ``ceil(count / 8)`` set lines and pass them to mw_rul's staging buffer (``stg_*``, tagged
   with the handler number). The read waits while the handler's staging entry is still held
   by an earlier FILL that mw_rul has not taken (``stage_done_*`` from mw_rul).
#. Once the victim's EVICT has left, send the FILL (tag = handler number). It carries the
   DRAM context, or for a new flow the key, valid bit, the first packet's epoch and the tick.
#. Replay the parked packets in order, then free the handler.

A handler keeps its buckets until its FILL has left and its directory write has its B
response. A table-full or DRAM-error outcome first invalidates the handler's way through the
pipeline and then replays the parked packets with ``FLW_FULL`` or ``FLW_DRAM_ERR`` and no
slot. The buckets are kept until the handler is freed, so a retry of the flow by a new handler
comes after these packets.

Replayed packets go through the pipeline again. The first packet of the handler's own flow
gets ``FLW_NEW`` (with ``ST_NEWFLOW``) or ``FLW_FILLED``, later ones ``FLW_HIT``.
``ST_EPOCH_CHG`` is set when the slot's stored epoch differs from the packet's epoch stamp.
The stored epoch and tick are written by every END with good status. mw_tro overwrites the
flag in decision order (``mw_tro.rst``, Epoch change), so the units behind it never see this
one.

Relocation
----------

Relocation frees a way in a full bucket X (A or B of the new flow) by moving one resident R
to its other bucket O. It runs when a new flow finds both buckets and the stash full, one at
a time in the unit. A handler that needs it while another handler owns it waits in
``PH_RELOC_WAIT`` and then decides again, since a stash entry may have freed meanwhile. The
owner tries the ways of line A, then of line B, in order (four ways when A equals B). Each
try reads the way back from the handler's line RAM. A way is passed over at once when it
records no other bucket, when O is A or B, or when another active handler that has not
released its buckets by the start of the cycle has O as its bucket A or B, or the miss
allocation applied from the decision register in the same cycle names O. A holder that
releases O in the cycle of the test still counts, which keeps the B responses off this path,
so in that rare cycle a way that could have moved is passed over. No FLUSH or visit takes a handler in the cycle of
this test, so it reads registers alone and is not behind the allocation logic. Otherwise O becomes the owner's third bucket, and every new handler, FLUSH and
visit that names O waits for the owner, exactly as for its buckets A and B. The owner never
waits for a third bucket, so relocation adds no waits that could form a cycle.

For a taken O the steps are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Work
   * - Line O
     - One directory read into the unit's line O register. A full line or a read error gives
       O back, and the next way is tried.
   * - Probe
     - An ``OP_AGE`` probe with R's set and flow index checks that R is not cached. A cached
       R gives O back.
   * - Context
     - R's two beats are read into the handler's context RAMs. O is given back when a
       write-back of R's flow index has no B response, when the state beat shows a held
       segment or a matched-set line, or on a read error.
   * - Copy
     - The context is written to O * 4 + the first free way of O, and the owner waits for the
       B response.
   * - Line O write
     - Line O is written with R in that way (valid, fingerprint, set, other bucket X), and the
       owner waits for the B response. O is given back and the unit is free for the next
       relocation.
   * - Insert
     - The new flow is inserted into X in R's old way, as into a free way, and the miss goes
       on to its FILL.

When the last way has been tried without a move, the outcome is table full. While the owner
holds X, no packet of R can be looked up in DRAM, because a miss of R needs X. Line O is
complete when O is given back, so a later visit of O sees R at its new index and may age it.
The order of the writes keeps R in at least one line at every moment. A DRAM write error on
the line X write leaves R in both lines, the old copy at its old flow index, and aging removes
that copy later.

A table-full outcome is therefore still possible with relocation, for example while a visit
or a waiting miss holds the other bucket of the only resident that could move. In
``make test-flw-relocate``, 1 resident is moved, and each of the 4 table-full outcomes
passes the testbench's check that every resident had a reason to stay (see Verification).
The same run on a build with ``RELOCATE`` set to 0, made by hand, fails that check at 3 of
its 8 table-full outcomes.

Park buffer
-----------

The park buffer has 256 entries, linked in one list per handler in arrival order. A parked
START takes a free entry at the decision and is linked at the tail of its handler's list, and
its END is written into the same entry when it arrives. Once the handler has sent its FILL
(or has failed and invalidated its way), the replay engine sends the list head back into the
pipeline as a START and END pair. A head is taken only after its END has arrived, because a
replayed START holds the pipeline entry until its END follows. While the next entry of the
same list is complete and the handler still replays, the engine reads it behind the current
one and replays one packet every 2 cycles. A drain mark that stops the handler also stops the
burst at the next packet, because the packets that reach mw_tro after the mark must wait in
its deferred queue. Replays take the pipeline entry ahead of upstream records, so a flow with a
fresh FILL empties its list even while its packets keep arriving.

Relation to the flow-cache protocol
-----------------------------------

The handlers, waits, bucket release, write-back wait, credits, wait list, in-flight count,
drains, sweep, stream and FLUSH rules follow ``flow_protocol.rst`` (decisions 1 to 10, 12
to 14 and 16 to 18). Three points differ in form:

* The victim is chosen at the lookup that allocates the handler, before WAIT rather than in
  DIR to RDY, because the tag written then (key and handler) is how later frames of the flow
  find their handler. The EVICT of the old flow does not depend on the new flow's buckets.
  When no slot is eligible, the protocol keeps the handler waiting and lets the lookup go on. Here the frame parks on the wait list, and the lookup goes on
  too. The order of every flow is the same either way.
* The drain table and drain lists of the protocol are drain handlers: a DRAINING flow has a
  handler that does not replay, a RELEASING flow has one that replays, and the entry is gone
  when the handler is freed. Rule 3 of the lookup (park on the drain list) is therefore rule
  2 (park on the flow's handler), and decision 9 (a handler in DSP moves its frames to the
  drain list) is the mark stopping that handler's replay.
* Table full, the stash, DRAM read errors and matched-set lines are outside the models. They
  follow the specification: a failed handler invalidates its way, sends its parked frames with
  ``FLW_FULL`` or ``FLW_DRAM_ERR`` and keeps its buckets until it is freed.

Eviction and write-back
-----------------------

An EVICT carries the slot, the flow index in the flow field, and mw_flw's slice (key, valid,
epoch, tick). It takes one of 64 pending-eviction entries, which holds the flow index until
the write-back's B response. When mw_vdt returns the whole context on ``ev_*``, mw_flw writes
the volatile beat alone, or both beats when ``ev_static_dirty`` is set, the flow was new
(its static beat was never written) or its epoch changed while cached.

DRAM formats
------------

The formats are those of ``mw_mem_if.vh`` and ``mw_ctx.vh``.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Region
     - Address
     - Content
   * - Bucket directory
     - ``dir_base`` + bucket * 64
     - four ways of valid (bit 0), fingerprint (bits 32:1), cache set (bits 43:33), at
       44 bits each, the overflow mark in bit 176, the other bucket of way w in bits
       177 + 22w upward, and in bit 265 + w a mark that way w records its other bucket
   * - Contexts
     - ``ctx_base`` + flow * 128
     - static beat first, volatile beat second
   * - Stash contexts
     - ``stash_base`` + entry * 128
     - as contexts
   * - Matched-content sets
     - ``set_base`` + flow * 256
     - four lines of 8 entries

Bucket A is hash1 mod B and bucket B is hash2 mod B, with B = 2^``buckets_log2``. The
fingerprint is hash1 XOR (hash2 rotated by 16 bits). The flow index of a table flow is
bucket * 4 + way, and a stash flow takes 4B + entry. Read tags are handler numbers. Write tags
are the handler number for a directory write and the entry number for a write-back, and the
B responses of one tag come back in issue order.

On-chip tables
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Table
     - Size
     - Entry
   * - Set RAM
     - 2,048 x 1,238
     - four ways of valid, key (297), handler (6), handler generation (4), then the LRU
       order (6 bits, one per pair of ways)
   * - Slot information
     - 4 x 2,048 x 50
     - flow index, epoch, tick, static beat changed, filled by a FLUSH
   * - Park buffer
     - 256 x 1,037, 256 x 64, 256 x 8
     - START record and slot, END fields of mw_prs (bits 63:0), next entry
   * - Handler RAMs
     - 64 x 297, 2 x 64 x 512, 128 x 269
     - key, context beats, directory lines A and B
   * - Stash
     - 256 x 88 flops
     - valid, fingerprint, cache set, bucket A and bucket B

Initialization
--------------

After reset the set RAM is cleared (2,048 cycles) and the park free list is filled. When
``flow_start`` is pulsed, with the regions and ``buckets_log2`` set, the whole directory is
written with zero lines. ``init_done`` rises, and ``up_ready`` opens and mw_prs takes its park credits, after
the last B response of that sweep. A later ``flow_start`` pulse is ignored until the next
reset.

Park credit
-----------

mw_prs holds one credit per park entry once ``init_done`` is high and spends one on every
MAC frame it admits. ``park_credit`` pulses for one cycle to return one credit, when a START
without ``ST_REINJ`` passes the decision stage without parking (a hit, or not a flow packet)
and when a parked START without ``ST_REINJ`` is replayed. A START on the wait list keeps its
credit until it leaves the park buffer for the stream. There is no handler credit and no slack, so all 64 handlers can serve
misses. The park buffer's free count is no longer an output.

Events
------

``evt`` bit i pulses for counter ``EVT_FLW_HIT`` + i.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Counter
     - Event
   * - 0
     - ``FLW_HIT``
     - a START dispatched on a hit
   * - 1
     - ``FLW_MISS``
     - a handler allocated
   * - 2
     - ``FLW_NEW``
     - a flow inserted into the directory or the stash
   * - 3
     - ``FLW_TABLE_FULL``
     - a flow found no way and no stash entry
   * - 4
     - ``FLW_EVICT``
     - an EVICT of a valid victim
   * - 5
     - ``FLW_PARK``
     - a START parked
   * - 6
     - ``FLW_DRAM_ERR``
     - a read beat or B response with an error
   * - 7
     - ``FLW_STASH``
     - a flow placed in the stash

Flush
-----

A FLUSH request from mw_tro is served as ``flow_protocol.rst`` describes (section Flush and
decision 18). ``mw_flw_flush`` holds the one request in service, from the cycle
``flush_ready`` takes it until its FLUSH record leaves on ``dn_*``. The request takes a free
handler in a cycle in which the lookup allocates none and no relocation candidate is tested,
and never in the cycle in which it was raised. Whether the flow lies in the table or in the
stash, and its stash entry, are decoded into registers in that first cycle, from the held
request and the registered table size. The handler gets bucket A and bucket B both set to
the flow index divided by four, or to the two buckets of the stash entry for a stash flow. The
handler waits for the older handlers on that bucket like a miss and then works as follows:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Work
   * - Directory line
     - One read of the bucket. Way ``flow % 4`` gives the cache set. A stash flow takes the
       set from its stash entry and skips the read.
   * - Find
     - Operation ``OP_FLUSH_FIND`` enters the pipeline between packets with the set. The slot
       information is kept in four RAMs of 2,048 x 50, one per way, so stage 2 reads the
       flow index of all four ways at once, and stage 3 compares them with the request. A
       way is compared when it is valid and has no handler that is still before its FILL.
       On a match the FLUSH record leaves from stage 3 and the handler is freed.
   * - Context
     - Otherwise the handler reads the context (``PH_CTX_REQ``, with the write-back wait)
       and the set lines, and keeps the key of the static beat.
   * - Insert
     - Operation ``OP_FLUSH_INSERT`` looks the key up in the set and takes a victim as a miss
       would, writing the key and the flush handler into the way. The handler then sends the
       FILL (tag = handler), and the FLUSH record follows it from the same register, so
       nothing enters the stream between the two. Frames of the flow that arrive after the
       insert park on the handler and leave after the FLUSH.
   * - Give back
     - An insert whose key hits a way (a newer miss of the flow has its handler there) or
       that finds no victim gives the bucket back without a FILL, and the request takes a
       new handler. That handler waits behind the handlers that hold the bucket, so the flow
       is found cached at the next find. Without this an insert could wait for a victim in a
       set whose handlers all wait for its bucket.
   * - No flow
     - A directory way that is not valid, a stash flow without a stash entry, or a DRAM
       error answers with a FLUSH record of slot 0 and ``FLW_NONE`` in ``ST_FLW_STAT``.

The FLUSH record carries the kind in ``FL_KIND`` and ``FLW_HIT`` or ``FLW_NONE`` in
``ST_FLW_STAT``. Each operation takes one pipeline slot between packets, like a drain
operation. A slot filled by a FLUSH is marked fresh in its slot information, so the first
START that hits it leaves with ``FLW_FILLED``, and that packet's END clears the mark. A way
whose handler generation has wrapped is told apart from a way before its FILL by the
handler's slot, which names another slot.

Aging
-----

``mw_flw_age`` keeps a bucket cursor and a budget of ``aging_rate`` visits, renewed at each
change of ``tick`` (a budget left from the last tick is dropped). A visit takes a free handler
in a cycle with no other allocation and no relocation test, and only when no handler holds or
waits for the cursor's bucket. That test compares the cursor with the handler table directly
rather than reading the new handler's wait vector, so the take does not wait for the bucket
mux of the allocation. A holder that releases the bucket in the same cycle counts for the
take but not for the skip, so the visit then waits one cycle and takes the bucket. A busy bucket is skipped until the next pass and counts as a visit, because a bucket
that many misses share can stay busy for hundreds of ticks and would stop the walk. Up to
eight visits run at once, because an empty bucket costs a DRAM read and the test rate of 16
buckets in 500 cycles needs about six. With eight visits of about 180 cycles each, the
engine visits at most about one bucket every 23 cycles, and a larger ``AGING_RATE`` is cut to
that, because a budget left at the end of a tick is dropped.
A visit works like this:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Work
   * - Directory line
     - One read. The valid ways become the ways to do (candidate bits 3:0).
   * - Next way
     - The line is read back from the handler's line RAM for the set of the lowest way to do.
   * - Age
     - Operation ``OP_AGE`` enters the pipeline between packets with the set and the flow
       index. Stage 2 holds it for one cycle to read the slot information of the four ways,
       which it does only once stage 3 no longer needs the RAM output, and compares the flow
       index as a FLUSH find does. A way that holds the flow, has no handler and no START in
       flight, and is idle by its tick (close timeout when its FIN or RST bit is set) is
       invalidated in the row and leaves by an EVICT whose pending-eviction entry is marked
       to drop. The way is then cleared in the line (candidate bits 7:4). A cached flow that
       is not idle is kept.
   * - State beat
     - A flow that is not cached and has no pending write-back is read from DRAM. It is
       cleared when its state beat shows no held segment and its tick is old enough (close
       timeout in state FIN or RST). A flow with a pending write-back is kept.
   * - Move-back
     - When a way was cleared, the stash is searched for a flow with the bucket as bucket A
       or B (three cycles, like the fingerprint search), one move at a time in the unit. A
       visit that finds the unit busy waits for it. An ``OP_AGE`` probe, which never
       evicts, checks that the flow is not cached, and its context is read. A flow that is
       cached or has a held segment, matched-set lines, a pending write-back or a read error
       stays in the stash, and the search goes on from the next stash entry. Otherwise the
       handler copies the context from its context RAMs to the first cleared way's flow
       index and waits for that write's B. The visit writes its line without a moved flow
       only when no entry after the last one tried names the bucket.
   * - Write
     - When a way was cleared, the line is written back without it (and with the moved
       flow), once no EVICT of aging waits for its context, and the bucket is given back at
       the B response, which also frees the moved flow's stash entry. Otherwise the handler
       is freed at once.

The slot information holds a FIN or RST bit, set by a good END of a TCP packet with either
flag and by a FILL whose context is in state FIN or RST. The tick is written by every good
END and by a FILL for a miss, and a FLUSH's FILL keeps the tick of the context. When the
context of an aged EVICT comes back from mw_vdt, ``mw_flw_write`` frees its entry without a
write, unless the context shows held segments. Then it writes the context back like any
other, and the visit, whose entry names it with its way, keeps that way in the line. A
visit therefore decides a move-back and writes its line only once none of these entries
is left. The line is written only after that, so no new flow can take the flow index while
the entry still names it.

Limits and parameters
---------------------

``SLOTS``, ``HANDLERS``, ``PARK_ENTRIES``, ``PENDING_EVICTS`` and ``STASH_ENTRIES`` have the
sizes above as defaults. ``MARK_HANDLERS`` (4) handlers are held back for drain marks when
``DRAINS`` is set. ``DRAINS`` (1) turns on the in-flight table of ``INFLIGHT_ENTRIES``
(32) slots. ``RELOCATE`` (1) turns on relocation, and 0 gives the design without it for
comparison. ``HANDLERS`` and ``PENDING_EVICTS`` must be at most 64 (6-bit tags).
A value of ``buckets_log2`` above 21 is taken as 21, so that table flows (below 2^23) and
stash flows (from 4B) fit in the 24-bit flow index. The unit registers ``buckets_log2``,
the four region bases and ``flow_start`` together at its inputs, and ``mw_flw_dir`` registers
the table size once more, so every mask and bound taken from them starts at a flop. This
relies on the interface rule that they do not change after ``FLOW_START``, and the sweep
starts one cycle later than the pulse at the port. The park buffer keeps END bits 63:0 of a parked packet, which is every END field written
before mw_flw.

Timing
------

Before the decision register, ``make synth-mw_flw`` missed 2.5 ns by 1,822 ps, from the slot
RAM's read row through the decision and the handler allocation into the handler table. With
the register, stage 2 ends at the set row write, the slot information read address, the park
entry and the decision register, and its stall no longer depends on the decision. The design
with the register missed by 1,536 ps in ``make synth-mw_flw``, on paths from the
``buckets_log2`` input through the bucket mask, the FLUSH bucket, the new handler's bucket
compares and the visit take into the relocation's claim test and the handler table.

We then took three steps off that path, none of which changes what the unit does at its
ports:

* The table size, the region bases and ``flow_start`` are registered at the unit's inputs
  (Limits and parameters), and ``mw_flw_dir`` registers the table size again, so the FLUSH
  and stash bounds start at flops.
* The claim test of a relocation reads registers alone (the handler table and the miss in
  the decision register), because FLUSH and visit takes stand aside in its cycle and a
  holder that releases in that cycle still counts. The visit
  take tests its bucket against the handler table directly, and the FLUSH request's place in
  the table is decoded a cycle ahead (Flush, Aging).
* The new handler's buckets are selected by the FLUSH request rather than its take, so the
  bucket compares of the wait vector start after two register levels of select.

At full size the unit then missed 2.5 ns by 284 ps in ``make synth-mw_flw``, on paths from a
handler's phase through the replay scheduler and the park buffer's arbiter into the read
address of the next-pointer RAM. Four more steps took index multiplexers off the long paths.
Each reorders logic within a cycle, and no replay, answer or write moves by a cycle.

* The park buffer keeps ``head_end``, a copy of the END flag of every list's head, and selects
  the head and that flag by the arbiter's one-hot grant, not by its index.
* The scheduler registers its one-hot grant (``act_grant``) beside the acting handler's index,
  and every read of the handler table for the acting handler selects by the grant. The index
  only drives the write decoders.
* The lookup chooses the set row update by the operation, so the late hit and victim decision
  only picks between the updated row, the row as read and no write. The AGE idle test is made
  for all four ways and picked by the matching way.
* The in-flight table finds port A's hit per way of the set and picks the way last, because
  for a FLUSH the way comes late from the slot information compare of stage 3.

``make synth-mw_flw`` now meets 2.5 ns by 65 ps (area 209,771 um2). The worst path runs from
the read row of the lookup's slot RAM into the park buffer's free list (71 cells).

Not built yet
-------------

* Move-back of stash flows that are cached or have set lines, relocation of residents that
  are cached or have set lines, and aging of stash flows.
* A re-injected frame whose flow is not cached is looked up like a MAC frame. The protocol
  says this never happens, and no check asserts it yet.

Verification
------------

``make test-flw`` runs the unit with 32 slots, 8 handlers, 16 park entries, 8 pending
evictions and 4 stash entries against a C++ DRAM model (random latency, reordering across
tags, read-after-write order, read errors, read credits) and a downstream model that checks
slot ownership and returns evicted contexts. Keys, hashes, fingerprints, cache sets and
candidate buckets come from the reference functions in ``dv/model/ref/mw_ref_crc.h``. Flow
placement is predicted by a small bucket-table model in the testbench, a scoreboard kept
apart from the RTL structure (the transaction-level reference model in ``dv/model`` checks
the whole block). At the end of each run the directory in DRAM is compared
with that model way by way.

Twenty-two runs on fixed seeds cover one flow, back-to-back hits at line rate with and
without aging, random traffic
with backpressure, a table that fills, read errors, a reset in mid-traffic, a reset during the
directory sweep, errors with a reset, a congested read-request channel, B responses delayed
by 2,000 cycles against 400 ns reads (the re-fetch and bucket-release cases of the protocol
document), a burst of new flows behind waiting re-fetches, and 200 flows churning through
the cache against 400 ns reads, in which the park buffer must fill (every park credit in use
at once) and misses wait on the wait list. The ``gen-wrap`` run sends one packet of flow F, which
takes handler 0, then 16 new flows of other sets one at a time, each of which takes handler 0
again, and a second packet of F while the 16th still waits for its 160-cycle read. That
packet must leave as a hit before the 16th flow's FILL. Before the slot test of a way's
handler it parked on handler 0 and left after that FILL. The testbench plays mw_prs's part of the park
credit in every run, and mw_tro's part of the decision channel: it sends one DRAIN_PASS for
every START delivered with a slot, 1 to 120 cycles after that packet's END. It fails a run
when an EVICT names a slot that has a delivered START without its DRAIN_PASS yet. With the
in-flight guard removed from the victim choice, 186 such EVICTs are reported. Two runs start
a drain at one good END with a slot in ten, with the DRAIN_MARK ahead of that END's
DRAIN_PASS, and end it 100 to 600 cycles later. They check that no draining slot is evicted
and that packets stay in order, and they fail unless some packets taken during a drain leave
only after it ends. One of them resets the unit in mid-traffic, at the first cycle after
cycle 6,000 with a drain in progress. The unit is built with ``MARK_HANDLERS`` of 1, and the
testbench keeps one drain at a time, as mw_tro does with its drain entries. A third run,
``drains-busy``, starts drains while 200 flows miss against 400 ns reads, so that every handler
a miss may take is busy. In every drain run the testbench counts marks against the frees that
mw_flw reports, as mw_tro does, and starts a drain only with no mark outstanding. The
``drains-release`` run keeps the seven handlers that misses may take busy with new flows whose
directory writes get their B response 4,000 cycles late. Flow A then drains with eight
packets on its list, and right after A's DRAIN_END, while those eight are released under 90%
output backpressure, the good ENDs of flow B would start the next drain. The run fails
unless some drain had to wait for a reported free. On the design before the count (with a
free reported at each DRAIN_END, as mw_tro's entries allowed), B's mark waited 122 cycles for
a handler and the checker ``a_mark_no_wait`` failed. No MAC packet passed the waiting mark
there, because the release kept the pipeline entry. Every drain run fails when a MAC packet taken more than 40 cycles
after its flow's DRAIN_MARK leaves before the DRAIN_END, which means the mark waited for a
handler. With ``MARK_HANDLERS`` of 0, built by hand, ``drains-busy`` and ``drains-reset`` fail
that check. It offers a START only with a credit, and at the end of a run every
credit must have come back. A START is offered from the first cycle after each reset. The
downstream model changes a static field of other units only when it sets
``ev_static_dirty``, so a lost static beat shows at the next FILL.

Three runs turn aging on, with an idle timeout of 8 ticks of 64 cycles and one to four
buckets a tick, and half of the flows without matched-set lines. The testbench follows the
directory writes in its DRAM model. A way that a write clears must belong to a flow whose
last good END or FILL is at least 7 ticks old and which is not cached, and the flow leaves
the bucket table. A way that a write fills with the fingerprint of a stash flow of that
bucket is that flow moved back, and the flow takes the new flow index, so its next FILL is
checked for the context at that index. The stash entry counts as used until the line's B
response. In every run, a free way that a write fills with the fingerprint of a table flow
that has this bucket as its other bucket is that flow relocated. It must not be cached, must
have no set lines and must record its old bucket, and it takes the new flow index.
``make test-flw-relocate`` passes 480 flows without set lines through 16 buckets in a sliding
window of 60 (4,000 packets), with an idle timeout of 40 ticks and four buckets a tick, and
fails unless some flow is relocated. It relocates 16 flows and has 16 table-full outcomes.
The ``aging`` run ages 431 flows and relocates 1, ``aging-reset``, with a
reset in mid-traffic, ages 1,010, and ``move-back``, with 64 flows in 8 buckets and 32 slots,
ages 378, moves 5 stash flows back and relocates 12 (``make test-flw``). A table-full outcome is accepted while
the stash was full at some time after the packet was taken, and only when every resident of
lines A and B had a reason to stay at some cycle after the handler's last read of those
lines: its other bucket is A or B or not recorded, that bucket was full or had a read error,
the resident was cached, had an EVICT or a context write without its B response, or its
state beat in DRAM shows a held segment or set lines, or someone else held the other bucket.
The testbench cannot see handlers, so it takes a bucket as held while a packet of another
flow that was not cached when it was taken, or was evicted since, is inside the unit, while a FLUSH of a flow of
that bucket is in service, and from the request to the response of any DRAM access to the
bucket's line or contexts under another tag, with accesses of one tag less than 300 cycles
apart counted as one hold (a visit's probes fall between its accesses). A hold then lasts
until the same tag's next read, for up to 1,000 cycles, because a visit keeps its bucket
with no DRAM access while its AGE operations run and while aged EVICTs wait for their
contexts. Without this, the ``aging`` run failed once a START no longer waited behind aging
results: a relocation passed over a resident whose other bucket a visit held in
``PH_AGE_NEXT``, waiting for an aged EVICT's context, and the testbench had taken that
bucket as free since the visit's line read. Context writes that
follow an EVICT of the same flow index are write-backs and hold nothing. These inferred
holds can be longer than the real ones, so the check can pass a try that the rule would
have let through. With relocation turned off, it fails the ``relocate`` run.

The bound checkers in ``dv/sva/mw_flw_chk.sv`` check handshakes, packet-serial output, one
context fetch per flow, no fetch while a write-back is pending, read beats only for waiting
handlers, B responses and returned contexts only when expected, park lists and the wait list
replayed in append order, an entry that leaves the wait list either freed or moved to a
handler's list, a free park entry for every new START that parks, aging visits only on
buckets that no handler holds or waits for, one move-back at a time, that every other
handler naming a relocation's third bucket waits for its owner, and, in ``mw_flw_mark_chk``,
that no more than ``MARK_HANDLERS`` marks are outstanding or held by handlers, that no free
is reported without a mark, and that a mark never waits for a handler. ``make test-flw-flush`` offers FLUSH requests as mw_tro would, one at a time, for cached
flows, flows in the table but not cached, flows whose bucket a miss owns at that moment, and
one from the first cycle after reset. It expects exactly one FLUSH record per request, between
packets, with the flow's slot as the testbench's slot model holds it (slot 0 and ``FLW_NONE``
for a flow outside the table), and fails a run in which a case was not exercised. The checker
asserts that a request is taken only after ``init_done`` and while none is in service, and
that every FLUSH record answers the request in service with its flow index. The target
passes, with 79 requests in the ``flush`` run and 29 in ``flush-slow-b``. The
``flush-slow-b`` run has 32 flows for the 32 slots, so that conflicts in the cache sets leave
some flows of the table uncached. ``make test-flw-full`` runs smoke cases at the default sizes,
including 9,000 flows that overflow the cache. Its build takes about two minutes, so it is
not part of ``UNIT_TESTS``.
