Flow-cache protocol
===================

mw_flw keeps every flow's 128-byte context in a DRAM table of 4-way buckets and
caches up to 8,192 contexts on chip. A frame whose flow is cached leaves mw_flw
at once with its slot number. A frame whose flow is not cached waits in the park
buffer while a miss handler reads the two candidate directory lines and the
context, evicts a victim slot and sends a FILL. mw_tro can ask mw_flw to hold back
a flow's frames while held segments are re-injected (a drain), and an aging
engine removes idle flows. This document gives the rules by which these parts
share buckets, slots, park entries and DRAM lines, and the order in which FILL
and EVICT records enter the stream. The mw_flw and mw_tro designs, their
checkers and the tests are written from it.

Two Murphi models in ``formal/murphi`` check these rules. ``make model`` runs
them. The last sections list what they check, their sizes and results, and the
failing cases that they found, each written as a directed test.

Ownership
---------

Every shared resource has exactly one owner at a time.

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Resource
     - Owner
     - Taken
     - Given back
   * - Candidate buckets of a missing flow (one bucket when both hashes agree)
     - The flow's miss handler
     - When the handler leaves WAIT
     - When the handler has sent its FILL and, if it wrote the directory line,
       has received that write's B response
   * - A bucket visited by aging
     - The aging visit, which uses a miss handler
     - At the start of the visit, only if no handler holds or waits for the
       bucket
     - At the B response of the visit's directory write, or at the end of a
       visit that changed nothing
   * - A cache slot (a way of a set)
     - Its tag: FREE, PEND for the incoming flow, or VALID for a flow
     - PEND when the slot is chosen as a victim, VALID when the FILL is sent
     - When it is chosen as a victim again, or by aging
   * - A flow index being written back
     - The write-back table (64 entries)
     - When the EVICT is sent
     - At the B response of the write-back
   * - The bucket of a flow to be flushed (both buckets of a stash flow)
     - The FLUSH request's handler
     - When the handler leaves WAIT
     - When the FLUSH record has been sent, or when the request is served again
       (see `Flush`_)
   * - A park entry, through its park credit
     - A MAC frame
     - When mw_prs admits the frame into its mux
     - See `Credits`_

Miss handlers
-------------

A handler serves exactly one flow. Two handlers never serve the same flow, and
every parked frame of a flow sits on one list, so a frame can never overtake an
older frame of its own flow inside mw_flw. A frame whose bucket is taken by a
handler of another flow does not park on that handler. It gets a handler of its
own, which waits in WAIT until the older handlers on its buckets have let go of
them.

When a handler is allocated it records, in a 64-bit wait vector, every valid
handler that holds or waits for one of its buckets. When handler j gives its
buckets back, bit j is cleared in every wait vector. A handler leaves WAIT when
its vector is zero. Bits only point at older handlers, so there is no cycle of
waits, and the buckets are granted in allocation order. An aging visit starts
only when no handler holds or waits for its bucket, so it never waits itself. A
miss that arrives during the visit waits for it like for any other handler, and
no frame ever parks on a visit.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - State
     - Meaning
     - Leaves when, and to
   * - WAIT
     - Queued behind older handlers
     - Wait vector zero: issues the directory reads (one or two), to DIR
   * - DIR
     - Directory reads in flight
     - Both lines returned: to CTXW if a way holds the key, else to INS
   * - INS
     - New flow, emptier candidate bucket chosen (the first on a tie), first
       free way
     - Directory write issued: to RDY with an initial context
   * - CTXW
     - Context read wanted
     - The flow index is not in the write-back table: issues the context read,
       to CTX
   * - CTX
     - Context read in flight
     - Data returned: to RDY
   * - RDY
     - Context ready
     - A victim slot is reserved and the stream is between frames: sends FILL,
       tag VALID, to DSP
   * - DSP
     - Sends its parked frames in order, one per cycle
     - List empty and no directory write in flight: free

The victim is chosen once, in any of DIR to RDY, as soon as an eligible slot
exists. A handler in DSP sends a parked frame to the drain list instead of the
stream when its flow has meanwhile become draining (see `Drains`_).

A message that a handler's state does not expect is an error, and the bound
checker asserts against it: a directory line for a handler not in DIR, context
data for a handler not in CTX, a write response for a handler with no write in
flight, a write-back response for an index not in the write-back table, and a
DRAIN mark for a flow already draining.

Lookup
------

mw_flw applies the first rule that matches to a MAC frame of flow F:

1. The wait list holds a frame of F's cache set. The frame parks at the tail of
   the wait list.
2. A handler for F exists (any state). The frame parks at the tail of its list.
3. F is in the drain table (DRAINING or RELEASING). The frame parks at the tail
   of F's drain list.
4. A tag is VALID for F. The frame leaves with that slot, and the slot's
   in-flight count is incremented.
5. Otherwise a handler is allocated for F in WAIT, and the frame is the first on
   its list. When no handler is free, the frame parks on the wait list instead.
   mw_flw picks the victim at this lookup, so it also parks the frame on the wait
   list when no slot is eligible or the write-back table is full.

The frame at the head of the wait list is looked up again with rules 2 to 5. It
stays at the head if rule 5 still finds no handler, and otherwise it leaves the
wait list. Rule 1 keeps every frame of F behind F's older frames on the wait list,
and it is applied per cache set so that the lookup can read it from the set's tag
line. For example, flow F misses while every handler is busy, and its frame F1
parks on the wait list. F2 follows and parks behind F1 by rule 1. When a handler
frees, F1 gets it, and F2, looked up after F1, parks on F's new handler by rule 2.

A re-injected frame of F leaves with F's slot. F must be DRAINING and VALID in
the tags, otherwise the lookup asserts. Re-injected frames never park and never
take a handler, because a draining flow cannot lose its slot.

Victims
-------

A slot may become a victim when its tag is FREE, or when it is VALID for a flow
G and all of the following hold:

* no handler exists for G, so all of G's parked frames have left,
* G is not in the drain table,
* the slot's in-flight count is zero, so no START or FLUSH record with this slot
  lies between mw_flw and the decision of mw_tro for it.

A PEND slot is never a victim, and a VALID slot is taken only while the
write-back table has a free entry. Among the eligible slots the least
recently used is taken (the model takes any of them). When none is eligible the
handler keeps its state and tries again. Choosing a VALID slot sends its EVICT, puts G's flow
index into the write-back table and sets the tag to PEND for the new flow.

The in-flight count is kept per slot. The lookup increments it and a message
from mw_tro decrements it when mw_tro has decided what to do with the START
(pass, hold, trim or defer). Every START that leaves mw_flw with a slot is
counted, re-injected ones included, and mw_tro sends exactly one DRAIN_PASS for
each, at its decision on the frame's END, after the DRAIN_MARK when that END
starts a drain. A deferred frame sends it when it is deferred, and none when it
is decided again after the drain. mw_tro sends a DRAIN mark and the decrements on one
channel, in the order of its decisions, so that a deferred frame's slot is
protected without a gap, first by the count and then by the drain.

A FLUSH record with a slot (lookup status ``FLW_HIT``) is counted the same way,
because a hold timeout can start a drain at it. The FLUSH that finds the flow
cached is counted when it leaves the lookup, like a START. The FLUSH sent after a
flush handler's FILL is counted before it is offered to mw_tro, while the
handler still holds the way. mw_tro sends one DRAIN_PASS for each at its decision
on the record, after the DRAIN_MARK when the FLUSH starts a drain, and also when
the FLUSH changes nothing. Without the count, a miss in the same set could take
the slot between the FLUSH and the DRAIN_MARK, and the mark would be dropped as
stale while the frames it announces are already being re-injected. The FLUSH
record of slot 0 with ``FLW_NONE`` is neither counted nor answered.

Hold timeouts
-------------

mw_tro scans its held-flow table in the background and asks mw_flw for a FLUSH of a flow
whose first held segment has waited longer than ``HOLD_TIMEOUT`` (``flush_valid``,
``flush_flow``, ``flush_kind`` = ``FLUSH_HOLD_TIMEOUT``). One request is outstanding at a
time. mw_flw must answer every request with one FLUSH record of that kind that carries the
flow index in its flow field and the flow's slot, bringing the flow into the cache first if
it is not cached. The record enters the stream between frames like any token. mw_tro takes
the fail mode at the record and only then asks again. Either fail mode starts a drain, and
under fail closed the re-injected frames are dropped instead of held again. A FLUSH that finds
the flow holding nothing (its gap closed meanwhile), or finds every drain entry taken, changes
nothing, and in the second case the scan asks for the flow again later. A FLUSH of a draining
flow may start a drain while the flow already drains, which extends it and sends no second
mark.

Write-back and re-fetch
-----------------------

mw_vdt hands the evicted context back to mw_flw, which writes it to the flow
index. Eviction does not change the directory. A context read of an index in the
write-back table waits for the B response (state CTXW), because AXI gives no
order between a write and a later read. Aging skips such an index. The directory
line written by an insert is protected in the same way: the handler keeps its
buckets until that write's B response, so a later miss on the bucket cannot read
the old line.

Drains
------

A drain starts when mw_tro commits a segment with a good END and the next held
segment of the flow becomes contiguous. mw_tro then marks the flow DRAINING in
mw_flw and queues every held frame of the flow for re-injection in sequence
order. A re-injected frame that is still beyond next is held again while the
drain runs, and a MAC frame of the flow that reaches mw_tro is deferred. A
segment that closes a gap while the flow already drains (a deferred one, after
the re-injected frames) extends the drain and sends no second mark. A segment with a bad END changes nothing: there is no mark, no
re-injection, and the held segments stay held until the sender's retransmission
closes the gap.

While the flow drains, its MAC frames park on the flow's drain list in mw_flw
(rule 3). MAC frames of the flow that left mw_flw before the mark reach mw_tro
and are deferred there in arrival order, with their cells left in mw_pbf.
Re-injected frames pass and must arrive at mw_tro in sequence order.

After the last re-injected frame has been committed, mw_tro takes the deferred
frames in order as ordinary segments (each may pass, be held, be trimmed or
close a further gap). If one of them starts a new drain, the remaining deferred
frames stay deferred behind the new re-injection. Otherwise mw_tro sends
DRAIN_END. mw_flw then sets the entry to RELEASING and sends the drain list in
order, and new MAC frames of the flow keep parking at its tail. The entry is
removed when the list is empty. A DRAIN mark for a RELEASING flow sets it back to
DRAINING and stops the release.

Every deferred frame left mw_flw before the mark took effect, so the deferred
queue needs one entry per frame that fits between the mw_flw lookup and the
mw_tro decision, plus the frames of the mark's latency. The mark must be
visible at the mw_flw lookup before the first re-injected frame of the drain
reaches it. The re-injection round trip of about 250 cycles makes this hold,
and the checker asserts it.

A mark must therefore never wait in mw_flw. It needs a miss handler, which becomes
the flow's drain handler, and mw_flw holds back ``MARK_HANDLERS`` (4) handlers
for marks: misses, aging visits, FLUSH requests and retries of the wait list take
a handler only while more than ``MARK_HANDLERS`` are free. A drain handler is
still taken after its DRAIN_END, while it releases its list, which can last
hundreds of cycles. So mw_tro counts a mark as outstanding from the cycle in which
it starts the drain until mw_flw reports the mark's handler free on
``drain_free_count``, and it starts a drain only while fewer than ``DRAINS`` (4)
marks are outstanding. ``DRAINS`` must not exceed ``MARK_HANDLERS``. A drain that
cannot start for this reason is owed, as when every drain entry is taken.

mw_flw reports one free for each mark, at most two in a cycle:

* when the handler that the mark attached or held is freed,
* when a later mark holds the same handler during its release, because the
  handler then counts for the later mark,
* one cycle after the mark's decision, when the mark was dropped as stale.

Every handler that a mark has taken and that is not yet freed then counts for one
outstanding mark, so when a mark reaches the lookup at most ``DRAINS`` - 1 of
them are taken, and at least one of the handlers held back is free. For example,
four drains hold the four handlers held back, and mw_tro ends one whose handler
must release 200 parked frames. mw_tro's drain entry is free at once, but its
count stays at four until the handler is freed about 400 cycles later. The next
gap-closing END in that time owes its drain, and no mark waits. The bound checker
asserts that a mark never waits for a handler and that no more than
``MARK_HANDLERS`` marks are outstanding.

Credits
-------

mw_prs admits a MAC frame into its mux only with a park credit. Re-injected frames
need no credit and never park. mw_prs starts with one credit per park entry (256)
when ``init_done`` rises and takes one for each MAC frame it admits. mw_flw returns
one credit, at most one a cycle, in each of these cases:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Lookup result of a MAC frame
     - Credit returned
   * - Leaves with a slot, or is not a flow packet (rule 4)
     - At the lookup
   * - Parks on the wait list, a handler or a drain list (rules 1, 2, 3 and 5)
     - When the frame leaves the park buffer for the stream

There is no handler credit and no constant slack. A frame between the mux and the
lookup holds exactly one credit, and a credit is returned at the latest when the
entry it stands for is free again. A MAC frame at the mw_flw input therefore always
finds a park entry, and it never waits there for a handler, a victim or a
write-back entry either: when it misses and one of these is missing it parks on the
wait list (rule 5 of `Lookup`_). The mw_flw input thus never waits on a resource,
so re-injected frames queued behind MAC frames always reach the lookup, and every
one of the 64 handlers can serve misses.

The wait list is one list in the park buffer, shared by all flows. Its head is
looked up again while a handler is free. A frame that leaves the wait list keeps
its park entry, moving to its handler's list or drain list, or it leaves for the
stream and returns its credit then.

An aging visit takes no credit. It uses a handler only when one is free and
lookups on the wait list do not want it.

Aging
-----

A visit owns its bucket for its whole duration and starts only when no handler
holds or waits for the bucket. It reads the directory line and looks at each
valid way in turn. It skips a flow that has a tag (PEND or VALID, unless it
evicts it as below), a handler, or an entry in the write-back table. A cached
flow that is idle by its on-chip tick and whose slot is eligible as a victim
leaves by an EVICT without write-back, and its way is cleared. For a flow that
is not cached the visit reads the state beat and clears the way if the flow is
idle and holds no segments. A changed line is written back, and the bucket is
given back at that write's B response.

In mw_flw the EVICT of an aged flow still takes a write-back entry, because
mw_vdt returns every evicted context. A context that shows held segments is
written back, and the visit keeps the flow's way, because only mw_tro's slice
knows of them. Any other entry is dropped when the context comes back, and
the visit writes its line only when no such entry is left, so a new flow never
takes the flow index while an entry still names it. Visits
start only on a bucket that no handler holds or waits for (decision 11), and
several run at once on different buckets.

A visit that has freed a way moves one stash flow that has the bucket as a
candidate back into it. The flow must not be cached, must have no pending
write-back, and its state beat must show no held segment and an empty matched
set. The visit copies the context to the new flow index, waits for that write's
B response, then writes its line with the flow in the freed way, and frees the
stash entry at the line's B response. Every miss and every FLUSH of a stash
flow owns both of its buckets, so none of them runs while the flow moves, and
one move runs at a time, so two visits of the flow's two buckets never move it
twice. The held-segment and matched-set conditions keep mw_tro's held-flow table
and mw_rul's set lines, which both name the flow by its index, from pointing at
the old index.

Flush
-----

mw_tro asks for a FLUSH of a flow when the oldest held segment of the flow has
waited for the hold timeout. The request carries only the flow index and the
kind (``FLUSH_HOLD_TIMEOUT``), and mw_tro sends the next request only after the
answer. mw_flw answers every accepted request with exactly one FLUSH record in
the stream, with the requested flow index, the flow's slot and the kind. The
units behind mw_flw then find the flow's state in that slot, as for a frame.

A FLUSH is served by a miss handler, so it follows the ownership rules of every
other bucket operation. The handler owns one bucket, the flow index divided by
four, and waits in WAIT for the older handlers on that bucket like a miss. A
miss of the same flow always has this bucket among its candidates, so the FLUSH
and the miss are served one after the other in allocation order, and a flow
never has two handlers. The steps are:

1. The handler reads the directory line of the bucket. The way is the flow index
   modulo four, and its field gives the flow's cache set.
2. One operation in the lookup pipeline reads the set's tags and the flow index
   of each of its four slots, and compares the requested index against every
   way that is VALID. A PEND way never matches, because its slot information
   still names the victim's flow.
3. If a way matches, the FLUSH record leaves with that slot, and the handler
   gives its bucket back. No DRAM write is made.
4. Otherwise the flow is not cached. The handler reads the context at the flow
   index (waiting while the index is in the write-back table, decision 4) and
   takes the key from its static beat. A second pipeline operation compares the
   key against the set and takes a victim as a miss would, writing the key and
   the handler into the way. The handler sends the FILL, then the FLUSH record,
   and is freed like a miss handler in DSP. Frames of the flow that arrive after
   the victim operation park on the handler (rule 2) and leave after the FLUSH.

FILL, EVICT and FLUSH records enter the stream only between frames (decision
13), and each pipeline operation of a FLUSH takes one pipeline slot, like a
drain operation. For example, flow 0x1236 has a held segment that times out.
Its bucket is 0x48D and its way 2, whose field names cache set 0x3A. If slot
0xEA (set 0x3A, way 2) is VALID for flow 0x1236, the record is FLUSH(slot 0xEA,
flow 0x1236) and mw_flw sends it at the next frame boundary.

Three cases end differently:

* The second operation of step 4 finds the flow's key in a way with a handler.
  A frame of the flow missed after the FLUSH handler was allocated, and its
  handler waits for the FLUSH handler's bucket. The FLUSH handler then gives its
  bucket back without a FILL, and the request is served again from step 1 by a
  new handler, which waits for the other one. By then the other handler has sent
  its FILL, so the flow is found cached.
* The second operation of step 4 finds no eligible victim. The handlers whose
  ways fill the set may be waiting for the FLUSH handler's bucket, so waiting
  for a victim could deadlock. The FLUSH handler gives its bucket back in the
  same way, and the request is served again from step 1. The unit test found
  this deadlock with eight handlers in a set of four ways.
* The way named by the flow index is not valid, so the flow is not in the table
  and holds nothing. mw_flw still answers, because mw_tro waits for the record,
  with a FLUSH record of slot 0 whose lookup status field (the field of a START)
  holds ``FLW_NONE``. mw_tro and the units behind it ignore such a record, as
  they ignore a START with ``FLW_NONE``. This happens only to a request that was
  offered across a reset or the directory sweep, because mw_tro holds segments
  only of flows in the table and aging skips a flow with held segments.

A stash flow (an index of 4B or more) has no bucket of its own. Each stash entry
therefore keeps the flow's cache set and both of its buckets next to the
fingerprint. The handler owns buckets A and B, as every miss of the flow does,
reads the set from the entry instead of a directory line, and goes on from step
2. It must own both, because an aging visit of either bucket can move the flow
back into a way (see `Aging`_), which changes its flow index.

Reset
-----

A reset clears the tags, handlers, drain table, write-back table and park
buffer, but not DRAM. The directory then still lists flows whose newer contexts
and held segments were lost with the cache, and a later miss would find such a
flow and resume it from a stale context. After reset, once software has set the
table base and size and enabled the block, mw_flw writes an empty line to every
configured bucket. s_axis stays not ready, and aging stays off, until the B
response of the last of these writes has returned. At 4M flows the table has 2M
buckets, so the sweep writes 128 MiB, which takes about 7.5 ms at 17.9 GB/s.

The stream
----------

FILL, EVICT and the parked frames leave mw_flw only between frames. Nothing
enters the stream between a frame's START and its END, and a parked frame is
sent as its START followed by its END.

Every access to the tags goes through the one lookup pipeline, one operation a
cycle: frame lookups, victim choices and FILLs. The tag RAM read returns the line
as it was before the write of the same cycle, so an operation takes the tag
written by the operation one ahead of it from a bypass register. A handler has
at most one operation in the pipeline.

Each unit behind mw_flw reads its slice RAM for a START or an EVICT at its stage
0, has the data at stage 1, and writes at stage 2 (a good END writes the frame's
updated slice, a FILL writes the slice it carries, an EVICT invalidates). A
record at stage 1 takes its slot's slice from the first of:

1. the write at stage 2 in the same cycle,
2. the unit's write of the previous cycle,
3. the RAM output.

Both bypasses are needed. A unit whose write stage lies k stages after its read
stage needs a bypass from each of the k writes that can be in flight.

Decisions
---------

The following rules were not in the plan, or were in it in a different form, and
are specified here.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - No.
     - Rule
   * - 1
     - One handler per missing flow. A frame whose bucket is taken by another
       flow's handler gets its own handler in WAIT. No handler is ever handed
       from one flow to another.
   * - 2
     - Handlers wait for older handlers on shared buckets through a wait vector
       set at allocation. Buckets are granted in allocation order.
   * - 3
     - A handler keeps its buckets until it has sent its FILL and received the
       B response of its directory write.
   * - 4
     - A context read waits while its flow index is in the write-back table.
   * - 5
     - A slot is a victim only if its flow has no handler, is not in the drain
       table and has no START between the lookup and the mw_tro decision.
   * - 6
     - mw_tro sends DRAIN marks and in-flight decrements on one ordered channel.
   * - 7
     - A drain starts at the good END of the segment that closes the gap. A bad
       END starts nothing.
   * - 8
     - A drain ends after the last re-injected frame and the deferred frames
       have been processed. The drain list is then released in order while new
       frames of the flow keep parking behind it.
   * - 9
     - A handler in DSP moves its parked frames to the drain list when its flow
       has become draining.
   * - 10
     - mw_prs admits a MAC frame only with a park credit. Re-injected frames need
       none and never park. A MAC frame that misses without a handler, victim or
       write-back entry parks on the wait list, so the mw_flw input never waits.
   * - 11
     - An aging visit starts only on a free bucket and is never parked on.
   * - 12
     - After reset, mw_flw clears the whole configured directory before s_axis
       becomes ready.
   * - 13
     - FILL, EVICT and parked frames enter the stream only between frames.
   * - 14
     - All tag accesses share the lookup pipeline, with a bypass of the previous
       operation's tag write.
   * - 15
     - A unit forwards both the write at its last stage and its write of the
       previous cycle to a record that reads the same slot.
   * - 16
     - A MAC frame that finds no handler parks on one shared wait list, and a MAC
       frame whose cache set has a frame on the wait list parks behind it. The
       head is looked up again while a handler is free.
   * - 17
     - mw_tro sends the in-flight decrement (DRAIN_PASS) of a frame at its
       decision on the frame's END, after the DRAIN_MARK when that END starts a
       drain. A decrement at the START decision leaves the slot unguarded while the
       END travels from mw_flw to mw_tro: a miss in the same set can take the slot,
       its EVICT follows the END, and the DRAIN_MARK then names a slot that holds
       another flow. For example, flow A in slot S sends the segment that closes
       its gap. mw_tro passes the START and decrements S to zero, a frame of C
       misses in S's set and picks S, and EVICT(S) leaves behind A's END. The mark
       sent at A's END then reaches mw_flw while S is PEND for C. The message
       model does not find this, because there a frame is one record.
   * - 18
     - A FLUSH request is served by a handler that owns the flow's bucket (both
       buckets of a stash flow). A cached flow is found by comparing the flow index
       against the slot information of the set named by its directory way. An
       uncached flow is brought in like a miss, and exactly one FLUSH record
       answers each request. A handler whose insert hits a way or finds no
       victim gives its bucket back, and the request starts again.
   * - 19
     - An aging visit that frees a way moves back one stash flow of that bucket
       that is not cached and holds no segment, set line or pending write-back.
       The context is copied before the line is written, one move runs at a
       time, and the stash entry is freed at the line's B response.
   * - 20
     - The lookup decision writes the tags at once but reaches the handler table one
       cycle later, through a register. While that register holds a result that a
       decision reads (a miss allocation, a drain attach, hold or release, or a FLUSH
       insert), the next lookup operation other than a frame's END waits a cycle. Aging
       and invalidation results change only the phase of their own handler, and no
       decision reads that change: a visit and an invalidated handler are on no way, and
       a relocating miss handler stays filling through its probes. They hold nothing
       back. A FLUSH or an aging
       visit takes a free handler only while the lookup holds nothing that can take one
       and the register holds no allocation. While a drain hold is in the register, no
       parked frame of that handler enters the pipeline. With these rules every
       decision sees the handlers as if they had been written at the decision.
   * - 21
     - mw_tro starts a drain only while fewer than ``DRAINS`` of its marks are
       outstanding, and mw_flw reports each mark's handler free on
       ``drain_free_count``. A mark then always finds a handler held back for it.
   * - 22
     - A relocation owner tests its candidate way against the handler table and the
       miss allocation in the decision register, and in that cycle no FLUSH or aging
       visit takes a handler. The test then reads registers only, and every handler
       allocated in its cycle is still counted. A holder that gives its buckets back in
       that cycle also still counts, and the candidate is passed over. A new handler that
       names the claimed bucket waits for the owner, as before.
   * - 23
     - A FLUSH request takes a handler no earlier than the cycle after it was raised,
       because whether its flow lies in the table or the stash, and which stash entry
       it names, is decoded into registers. The request and its flow stay unchanged
       until the take. The stash entry itself is read in the take cycle, so a move-back
       or stash insert of the cycle before is seen.

Models
------

``flw_msg.m`` models the messages. Flows, frames, handlers, the park buffer, the
drain table, the write-back table, DRAM and mw_tro's ordering state are all
there, and the units behind mw_tro are one commit point that applies records in
stream order. DRAM completes requests in any order, a write taking effect with
its B response and a read taking its data with its response. Three flows share
two buckets: flow 0 hashes to bucket 0 twice, flow 1 to bucket 1 twice and flow
2 to both, so flows 0 and 1 can miss in parallel and flow 2 collides with both.
Each bucket has two ways, and the cache is one set of two slots. There are two
handlers, three park entries, two held segments per flow, one frame between the
mux and the lookup, two records between mw_flw and mw_tro, two re-injected
frames, two deferred frames per flow and four DRAM requests in flight. Flow 0
sends its segments in the orders that each run names, and flows 1 and 2 send
theirs in order.

The model checks, in every reachable state or step:

* ownership: one active handler per bucket, one handler per flow, one tag per
  flow, one context fetch per flow index, a flow cached at most once,
* data: every frame is applied to a slot holding its own flow with the newest
  context, every FILL and every context or state read carries the newest
  context, and the directory agrees with the set of flows in the table,
* order: MAC frames of a flow reach mw_tro in arrival order, re-injected frames
  reach it in sequence order, segments are committed in sequence order, and no
  segment is held twice or past the limit,
* progress: from every reachable state all frames can still leave and every
  queue empty (a liveness property), and no reachable state is stuck.

The constant ``ADMIT`` of ``flw_msg.m`` selects the MAC admission rule. Value 0
is the earlier rule with a handler credit per frame, value 1 admits by park
credit and lets a miss that finds no free handler wait at the lookup, and value
2 is the rule of `Credits`_, in which that miss parks on the wait list. The model
has one cache set, so every MAC frame parks behind a frame on the wait list
(rule 1). The head of the wait list is looked up again only while a handler is
free, as `Credits`_ states. The model still picks the victim in DIR to RDY, so
the wait list is entered only for want of a handler, never for want of a victim
or a write-back entry.

``flw_stream.m`` models mw_flw's lookup pipeline and the units behind it cycle
by cycle. Ingress sends frames as a START and an END (good or bad) on any
cycles the rules allow. The tag RAM, the per-flow handlers with their park lists,
victim choice, FILL, the sending of parked frames and the units' slice RAMs with
their bypasses are modelled, and the unit is the generic one of `The stream`_.
Three flows share one set of two slots. Each record carries the slice value it
must see, and the unit checks it at stage 1 and at its FILL write.

The stream model also has the decision register of decision 20. Every handler
state that an operation at the lookup writes (taken by a miss, victim chosen,
filled, freed after its last parked frame) goes into one register and reaches the
handler table at the end of the next cycle, so the operation behind reads the old
state. While the register holds a write, an operation other than an END waits one
cycle, and the waiting operations keep the tag writes of the cycles they wait. A
handler counts as having an operation in the pipeline until the table has taken
its write, as the RTL keeps a handler's AGE or FLUSH operation outstanding until its
result is applied. The model asserts that no handler is freed while it still has
parked frames.

Writing this part of the model made us decide three things. First, only an END
may pass the register, because an END reads no handler state and always follows
its START, so a miss costs no cycle at line rate. Second, the RTL frees handlers
outside the lookup, so the model's free through the register stands for the RTL's
rule that a handler named by the set row at stage 2 is not freed in that cycle.
Third, a victim or FILL operation of a handler is not issued again while its
write waits, which the RTL gets from the phase that the result moves on.

Both models are run by ``make model`` in ten configurations, each changing a
few constants of the model file. The table gives the results of one run on an
8-core host that was shared with other jobs. The whole target took about seven
minutes, most of it compiling the generated C. The four runs with the wait list (``msg_wait_*``)
and ``cex_admit`` were made later on the same host under a heavier load. With both orders of
flow 0, msg_wait_drain passed 852,948 states in 125 s on a lightly loaded host and ran past the
five-minute limit on a loaded one, so ``make model`` checks order 1, 2, 0 there and order
1, 0, 2 in msg_wait_park. On that loaded host msg_drain, msg_aging and stream took
229 s, 235 s and 250 s, close to the limit.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 10 16

   * - Run
     - Size
     - States
     - Time
     - Result
   * - msg_drain
     - Flow 0 sends segments 1, 0, 2 or 1, 2, 0. Flows 1 and 2 send one each
     - 448,922
     - 36 s
     - No error
   * - msg_bad
     - Flow 0 sends 1, 0, 2 with one frame of any flow bad, flow 2 sends one
     - 105,609
     - 6 s
     - No error
   * - msg_aging
     - Flow 0 sends two segments, flows 1 and 2 one, one aging visit
     - 524,647
     - 36 s
     - No error
   * - msg_reset
     - As msg_aging without aging, one reset at any point
     - 211,933
     - 14 s
     - No error
   * - msg_collide
     - Flow 0 sends one segment, flow 1 two and flow 2 one, in order
     - 75,173
     - 9 s
     - No error
   * - stream
     - Flow 0 sends two frames, flows 1 and 2 one, one unit, with the decision
       register
     - 834,823
     - 134 s
     - No error
   * - msg_wait_drain
     - As msg_drain with order 1, 2, 0 only, admission by the wait list
     - 382,013
     - 58 s
     - No error
   * - msg_wait_park
     - As msg_wait_drain, order 1, 0, 2 only, one park entry
     - 116,173
     - 22 s
     - No error
   * - msg_wait_slot
     - As msg_wait_park with three park entries, one slot, one handler, and
       two segments of flow 2
     - 83,005
     - 22 s
     - No error
   * - msg_wait_aging
     - As msg_aging, admission by the wait list, one handler
     - 118,175
     - 17 s
     - No error

``make counterexamples`` switches each rule off in turn, in the configuration
named, and checks that the model then fails with the expected error. Each of
these runs found its error in under 30 s.

.. list-table::
   :header-rows: 1
   :widths: 16 30 14 28 12

   * - Run
     - Rule switched off
     - Base
     - Error found
     - States
   * - cex_admit
     - 10, a miss without a handler waits at the lookup instead of the wait
       list (one slot, one handler)
     - msg_drain
     - Not every run can finish
     - 11,328
   * - cex_credit
     - 10, MAC credits (park buffer of one entry)
     - msg_drain
     - Not every run can finish
     - 155,666
   * - cex_goodend
     - 7, drain marked at the START of the gap closer
     - msg_bad
     - Deadlock
     - 8,838
   * - cex_inflight
     - 5, in-flight count (three records between mw_flw and mw_tro)
     - msg_drain
     - Draining flow is not cached
     - 14,793
   * - cex_wbwait
     - 4, context read waits for the write-back's B
     - msg_collide
     - Context read before it was written
     - 7,758
   * - cex_holdb
     - 3, buckets kept until the directory B
     - msg_collide
     - Two flows share a flow index
     - 228
   * - cex_handover
     - 1, one handler per flow (plan's hand-over instead)
     - msg_collide
     - Two handlers for one flow
     - 60,512
   * - cex_aging
     - 11, aging owns its bucket
     - msg_aging
     - Directory holds a flow that the table does not
     - 3,102
   * - cex_sweep
     - 12, directory sweep after reset
     - msg_reset
     - Directory holds a flow that the table does not
     - 1,174
   * - cex_boundary
     - 13, tokens only between frames
     - stream
     - Record reads a stale slice
     - 704,421
   * - cex_tagfwd
     - 14, tag bypass
     - stream
     - Record reads an empty slice
     - 93,542
   * - cex_fwdnow
     - 15, bypass of the stage 2 write
     - stream
     - Record reads a stale slice
     - 234,305
   * - cex_fwdlast
     - 15, bypass of the previous cycle's write
     - stream
     - Record reads a stale slice
     - 145,058
   * - cex_tablewait
     - 20, the wait behind the decision register
     - stream
     - Handler freed with parked frames
     - 68,281

What the models leave out
-------------------------

* The table-full event, the overflow stash, DRAM error responses, epoch changes
  and the matched-content sets that travel with a context.
* Move-back of stash flows (decision 19), which was added after the model runs.
  Its ownership argument is in `Aging`_.
* Hold overflow, hold timeouts, FLUSH (decision 18) and the fail modes. The rules for
  the timeout's FLUSH are in `Hold timeouts`_ and `Flush`_ and were written after the
  model runs. A fail-open re-injection of a flow that is not cached is not covered.
* Retransmissions other than the resend of a bad frame.
* mw_mem's own hold of a read behind a write to the same line. The models rely
  on mw_flw's rules alone.
* LRU. Any eligible slot may be chosen, which covers LRU.
* The size of the write-back table. The model keeps one entry per flow index.
* More than one set, and cell reservations in mw_pbf.
* mw_tro's marks and decrements take effect in mw_flw at once, so the one
  ordered channel of `Victims`_ is a rule argued from the model, not checked by
  it.
* In the message model a frame is one record, so the timing inside a frame is
  not there. The stream model covers it, but without drains and deferral.
* The decision register of the stream model carries the handler writes of frame
  lookups, victim choices, FILLs and the last parked frame. The drain, FLUSH, aging
  and invalidation results that the RTL also registers are not in that model. The
  rule for FLUSH and visit takes and the rule for replays after a drain hold
  (decision 20) are argued in ``units/mw_flw.rst`` and checked by the bound checker,
  not by the model.
* Handlers held back for marks and the mark count of decision 21. The message
  model applies a mark at once, which the count makes true of the RTL, and the
  bound checker asserts it.
* Relocation and the take order of decisions 22 and 23. Both change only which of
  two takes goes first, and the bound checker asserts the rules they rely on (a visit
  only on a free bucket, the FLUSH flow held while it waits, one owner per third
  bucket).
* The stream run uses one unit. A run with two units passed 4.7 million states
  without an error but did not finish in five minutes.
* The deadlock in which every handler waits for a victim in a set whose ways all
  drain is reached with one slot and one handler (``cex_admit``), and the wait
  list removes it (``msg_wait_slot``). A victim chosen at the lookup, as mw_flw
  does, and a full write-back table are not modelled as reasons to enter the
  wait list. With one cache set, rule 1 of `Lookup`_ is checked only in the form
  "any frame on the wait list".

Failing cases
-------------

Each case below was found by a model with one rule of this document switched
off. Each is written as a directed test for the top-level testbench. Flows A, B
and C are chosen so that they land in the same cache set, with A and B in one
bucket pair where the case needs it. Every test ends with the checks of the
testbench (every frame leaves once or is counted as dropped, every flow is
scanned in sequence order, no watchdog expiry).

Miss without a handler in front of a drain (rule 10)
   Stimulus: one cache set reduced to one slot and one handler (at full size,
   four ways and 64 handlers of one set). Flow A is cached in the slot and sends
   segment 1, then segment 0, which starts A's drain. Flow B misses and takes the
   only handler, which finds no victim while A drains. A frame of a third flow C
   then misses. If C's frame waits at the mw_flw input for a handler, A's
   re-injected segment 1 queues behind it, A's drain never ends and the slot is
   never free (the model's ``cex_admit``). Expected: C's frame parks on the wait
   list, segment 1 passes, A's drain ends, B takes the slot, and then C.

Park buffer full in front of a drain (rule 10)
   Stimulus: park buffer reduced to one entry (the model needs no more to
   find it). Flow A sends segment 1, then
   segment 0, then segment 2, each a good frame. Right after segment 2 a frame
   of a new flow B arrives. Without credits, segment 2 parks on A's drain list
   and fills the buffer, B's frame waits at the mw_flw input for a park entry,
   and A's re-injected segment 1 cannot pass it. Expected: B's frame waits in
   front of the mux for a credit, segment 1 is re-injected and scanned, A's
   segments are scanned in order 0, 1, 2, and B's frame leaves.

Bad END on the gap-closing segment (rule 7)
   Stimulus: flow A sends segment 1 (good), segment 0 with a MAC error, then
   segment 0 again (good) and segment 2. With the drain marked at the START of
   the bad segment, no re-injection ever comes and A's later frames park for
   good. Expected: the bad frame is dropped and counted, no drain starts, the
   good segment 0 closes the gap, segments 0, 1, 2 are scanned in order and
   nothing stays parked.

Victim with a frame before the mw_tro decision (rule 5)
   Stimulus: flow A is cached in slot S. A sends segment 1, which is held, then
   segment 0 followed at once by segment 2. While segment 0 is between mw_flw
   and mw_tro, a frame of a new flow C misses in the same set and S is the only
   slot without a handler or a drain. Without the in-flight count, C takes S:
   EVICT(S) follows segment 0, segment 0 then starts a drain of a flow that is
   leaving the cache, and the re-injected segment 1 finds A not cached (the
   model stops here). Segment 2, deferred meanwhile, still carries slot S, which
   by then holds C. Expected: S is not chosen before segments 0 and 2 have
   passed the mw_tro decision and A's drain has ended, segment 1 is re-injected
   and passes, and segments 0, 1, 2 are scanned in order with A's context.

Re-fetch before the write-back's B (rule 4)
   Stimulus: DRAM model delays B responses by 2,000 cycles and returns reads
   in 400 ns. Flows A and B are cached in a two-way set, a frame of C evicts A,
   and a frame of A follows at once. Without the wait, A's context is read
   before the write-back lands and the frame sees A's older state. Expected:
   A's context read is issued after the B of A's write-back, and A's scan
   continues from its newest state (tail bytes and sequence number).

Bucket given back before the directory B (rule 3)
   Stimulus: DRAM model delays B responses. New flow A inserts into bucket X.
   Right after A's FILL, a new flow C whose candidates are X and Y misses.
   Without the rule, C reads the old line of X and takes the same way, so A
   and C share one flow index, and C's directory write, landing after A's,
   drops A's entry while A is still in the table. Expected: C's directory read is
   issued after the B response of A's insert, A and C take different ways, and
   both flows keep their state through an eviction and a re-fetch.

Hand-over of a handler to another flow (rule 1)
   Stimulus: flow C hashes to buckets X and Y, flow A to X only and flow B to
   Y only. C misses, then a frame of A and a frame of B arrive and meet C's
   buckets. After C's FILL a second frame of B arrives. With the hand-over of
   the plan, C's handler passes to A and gives back Y, B's second frame finds Y
   free and starts a handler of its own, and B ends up with two handlers while
   its first frame still waits behind A. The second handler can finish first
   and send B's second frame ahead of the first. Expected: one handler per
   flow, and B's frames reach mw_tro in arrival order.

Aging visit that does not own its bucket
   Stimulus: aging enabled with a short idle timeout. The aging engine reads
   bucket X while new flow A inserts into X. The visit evicts A as idle and
   later writes back its own copy of the line, while a new frame of A finds A
   in the directory. Expected: A's miss waits until the visit has written its
   line and received the B response, A is then inserted as a new flow, and the
   directory and the cached flows agree after the sweep.

Directory kept over a reset (rule 12)
   Stimulus: flows A and B are established and evicted (so both are in the
   DRAM directory with contexts), then rst_n is asserted for 10 cycles in
   mid-traffic and the block is re-enabled. A sends its next segment. Without
   the sweep, A's miss finds A's old entry and resumes from the context written
   before reset. Expected: s_axis is not ready until the sweep's last B
   response, A's frame is treated as the first frame of a new flow, and a frame
   offered in the first cycle after s_axis becomes ready is accepted.

EVICT between a START and its END (rule 13)
   Stimulus: flow A's frame is cached in slot S and is a 9,000-byte frame. While
   it arrives, a miss of flow C picks slot S. Without the rule, EVICT(S) and
   C's FILL(S) enter the stream between A's START and END, A's END writes A's
   updated slice into slot S, and C's next frame reads it. Expected: EVICT(S)
   and FILL(S) follow A's END, A's write-back carries A's final state and C's
   frame sees C's context.

Tag write of the operation ahead (rule 14)
   Stimulus: flow A cached in slot S. A victim operation for C picks S, and a
   frame of A is looked up in the next cycle. Without the tag bypass, A's frame
   sees the old VALID tag and leaves with slot S after EVICT(S). Expected: A's
   frame misses and parks, and it is scanned with A's context after the
   re-fetch.

Back-to-back records of one slot (rule 15)
   Stimulus: flow A cached, with a 64-byte frame followed at once by another
   64-byte frame of A (START one cycle after the previous END), and the same
   with an EVICT of A's slot one cycle after A's END. Without the bypass of the
   last-stage write, or of the previous cycle's write, the second record reads
   the slice from before the first frame. Expected: each frame and the
   write-back see the state left by the frame before it, in each unit.

Frame right behind its handler's last parked frame (rule 20)
   Stimulus: flow A misses and one frame parks on its handler. After the FILL the
   handler replays that frame, and the next MAC frame of A arrives so that its
   START reaches the lookup in the cycle after the replayed END. Without the wait
   behind the decision register, the new frame reads the handler as still
   replaying and parks on it, and the handler is then freed with the frame on its
   list, which never leaves. Expected: every frame of A leaves once and in order,
   the new one either as a hit or replayed by A's handler, since the RTL keeps a
   handler that the set row at stage 2 names.
