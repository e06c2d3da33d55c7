Design review
=============

The architecture plan was reviewed before design work against the requirements alone.
Concrete cases were worked through it, its budgets were recomputed, and only faults that could
be shown with a failing case were kept. A second review of the plan added DR-14 to DR-19, and
the Murphi models of the flow-cache protocol added DR-20 to DR-23. The register between the
mw_flw lookup decision and its handler table, and the flow-table hazards found by reasoning,
added DR-24 to DR-30, and the review of that change added DR-31 to DR-40. DR-41 comes from working
the mirror descriptor prefetch through the cases where a tail write, a reset or a ring wrap
meets descriptors held on chip, and DR-42 to DR-50 from a review of that design (DR-42
replaces the back-move part of DR-41). DR-51 to DR-54 come from working the timing changes
of mw_flw (registered table size, claim test from registers, FLUSH decode a cycle ahead)
through the cases where a take meets a relocation claim or a new FLUSH request. No reviewer
outside that change has worked them yet. The plan was fixed as the table says, and the fixes are
part of ``spec.rst``, ``flow_protocol.rst``, ``interface.rst`` and the unit pages. A row whose
fix column starts with "None" was not fixed, and ``known_issues.rst`` lists it.

The last column names the test or run that covers each finding. "Not yet run" means the test
is named but has not passed on the design as it stands. ``known_issues.rst`` lists each one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Parked jumbo frames hold 4,068 cells behind slow DRAM. A frame that hits enters the
       stream ahead of them but cannot get its remaining 35 cells, and nothing behind it
       reaches a verdict. The block hangs.
     - high
     - mw_prs reserves cells for the whole frame before its first beat, and the unused ones
       return at END. The last 36 cells are kept for re-injected frames.
     - ``test-pbf`` (reservations never exceeded, reserve kept), bound checker
       ``mw_pbf_chk``. ``test-top-dr1`` (130 jumbo frames behind a DRAM stalled for 30,000
       cycles, then a hit frame) passes.
   * - DR-2
     - New MAC frames overtake re-injected held frames. One swap in a line-rate flow of
       1,518-byte frames: P4 to P8 arrive during the 250-cycle re-injection round trip, are
       held, and the fifth hold fires the fail mode.
     - high
     - Draining flows. MAC packets of a draining flow park while re-injected frames pass, and
       packets already past mw_flw wait in mw_tro's deferred queue.
     - Murphi message model (``make model``), ``test-tro-hold`` (deferral behind a drain).
       ``test-top-held``, ``test-top-held-evict`` and ``test-top-ooo`` pass.
       ``test-top-swap-held`` (drains and deferred packets across a swap) passes.
   * - DR-3
     - Four-way buckets at load one half turn away 3.8% of flows, about 157,600 at 4M.
     - high
     - Two candidate buckets per flow, insert into the emptier, a 256-flow stash, volatile
       beat written back alone.
     - C++ table run (``test-dr3``): 4M flows at 2^21 buckets fill with no table-full event
       and 56 stash entries (one choice: 3.75% of flows without a way). With flows replaced
       oldest first, move-back alone leaves 11,298 table-full events in 8M replacements, and
       with one-step relocation once the stash is full there are none (``test-churn``, 11,806
       relocations). ``test-top-dr3`` fills 1,024 buckets with 2,048 flows with no table-full
       event. ``test-top-churn`` (flows aged out oldest first at load one half, stash flows
       moved back, every directory write checked) passes.
   * - DR-4
     - Aging rewrites a directory line outside the bucket lock and loses a flow inserted in
       between. It also reads a stale tick for a flow whose EVICT is in flight.
     - high
     - Aging owns the bucket through its miss handler for the whole visit. A flow with an
       EVICT in flight counts as cached.
     - Murphi message model (``msg_aging``, ``msg_wait_aging``). ``test-top-aging`` (misses
       of the visited bucket) and ``test-top-aging-timeout`` (flows aged after their hold
       timeout) pass, and so do ``test-top-aging-held`` (a frame of an evicted flow near its
       idle time, flows holding segments) and ``test-top-churn`` (every directory write
       checked).
   * - DR-5
     - A shared pool of 1,024 sets is far smaller than the 8,192-slot cache, and nearly every
       packet's first check waits for DRAM.
     - high
     - One set per cache slot on chip, filled from a staging buffer at FILL and written back
       at EVICT. With every 64-byte frame completing a rule, mw_ver then took three cycles a
       packet with one candidate in two places. The extractor released the candidate only
       after merging the packet's end entry, and the marker took the next cycle. The END
       left a cycle after its marker retired, and the next START a cycle later. Now a start
       is final once the packet's end entry is next in the hit FIFO, and the END may leave
       in its marker's cycle, so such a packet takes two cycles in both places. The other
       units' rates come from their unit tests: 2.00 cycles a hit in mw_flw (``test-flw``),
       2.00 cycles a frame in mw_pbf (``test-pbf``), 2.02 cycles a packet with one event in
       mw_rul (``test-rul``) and 2.00 cycles an alert record in mw_hif with 60-cycle write
       responses (``test-hif``). mw_anc and mw_vdt were not measured on this traffic. On one
       flow every scanned segment also waited for the marker of the one before it, even when
       neither had a candidate. A segment no longer waits for an older one that read no
       saved chain and was sealed without a candidate start. One flow with a match in every
       frame is still limited (see ``known_issues.rst``).
     - ``test-top-evict`` (the tail and a two-content set survive the trip through DRAM).
       ``test-ver``: 6-byte packets that each hold a string, over 16 flows in turn, take
       2.62, 2.73 and 2.69 cycles with seeds 1 to 3, against 3.25, 3.25 and 3.32 before, and
       6-byte packets of one flow without hits take 3.88, 3.02 and 3.90 against 6.92, 6.88
       and 7.18. ``test-top-dr5`` (8,192 cached flows, one matched content each, outside
       ``make test``): still missed, 138.5 Mpps and 996 cycles, so the limit at the top is
       elsewhere (see ``known_issues.rst``).
   * - DR-6
     - The candidate queue and the payload ring deadlock: string 'A' x 100 and a segment of
       1,000 'A' bytes fill the queue, and its head waits for bytes only new beats deliver.
     - high
     - mw_ver accepts beats into the ring and hit-vector FIFO while the queue is full and
       stops only when a beat would overwrite bytes the oldest candidate needs.
     - ``test-ver`` self-anchoring case, ``test-top-corner``.
   * - DR-7
     - Strings that share an anchor open one pending chain each, so five "/cgi-bin/..."
       strings and a request split after "/cgi-bin/" overflow the chains.
     - high
     - The strings of one index entry form a prefix tree whose children differ in their first
       folded byte, so a candidate keeps one chain.
     - ``test-ver`` prefix-tree case, ``test-top-corner`` within a segment.
       ``test-top-dr7split`` splits the request right after "/cgi-bin/" and at four other
       points, and passes with no chain overflow.
   * - DR-8
     - A handler that finishes with another flow's packets parked on it either hangs them or
       lets a new frame of that flow overtake them.
     - high
     - One miss handler per missing flow, with no hand-over. A frame whose bucket is held by
       another flow's handler gets its own handler, which waits in allocation order. The plan's
       hand-over gives back the buckets of flows still parked on it, and a later frame of such
       a flow starts a second handler (Murphi run ``cex_handover``).
     - Murphi message model (``msg_collide``, ``cex_handover``), ``test-flw`` collision runs,
       ``test-top-dr8`` (twelve flows on one bucket pair) passes.
   * - DR-9
     - A content shared by 135 rules with one header ID costs 135 checks.
     - high
     - Each (content, header ID) entry is a group with a companion dictionary and per-rule
       masks, checked as one group.
     - ``test-top-shared135``: 11 rule checks (one index read, 9 group lines, one full check)
       for an event of a content shared by 135 rules on one header rule, by the rule counters.
   * - DR-10
     - 64-byte packets that each complete a content of 16 rules need 5.95 checks a cycle
       against one.
     - medium
     - None. The line-rate target is for benign traffic. The specification states the check
       rate and its limit.
     - ``test-top-dr10`` measures 26.4 Mpps with 15.7 rule checks a frame.
   * - DR-11
     - 1 MiB cannot be built from 1R1W register files, and one single-port RAM needs 1.12
       accesses a cycle at 64 bytes.
     - high
     - Four single-port banks interleaved by cell, written as whole cells. The pattern memory
       has two copies for its two read ports.
     - ``test-pbf`` line-rate write with all read clients busy, ``test-top-linerate`` at 64 to
       73 bytes with no ingress backpressure. Mirroring on part of the traffic at line rate:
       not yet run (the top-level mirror tests send their frames in bursts).
   * - DR-12
     - 511 intervals per field cannot hold 4,096 header rules: 4,096 distinct /32 addresses
       give 8,193 intervals.
     - high
     - 16 groups of 256 rules, each with its own boundary tables of 513 intervals.
     - ``test-hcl`` with 4,096 rules of distinct prefixes and port ranges.
   * - DR-13
     - The Bloom target depends on class balance. With more than about 56% of the strings 4 to
       7 bytes long, class 4 overloads.
     - medium
     - None. The rule compiler balances classes, and the specification states the limit.
     - Model run (``test-dr13-model``): 16,384 strings of the generator's mix (33% of 4 to 7
       bytes) give 0.048 false candidates a cycle on 1 MiB of random payload.
       ``test-top-false`` measures 0.046 a cycle on the design.
   * - DR-14
     - A rule drops segment 1000-1999 for its content. The sender retransmits it, mw_tro
       trims it as old data, nothing is scanned, and the copy passes with the content.
     - high
     - mw_vdt saves the dropped segment's first new sequence number and drops every later
       segment that covers it.
     - ``test-vdt`` drop-sequence cases, ``test-top-corner`` drop-then-retransmission flow.
   * - DR-15
     - A full park buffer blocks the re-injected frames that would empty it. Four flows
       drain jumbo frames while about 1,200 small frames of those flows must park, and the
       next MAC frame waits at mw_flw's input in front of the re-injected ones.
     - high
     - mw_prs admits a MAC frame only with a park credit from mw_flw, and only while mw_pbf
       has a whole frame's cells above the re-injection reserve. Re-injected frames need
       neither: a draining flow keeps its slot, so they never park. A miss without a handler
       parks on the wait list, so the mw_flw input never waits.
     - Murphi message model (``msg_drain``, ``cex_credit`` finds the deadlock with a one-entry
       park buffer, ``msg_wait_park`` and ``msg_wait_slot`` pass with the wait list, and
       ``cex_admit`` finds the deadlock of a miss waiting at the input for a handler),
       ``test-prs`` park phase. ``test-top-held-park`` and ``test-top-held-evict`` (frames
       parked on a handler while the flow drains) pass.
   * - DR-16
     - The segment that closes a gap ends with a MAC error. The drain started at its START,
       nothing is committed, no re-injection follows, and the flow drains forever.
     - high
     - A drain starts only at the good END of the segment that closes the gap. A bad END
       starts nothing, so there is no drain to cancel.
     - Murphi message model (``msg_bad``, ``cex_goodend`` finds the stuck drain),
       ``test-tro-hold`` bad END on the gap closer, checker ``a_drain_at_good_end``.
       ``test-top-held`` (bad gap closer, then its good copy) and ``test-top-ooo`` (3% MAC
       errors on reordered traffic) pass.
   * - DR-17
     - One offset per matched content misses positional rules. A at 0 and 500, B at 506:
       keeping the first A misses "B within 10 after A", keeping the last misses "A in the
       first 20 bytes".
     - medium
     - Contents used with positional modifiers keep every occurrence. Other contents keep one
       entry.
     - ``test-rul`` positional repeats (every occurrence kept), ``test-ref`` (the case above
       and random rules against a brute-force search). Top-level ``test-top-stream`` with 30%
       positional rules: not yet passing (see ``known_issues.rst``).
   * - DR-18
     - After a reset in mid-traffic the 128 MiB directory at 4M flows is not cleared, so an
       evicted flow is found again with a held-flow entry now given to another flow.
     - high
     - mw_flw writes zero to the whole configured directory after ``FLOW_START`` and keeps
       ingress closed until the last write response.
     - Murphi message model (``msg_reset``, ``cex_sweep`` finds the stale entry), ``test-flw``
       reset-during-sweep run. ``test-top-held-reset`` (reset in mid-drain) and
       ``test-top-held-evict`` (held-flow entries through DRAM) pass. ``test-top-reset-paths``
       (resets at a hold move and at re-injection reads, then new held flows) passes.
   * - DR-19
     - A slot is chosen as victim while a packet of its flow is between mw_flw and mw_tro's
       drain decision. The deferred packet is later scanned with the new flow's context.
     - high
     - A slot is not a victim while its in-flight count (lookup to mw_tro's decision) is not
       zero or its flow is draining. mw_tro sends drain marks and in-flight decrements on one
       ordered channel. Both sides are built and on at the top.
     - Murphi message model (``msg_drain``, ``cex_inflight`` finds it), ``test-tro-hold``
       (channel order), ``test-flw`` (victim guard). ``test-top-held`` (a new flow of the set
       misses while a draining flow's segment is deferred) and ``test-top-held-evict`` (six
       misses of the set while the flow drains) pass. ``test-top-flush-race`` makes the case
       for a hold-timeout FLUSH, a miss of the set between the FLUSH and its ``DRAIN_MARK``.
   * - DR-20
     - A miss handler gives its buckets back before the B response of its directory write. A
       second flow reads the old line and takes the same way, so two flows share a flow index.
     - high
     - A handler keeps its buckets until its FILL is sent and its directory write has its B
       response.
     - Murphi message model (``cex_holdb``), ``test-flw``.
   * - DR-21
     - A FILL or EVICT enters the stream between a frame's START and END, and units that read
       their slice at START and write it at END mix two flows.
     - high
     - Tokens and released parked frames enter the stream only between frames.
     - Murphi stream model (``cex_boundary``), bound checker ``mw_flw_chk`` (packet-serial
       output).
   * - DR-22
     - A lookup in the cycle after a victim choice on the same set reads the old tags and
       chooses the same victim again.
     - high
     - Every tag access goes through the one lookup pipeline, with a bypass of the previous
       operation's tag write.
     - Murphi stream model (``cex_tagfwd``), ``test-flw`` line-rate run.
   * - DR-23
     - A unit that forwards only its last-stage slice write, or only the previous cycle's,
       gives a back-to-back packet of the same flow a stale slice.
     - high
     - Each unit forwards both its last-stage write and the write of the cycle before.
     - Murphi stream model (``cex_fwdnow``, ``cex_fwdlast``), unit tests with back-to-back
       packets of one flow (``test-tro``, ``test-anc``, ``test-rul``).
   * - DR-24
     - The handler table takes a decision one cycle late. A DRAIN_END decided in the cycle
       after the DRAIN_MARK that attached a drain handler finds the handler not yet draining,
       is dropped as stale, and the handler never releases. A START right behind a FLUSH
       insert of its flow finds the flush handler not yet attached and leaves as a hit.
     - high
     - While the decision register holds a result, stage 2 keeps any operation other than an
       END for one cycle.
     - Murphi stream model (``stream`` passes, ``cex_tablewait`` finds a frame parked on a
       freed handler), ``test-flw`` drain runs, ``test-flw-flush``.
   * - DR-25
     - A FLUSH request or an aging visit takes the free handler in the cycle in which stage 2
       chooses it for a miss. The decision register then allocates it a second time.
     - high
     - FLUSH requests and visits take a handler only while stage 2 holds no START, retried
       START or drain operation and the register holds no allocation.
     - Checkers ``a_alloc_free``, ``a_drain_alloc_free``, ``a_one_take``, ``a_take_apart`` in
       every unit run, ``test-flw-flush``, ``test-flw`` aging runs.
   * - DR-26
     - A drain hold waits in the decision register while its handler, done with an empty list,
       is freed. The register then sets a freed handler to the drain phase.
     - high
     - A handler is not freed while a way of the set row at stage 2 or a drain result in the
       register names it.
     - Found by reasoning. ``test-flw`` drain runs, no directed test.
   * - DR-27
     - A way keeps naming its handler after the handler is freed. After 16 frees the 4-bit
       generation matches again, and the flow's packets park on an unrelated miss until it
       ends, and the way is not aged meanwhile.
     - medium
     - A way has a handler on it only while the handler's slot is that way.
     - ``test-flw`` ``gen-wrap`` run (failed before the fix). With handlers held back for
       marks (DR-28) and without this fix, the ``drains`` run trips ``a_drain_known``, because a
       mark meets such a way and is dropped as stale.
   * - DR-28
     - A drain mark finds no free handler because misses hold every handler. The flow's MAC
       packets keep reaching mw_tro and are deferred without limit, and a full deferred queue
       stops mw_tro.
     - high
     - ``MARK_HANDLERS`` (4) handlers are held back for marks. A mark can still wait while
       ended drains release their lists (``known_issues.rst``).
     - ``test-flw`` ``drains-busy`` and ``drains-reset`` runs (both fail with no handler held
       back).
   * - DR-29
     - A mark that waits for a handler at the head of the drain queue blocks the DRAIN_ENDs
       behind it. With more drains at a time than handlers, every handler becomes a drain
       handler and the unit hangs.
     - high
     - Marks take the handlers held back for them, and mw_tro drains at most four flows at a
       time. The unit testbench keeps as many drains at a time as the build holds back.
     - ``test-flw`` ``drains`` run (hung with no handler held back and no limit on drains).
   * - DR-30
     - The entry takes the invalidation of a failed handler again while the first one is in
       the pipeline. With the result applied a cycle later, the repeated result can arrive
       after the handler has replayed its packets and been freed, and set a free handler's
       phase.
     - high
     - An invalidation result is applied only to a handler still in ``PH_FAIL``.
     - Found by reasoning. ``test-flw`` table-full and read-error runs, no directed test.
   * - DR-31
     - Four drains hold the four handlers kept for marks. mw_tro ends one, whose handler
       releases about 200 parked frames, and starts a new drain on that entry at once. The
       new mark finds no free handler, and its flow's frames are deferred for hundreds of
       cycles. DRAIN_ENDs queued behind the mark cannot pass it.
     - high
     - mw_flw reports each mark whose handler is free again (``drain_free_count``), and
       mw_tro starts a drain only while fewer than ``DRAINS`` marks are outstanding
       (decision 21 of ``flow_protocol.rst``). A mark then always finds a handler. Working
       the case through the RTL also showed that the release keeps the pipeline entry, so
       MAC frames can pass a waiting mark only between lists and in the 15-cycle retry
       pause, not for the whole release.
     - ``test-flw`` ``drains-release`` run (before the fix the mark waited 122 cycles and
       ``a_mark_no_wait`` failed), checkers ``a_mark_no_wait`` and ``a_marks_bound``,
       ``formal-tro_drain``.
   * - DR-32
     - A FLUSH find matches slot S at stage 3 while a miss of the same set decides at stage
       2 and takes S as its victim, before S's in-flight count is written.
     - high
     - None needed: the match at stage 3 already marks its way busy for the stage 2 victim
       choice of the same cycle. The specification now says so.
     - ``test-flw-flush``, ``test-top-flush-race``.
   * - DR-33
     - A repeated invalidation of a failed handler clears a way that another operation
       filled between the two.
     - high
     - None needed: invalidations take the entry ahead of every other source at a packet
       boundary, so repeats follow the first one with nothing between. The specification
       now says so, and a repeated result is ignored (DR-30).
     - ``test-flw`` table-full and read-error runs.
   * - DR-34
     - "Allocation" was undefined for rule 2 and the free count, so a drain attach in the
       register could let a FLUSH take the same handler, or the count could miss a take.
     - high
     - The RTL counts a miss allocation, a drain attach, a FLUSH and a visit take. The
       specification now defines the term that way.
     - Checkers ``a_alloc_free``, ``a_drain_alloc_free``, ``a_one_take``.
   * - DR-35
     - An operation with a handler result makes the MAC START behind it wait a cycle, so
       aging at its fastest rate takes more pipeline cycles than 64-byte line rate leaves.
     - medium
     - Stage 2 is held only for results that a decision reads (a miss allocation, a drain
       result, a FLUSH insert). Aging and invalidation results move only their own handler,
       which no decision reads. The earlier trial's failure in the ``aging`` run came from
       the testbench, whose inferred hold of a bucket ended while a visit still held it with
       no DRAM access. That change alone saved no cycle, because stage 1 also kept every row
       read for a cycle behind a row write, so a row read now waits only for a write of its
       own set. A START behind a drain or FLUSH insert still waits a cycle.
     - ``test-flw`` ``line-rate-aging`` run (2.216 cycles per packet, 2.304 before), aging,
       table-full and read-error runs. No top-level test measures line rate with aging on.
   * - DR-36
     - The wait-list head retries every 15 cycles while only handlers kept for marks are
       free, and the failed retries take pipeline cycles while misses load it.
     - medium
     - None needed in the RTL, which retries only while more than ``MARK_HANDLERS`` are free.
       The specification now says so.
     - ``test-flw`` ``wait-list`` and ``drains-busy`` runs.
   * - DR-37
     - A free handler index registered from the previous cycle would give a FLUSH take and
       the next miss the same handler.
     - high
     - None needed: stage 2 uses the table of its own cycle. The specification now says so.
     - Checker ``a_alloc_free``.
   * - DR-38
     - A relocation claims bucket O while a miss naming O waits in the register.
     - high
     - None needed: the claim test counts the register's allocation of that cycle, and a
       new handler naming a claimed bucket waits for the owner. The specification now says so.
     - ``test-flw-relocate``, bound checker on third-bucket waits.
   * - DR-39
     - A new handler's wait vector is built in the cycle in which an older handler releases
       the bucket, and the new handler waits on it for good.
     - high
     - None needed: a handler releasing in that cycle is left out of the vector. The
       specification now says so.
     - The cycle watchdog of every ``test-flw`` run (a handler waiting for good stops its
       flow's packets).
   * - DR-40
     - A handler is freed in the cycle after a START decided to park on it, or a register
       result is applied twice while stage 3 waits, or survives a reset.
     - high
     - None needed: a START parking at stage 3 keeps its handler, each result is loaded for
       one cycle only, and reset clears the register. The specification now says so. The
       directed case after a handler's last parked frame expects order, not a hit.
     - ``test-flw`` reset runs (the reset does not aim at a cycle with a held result).
   * - DR-41
     - Descriptors held on chip meet the ring's other events. (a) Software moves
       ``MIRROR_POST`` back behind the descriptors taken: with the drop rule
       ``MIRROR_POST == taken`` a request waits for a descriptor that is never read, and with
       one held it takes a slot software withdrew. (b) A reset with reads in flight: an R
       beat of the old read lands in the empty store as the new slot 0. (c) A read of eight
       slots near the ring end runs past it into memory that is not a descriptor. (d) A read
       issued against the store's free entries gets its beats after copies have started from
       entries that were free, and the store overflows.
     - high
     - (a) Copies are dropped while ``MIRROR_POST - taken`` is 0 or past the ring size, and
       the held descriptors are handled as DR-42 and DR-43 say. (b) An R beat with no read in
       flight is ignored, counts restart at zero with ``MIRROR_POST``, and the host port is
       reset with the block. (c) A read stops at the ring end and at 4 KiB. (d) The room
       counts beats in flight from the issue of their read.
     - (a) ``test-hif`` (``MIRROR_POST`` moved back). (b) ``test-top-mirror-reset`` (resets
       with descriptor reads outstanding, host model fails any later read that is not the next
       posted slot) and ``test-hif``. (c) host models of ``test-hif`` and the top-level tests
       check every read, with rings of 16 slots that wrap. (d) ``mw_hif_chk``
       (``a_store_count``, ``a_store_bound``).
   * - DR-42
     - A copy taken ahead of its read hangs when ``MIRROR_POST`` moves back. With the store
       empty at ``fetched`` = ``taken`` = 100, the AR for slot 100 waits on a low ``arready``,
       software posts 101, and two copies are taken (``taken`` = 102). Software moves
       ``MIRROR_POST`` back to 101. Slot 101 is never read, the reader waits for ever, and
       ``mir_done``, the copy tags and ``SWAP_PENDING`` stay held.
     - high
     - Descriptors are read up to the larger of ``MIRROR_POST`` and ``taken``, so a copy that
       was taken always has its descriptor read.
     - ``test-hif`` (two copies taken behind a low ``arready``, then ``MIRROR_POST`` moved
       back below them; both complete), ``mw_hif_chk`` (``a_ar_posted``). The same test
       hangs on the design before the fix.
   * - DR-43
     - Held descriptors are used after software withdraws and posts them again. Ring of 16,
       slots 0 to 7 read ahead and copies made from 0 and 1. Software moves ``MIRROR_POST``
       back to 4, writes slots 4 to 7 with new buffers and moves it to 8. Nothing is read
       again, and the next four copies write into the withdrawn buffers.
     - high
     - A write that moves ``MIRROR_POST`` back discards the descriptors held or in flight at
       or past the larger of the new value and ``taken``. ``fetched`` is set back, the R beats
       of discarded slots are dropped, and no read is issued until they are in, so the slots
       are read again once posted again. The store is addressed by slot index, so a discard
       only moves its write index back.
     - ``test-hif`` (four of eight held descriptors withdrawn and posted again, with
       ``arready`` high and held low: copies use the new buffers, the withdrawn buffers stay
       untouched, exactly four slots are read again; ``MIRROR_POST`` moved back behind
       ``taken`` and restored: three slots read again), ``mw_hif_chk`` (``a_ar_clean``,
       ``a_store_count``). The test fails on the design before the fix.
   * - DR-44
     - ``mw_hif.rst`` dropped a copy only when ``MIRROR_POST`` equalled ``taken``, while
       ``interface.rst`` also drops when the difference exceeds the ring size. Built from
       ``mw_hif.rst``, with ``fetched`` = 10, ``taken`` = 8 and ``MIRROR_POST`` moved back
       to 6, the third copy takes a slot that is never read and waits for ever.
     - high
     - ``mw_hif.rst`` states the interface's rule (0 or more than the ring size drops). The
       RTL already used it.
     - ``test-hif`` (copies dropped with ``MIRROR_POST`` moved back behind ``taken``),
       ``mw_hif_chk`` (``a_evt_mirror_drop``).
   * - DR-45
     - A ``MIRROR_POST`` write meets a waiting AR. ``MIRROR_POST`` = 8, the AR for slots 0 to
       7 waits on a low ``arready``, and software writes 4. The AR may not change, so it was
       not said whether slots 4 to 7 count as read or when the posted check is made.
     - medium
     - A read is judged, and ``fetched`` advanced, when its AR is first presented. The beats
       past the new limit are dropped as in DR-43. ``interface.rst`` has a row for the case in
       its table of requests that meet.
     - ``test-hif`` (withdrawn slots inside a waiting read, host model judges each AR when
       first presented), ``mw_hif_chk`` (``a_ar_posted`` at the issue).
   * - DR-46
     - A driver that posts one descriptor per completion makes every read one beat. With a
       cap of eight reads in flight, as ``mw_hif.rst`` stated, that gives one descriptor per
       50 cycles at a 400-cycle host, against one per 10.75 cycles the store is sized for.
     - medium
     - The RTL already bounds reads by the store's 64 beats, not by a count, and issues one
       every two cycles. ``mw_hif.rst`` now says so.
     - ``test-hif`` (one descriptor posted at a time on a ring of 128 behind a 400-cycle host,
       60 one-beat reads in flight at once).
   * - DR-47
     - Alert records get two of every ten W beats while 9,000-byte copies run back to back,
       because the write channel alternates by burst, and the rate promised for alerts no
       longer holds while copies are pipelined. mw_vdt stops the stream when its four-entry
       alert queue is full, so 64-byte frames that all alert can then stall ingress.
     - medium
     - None yet. The grant is still by burst. ``mw_hif.rst`` now gives the alert rate under
       mirroring (one record per ten cycles at best) and the stall it leads to.
     - Not yet run.
   * - DR-48
     - ``MIRROR_BASE`` or ``MIRROR_SIZE_LOG2`` written while descriptors are held. It was not
       said whether held descriptors are used or which size the read and wrap rules use.
     - medium
     - ``interface.rst`` allows the change only while ``MIRROR_PROD`` equals ``MIRROR_POST``
       and no copy is outstanding, and leaves any other change undefined.
     - No test (a rule on software).
   * - DR-49
     - ``HIF_MIRROR_DESC_ERR`` was described as descriptors read with an error in one place
       and as reads with an error in the other, so an eight-beat read with every beat in error
       and some of them later discarded could count 8, 1 or fewer.
     - medium
     - Both documents say what the RTL does, one per copy that starts with an errored
       descriptor. The top-level tests account for mirrored frames with this count, so it
       stays per copy, not per beat.
     - ``test-hif`` (descriptor error events equal the completions with the error flag).
   * - DR-50
     - An R beat of a read issued before a reset arrives after the reset while a new read is
       in flight, and it is taken as the new slot 0. The interface puts this on the host
       (it must not answer a read issued before a reset after it).
     - low
     - None yet. The host models of ``test-hif`` and ``test-top-mirror-reset`` drop their
       reads at a reset but do not assert that the host never answers them.
     - Not yet run.
   * - DR-51
     - A relocation owner tests a way whose other bucket is O while a FLUSH or aging visit
       names O and takes a handler in the same cycle. With the claim test taken off the
       allocation logic, it no longer sees that take, and the claim is not yet set when the
       new handler's wait vector is built, so both would own O.
     - high
     - A FLUSH or visit take stands aside in a cycle in which a relocation candidate is
       tested (decision 22 of ``flow_protocol.rst``). The test still counts the miss
       allocation from the decision register.
     - ``test-flw-relocate``, ``test-flw-flush``, ``formal-flw_bucket`` and
       ``a_third_bucket_owned``.
   * - DR-52
     - A FLUSH request for a stash flow is raised while the registered decode still shows the
       previous request, a table flow. A take in that cycle gives the handler the wrong
       bucket and no stash entry.
     - high
     - The take waits for the cycle after the request is raised (decision 23), and
       ``mw_flw_flush`` holds the request and its flow until the take.
     - ``test-flw-flush``, ``a_flush_hold`` and ``a_flush_flow_hold``, ``formal-flw_bucket``
       (the harness holds the flow as ``mw_flw_flush`` does).
   * - DR-53
     - ``FLOW_START`` follows the ``BUCKETS_LOG2`` or base write closely, and the unit's
       registered copy still holds the old value when the directory sweep starts.
     - medium
     - ``flow_start`` is registered together with the size and bases, so the sweep and every
       later use see the values of the same cycle.
     - Every ``test-flw`` run starts with the sweep, the top-level tests write the registers
       and ``FLOW_START`` through AXI4-Lite.
   * - DR-54
     - A holder gives bucket O back in the cycle in which the relocation owner tests a way
       whose other bucket is O. The test counts the holder, to keep the B response inputs
       off the claim path, so the way is passed over, and the miss can end in table full
       although the move was possible.
     - low
     - None. The case needs a release of exactly that bucket in exactly that cycle, and the
       outcome is a table-full result that the protocol already allows.
     - No test aims at the cycle.

Held segments
-------------

The held-segment rules were later worked through the cases below, where the drain entries,
the hold timeout and the fail modes meet. The table keeps them in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HS-1
     - Four drains run, and a fifth flow's fail-open segment 5,350 to 5,449 ends inside a held
       5,400 to 5,499. The entry is marked owed and no longer guards 5,450 to 5,499, so a
       copy of those bytes with other content is scanned and the held copy comes back as old
       data (first copy wins broken).
     - high
     - The END cuts the entry down to its bytes beyond next instead of marking it owed.
       Copies inside it are retransmissions, and the held frame comes back as an overlap
       scanned from next. Since HS-9 the fail-open segment stops at the entry instead, so
       the entry lies at next whole and is not cut.
     - ``test-tro-hold`` (cut entry, fails without the fix). Not yet run here:
       ``test-top-owed-overlap``.
   * - HS-2
     - A segment at next that ends inside a held entry at next (an entry whose drain found
       no free entry) is decided SCAN with 0 bytes and counted in order, which the checker's
       ``a_scan_in_payload`` rejects.
     - medium
     - Such a segment is a retransmission of held bytes (NOSCAN, ``TRO_RETRANS``).
     - ``test-tro-hold`` (cut entry and the random phase's model).
   * - HS-3
     - A drain is owed while four others run. The specification did not say in which order
       the flow's packets decided meanwhile, the owed frames and the other held frames
       leave.
     - medium
     - ``mw_tro.rst`` (Drains) gives the order: packets decided meanwhile, the packet that
       starts the drain, owed frames in sequence order, other held frames by distance, then
       deferred packets. The design already sent them so.
     - ``test-tro-hold`` (owed part). Not yet run here: ``test-top-owed-drain``.
   * - HS-4
     - A fail-open hold timeout re-injects 3,700 to 3,799 and 3,800 to 3,899. The design and
       the model counted the second copy in order, the specification counted it as a gap.
     - low
     - Every scanned frame of a fail-open timeout drain counts ``TRO_OOO`` and
       ``TRO_FAIL_OPEN``. Only the first after the skipped gap carries ``ST_TRO_DISC``, so a
       string across the two copies is still found.
     - ``test-tro-hold`` (two contiguous copies, fails without the fix). Not yet run here:
       ``test-top-timeout-two``.
   * - HS-5
     - The hold-timeout scan waits for its FLUSH. A FLUSH that mw_flw never answers stops
       the timeouts of every other flow.
     - medium
     - mw_flw serves one request at a time, so the wait is bounded instead. The checker
       asserts an answer within 8,192 moving cycles (``a_flush_wait``), and ``mw_tro.rst``
       gives the bound per FLUSH asked ahead.
     - ``a_flush_wait`` in ``test-tro-hold`` and in every top-level test.
   * - HS-6
     - All four drain entries are taken. With next at 5,100 and 5,200 to 5,299 held, an
       in-order 5,100 to 5,199 reaches the entry but its drain cannot start, so the entry
       stays at distance 0. Three more segments 5,300 to 5,599 are held, and a fifth
       segment 5,600 to 5,699 takes fail open. Next jumps to 5,700 and the four entries
       become owed, so 5,200 to 5,599 leave unscanned although nothing was missing. Any
       four other drains open this hole. The same happened before the held-segment change.
     - high
     - The flow waits for a drain entry without a queue. While a held entry lies at next, a
       segment beyond next that cannot be held is dropped under either fail mode
       (``TRO_RSN_OOO``, ``TRO_HOLD_OVF``) instead of skipping the held bytes, and its good
       END asks for the drain. The sender's resend starts the drain once an entry is free.
       Under fail open this costs the sender a resend where the design skipped before. The
       queue of waiting flows that the review proposed is not built.
     - ``test-tro-hold`` (wait part, fails without the fix) and ``test-top-hs6``, which
       resends the dropped segment until the drain has run and passes.
   * - HS-7
     - A segment at next whose new bytes run wholly over a held entry overtakes it and is
       scanned whole (next 600, 650 to 699 held, in-order 600 to 749). The held copy then
       comes back behind next and is not scanned, so the second copy's 650 to 699 are
       scanned in place of the first (first copy wins broken). The cut-entry example of
       ``mw_tro.rst`` (a copy of 5,450 to 5,549 over the cut 5,450 to 5,499) is the same case.
     - high
     - The entries starting inside the new bytes that reach the segment end, alone or
       joined end to start, form a held run, and the scan stops where it starts (600 to 699
       is scanned to 649). A segment with an entry before the run cannot be scanned in one
       range without the later copy, so it takes the fail mode. Fail closed drops it, and fail
       open scans only from the end of the last such entry with ``ST_TRO_DISC`` (600 to 749
       scans 700 to 749). ``mw_tro.rst`` (Held segments) gives the rule.
     - ``test-tro-hold`` (overtake part, fails without the fix), ``a_scan_not_held``,
       ``test-top-held-overlap`` and ``test-top-owed-overlap`` (pass). ``test-top-hs7``
       checks the split resend of HS-19 (passes).
   * - HS-8
     - Two held entries overlap. With next at 5,100, 5,400 to 5,499 is held first and 5,250
       to 5,449 later. A gap closer starts the drain, which sends by distance, so 5,250 to
       5,449 comes back first and is scanned to 5,449, and the first copy of 5,400 to 5,449
       is then passed as old bytes. A fail-open segment that ends inside two overlapping
       entries cuts both to distance 0, and the order among equal distances (lower entry
       first) then decides which copy wins.
     - high
     - Held entries never overlap. A segment beyond next that a held entry starts inside is
       not held and takes the fail mode (``TRO_HOLD_OVF``), and one that starts inside held
       entries is held with its entry from their farthest end, so its frame drains after
       them and comes back as an overlap trimmed at next. No new slice field is needed.
     - ``test-tro-hold`` (overtake part, fails without the fix), ``a_held_apart``,
       ``test-top-hs8`` (passes).
   * - HS-9
     - A segment beyond next that starts inside a held entry and ends beyond it is not
       trimmed. With every drain entry taken and a cut entry 5,450 to 5,499 at next, a fifth
       segment 5,480 to 5,599 takes fail open and is scanned from 5,480. The cut entry
       becomes owed and passes unscanned, so 5,450 to 5,479 are never scanned and 5,480 to
       5,499 come from the second copy. Held 5,200 to 5,299 and a fifth segment 5,250 to
       5,349 under fail open behave the same.
     - high
     - A fail-open segment beyond next is scanned from the farthest end of the entries it
       starts inside or holds wholly, and up to a held run that reaches its end, where next
       stops. 5,250 to 5,349 is scanned from 5,300. The same rule stops 5,350 to 5,449 at a
       held 5,400, which was scanned from the second copy before. A segment whose new bytes
       all lie in joined entries is a retransmission.
     - ``test-tro-hold`` (overtake and cut parts, fail without the fix), ``a_scan_not_held``,
       ``test-top-hs9`` (passes).
   * - HS-10
     - Every drain entry is taken and a cut entry (or one that next has reached) lies at
       next when the flow's fail-open hold timeout comes. The FLUSH takes fail open, next
       stays, and the entry's frame is scanned from next with ``ST_TRO_DISC``, although the
       stream is contiguous. The units behind drop their tail, chains and matched set, so a
       string across next is missed, and the frame counts ``TRO_OOO``, ``TRO_FAIL_OPEN`` and
       ``TRO_HOLD_TIMEOUT``.
     - high
     - Under fail open, a FLUSH whose nearest entry that is not owed lies at next starts a
       plain drain with no fail mode, no ``ST_TRO_DISC`` and no ``TRO_HOLD_TIMEOUT``, as for
       an all-owed flow. A frame still beyond next when it comes back is held again and
       waits for a timeout of its own.
     - ``test-tro-hold`` (timeout at next, fail open, fails without the fix).
   * - HS-11
     - A fail-closed hold timeout counts ``TRO_HELD_DROP`` once for every entry that is not
       owed, at the FLUSH. An entry at next (3,600 to 3,699 with next at 3,600) comes back in
       order and is scanned, and the contiguous 3,700 to 3,799 behind it too, yet both were
       counted as dropped.
     - medium
     - ``TRO_HELD_DROP`` is counted at the good END of each re-injected frame of a
       fail-closed timeout drain that is decided DROP, not at the FLUSH.
     - ``test-tro-hold`` (timeout at next, fail closed, fails without the fix).
   * - HS-12
     - Under fail open next jumps 64 KiB or more while entries are held. Judged on 16-bit
       offsets, an entry could then seem to lie ahead of next and guard bytes it no longer
       holds.
     - low
     - No change. The owed and cut marks of a fail-open END compare each entry's distance
       from the old next with the jump, which saturates at 65,536 for a segment outside the
       window. Every entry ends within 64 KiB of the old next, so such a jump marks all of
       them owed. ``mw_tro.rst`` (Drains) now says so.
     - ``test-tro-hold`` (a jump of 70,000 bytes, then a segment at the owed entry's 16-bit
       offset, which is held). It fails on a copy of the design that judges the jump on 16
       bits.
   * - HS-13
     - A flow that holds segments is aged out or evicted and gone, or its flow index is
       reused. The FLUSH comes back as ``FLW_NONE`` or finds another flow, but the held-flow
       table entry stays, its index and four DRAM slots are never returned, and the scan asks
       for it on every pass, one FLUSH round trip each. A reused flow index that holds under
       another index takes its fail mode early, with the old tick.
     - high
     - One FLUSH request is in service at a time, so mw_tro keeps the index it asked for
       and no record field is needed. When the FLUSH does not find the flow holding under
       that index and nothing wrote the table entry since the scan read it, the FLUSH
       clears the entry and returns the index, and takes no fail mode. mw_flw answers a
       DRAM read error with ``FLW_NONE`` too, so only the second ``FLW_NONE`` in a row for
       an entry clears it, which a mark in the entry records. mw_flw is unchanged. The held
       frames of a lost flow are still discarded uncounted (HS-20).
     - ``test-tro-hold`` (gone part, fails without the fix), ``a_stale_one``,
       ``test-top-hs13``. The scan stops asking for the lost flow, and the test still fails
       on the uncounted frame of HS-20.
   * - HS-14
     - A drain of the owed entries alone keeps the held-flow index for the other entries.
       The specification did not say whether the table entry and its tick stay, nor which
       index a hold during that drain takes.
     - low
     - No change. The table entry and the first-hold tick stay, so the held entries keep
       their timeout, and a hold during the drain uses the kept index and an entry freed by
       the owed job. ``mw_tro.rst`` (Drains) now says so.
     - ``test-tro-hold`` (owed part and partial drain part). The second holds a segment
       deferred behind the drain of the owed entry and times the flow out from its first
       hold. It fails on a copy of the design that clears the table entry at that drain.
   * - HS-15
     - A hold-timeout FLUSH arrives for a slot whose drain is still running, for a frame
       held again under a fresh index. The specification did not say what it does, and the
       design forwarded held bytes unscanned.
     - high
     - The design extended the running drain and skipped next to the re-held frame. Frames
       of the running job still to come lie beyond it, so under fail open they moved next
       past it and it came back unscanned (13,200, 13,400 and 13,600 draining, 13,400 held
       again). Such a FLUSH now changes nothing, and the scan asks again after the drain has
       ended. ``mw_tro.rst`` (Hold timeout) gives the rule and the example.
     - ``test-tro-hold`` (timeout during a drain, fails without the fix).
   * - HS-16
     - The 8,192-cycle FLUSH bound of ``a_flush_wait`` is not derived from mw_flw. A FLUSH
       of a flow that must be fetched from DRAM behind other fetches, or of a flow parked
       behind its own drain, may take longer on legal traffic, and several flows due at once
       add their waits.
     - medium
     - Not fixed. The bound and whether mw_flw parks a FLUSH belong in ``mw_flw.rst`` with
       their arithmetic, or the scan should time the wait out and ask again on a later pass.
     - ``a_flush_wait`` checks the assumed bound in every run that holds.
   * - HS-17
     - ``test-top-drain-rate`` re-injects at 45.0 bytes a cycle, above the spare half of 32,
       and ingress is stalled for 552 of 1,763 cycles under 64-byte frames at line rate. The
       requirements allow no ingress backpressure at line rate.
     - medium
     - Not fixed. Re-injection and hold moves should be paced to the spare beats.
     - ``test-top-drain-rate`` fails on its stall check (listed known failure).
   * - HS-18
     - The order of owed frames once next has moved 64 KiB or more past them is given only
       in ``mw_tro.rst``. ``interface.rst`` must state that this order is free, and the
       model must accept any order.
     - low
     - Not fixed. ``interface.rst`` and the model are outside mw_tro.
     - No test yet.
   * - HS-19
     - A retransmission that covers held segments with new bytes between or after them
       (a go-back-N resend coalesced into one segment) takes the fail mode under the HS-7
       rule. Under fail closed every such resend is dropped until the hold timeout releases
       the held frames, so the flow stalls for up to ``hold_timeout``. Under fail open the
       bytes before the last held segment inside are not scanned. In the 1,500-segment
       random phase of ``test-tro-hold`` the hold overflows rose from 4 to 543 and the holds
       fell from 168 to 105 with the HS-7 to HS-9 rules. That test's sender never resends a
       dropped segment, which inflates the overflows, so the figure only shows the direction.
     - medium
     - Split resend. The resend's new bytes up to the first held entry are scanned at once
       (pass 1, ``ST_TRO_SPLIT``), and the frame is held for its bytes beyond the held
       entries and comes back last in the drain, so its copy is scanned after the held copy
       (pass 2). A resend across several held runs is split again at each pass. mw_vdt
       applies the alert, block and drop-sequence results of pass 1 and gives the verdict on
       the copy. Only a resend that cannot be held (four entries taken, a hold-timeout frame)
       takes the fail mode, as an overflow. ``mw_tro.rst`` (Split resend) gives the rule.
       When the drain cannot start at pass 1 and a held run reaches past the resend, the
       copy can still be scanned over the run's first bytes (known issue).
     - ``test-tro-hold`` (overtake and split-wait parts, and the random phase). They were
       not run against the HS-7 design, whose outcomes they do not expect.
   * - HS-20
     - A cached flow that is idle by its tick is aged although its slice, which mw_flw does
       not see, holds segments. The flow leaves by an EVICT that is dropped, and its held
       frames in DRAM are never forwarded and are not counted, so ``TRO_HELD`` minus
       ``TRO_REINJ`` no longer counts the frames still held. Found by reading, not run.
     - medium
     - Fixed for aging. An aged EVICT whose context shows held segments is written back and
       the flow keeps its way (``mw_flw.rst``, Aging). A flow whose held state a DRAM error
       response loses (a failed write of its directory line or context, or two failed FLUSH
       reads in a row) still has its held frames discarded uncounted by the stale FLUSH. Not
       fixed, because the stale FLUSH would have to drain the frames as a flow of its own.
     - ``test-top-aging-held`` and ``test-top-aging-timeout`` for aging. ``test-top-hs13``
       clears a directory way by hand for the lost flow and fails on its uncounted frame.
   * - HS-21
     - The held run of HS-7 and HS-9 (three rounds of joins and two picks after the
       compares against the segment) sits in stage 2 behind the forward, so ``make
       synth-mw_tro`` misses 2.5 ns by 775 ps on paths into ``tro_cap`` and ``tro_skip``.
     - high
     - Fixed. ``mw_tro_order`` makes the sequence arithmetic and the entry-to-entry
       compares of one slice. One copy runs in stage 1 on the RAM read data, and one for
       each slice that stage 3 can write runs in stage 2, so the forward picks finished
       results (``mw_tro.rst``, Pipeline). The scan start and stop are picked from per-entry
       values with the gap already subtracted, and the segment start and end are summed in
       stage 1. ``make synth-mw_tro`` now meets 2.5 ns by 340 ps (TNS 0), on a path from
       ``u_pend.tro_pend_slice[5]`` into ``u_pipe.tro_cap[8]``.
     - ``make synth-mw_tro``. ``test-tro`` and ``test-tro-hold`` pass unchanged.

Long flows
----------

The stream-offset wrap and the keep modes of the matched set changed mw_rul's checks and set,
so the rules were written into ``spec.rst`` (Stream offsets past 4 GiB, Set capacity) before
the RTL and worked through concrete cases. The rows below are the faults that were shown.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-75
     - A pure ACK of a flow in the upper 2 GiB carries ``ST_STREAM_OFF`` = 0 and
       ``ST_SCAN_LEN`` = 0. Its START found high set and bit 31 clear and set wrapped, so
       "X offset 10" never matched again, 1 GiB before the wrap. Its good END also cleared
       high and set ``EN_RUL_STATIC`` at every such ACK.
     - high
     - Only a packet with a slot and ``ST_SCAN_LEN`` above 0 updates wrapped and high, at its
       START and at its good END.
     - ``test-rul`` (a packet that scans nothing before flow 31 crosses the wrap),
       ``test-top-wrap`` (a pure ACK at 0xFFFFFF38, then an offset match).
   * - DR-76
     - Rule "A, then B distance 5" makes A keep first. A ends at 10, the flow carries 3 GiB,
       A ends again at 0xC0000000 and B starts at 0xC0000064. The set holds only A at 10, the
       serial distance from it has bit 31 set, and the rule never matches, although it would
       with every occurrence kept.
     - medium
     - Below 4 GiB plain compares decide (DR-77), so this case matches. Past 4 GiB an
       occurrence that ends 2^30 bytes or more after a keep-first entry overwrites it (DR-80).
       The specification states the checks this can lose (``known_issues.rst``).
     - ``test-rul`` (flow 34 keeps "wxyz" below 4 GiB, flow 38 replaces it 2^30 later past
       the wrap).
   * - DR-77
     - Rule "A, then B distance 0" on a flow of 3 GiB that never wrapped, B ending at 103 and
       A at 0xA0000003. The serial distance (99 - 0xA0000003 = 0x60000060, bit 31 clear)
       matched B 2.5 GiB before A. "A, then B within 100" failed for the same pair, and
       "A distance 0" failed with A at 100 and B at 0x90000000.
     - high
     - The relative compares stay 34 bits wide. A check that is not past 4 GiB takes the
       plain sign (bit 33), and only a check past 4 GiB takes bit 31, one mux per compare on
       a registered select.
     - ``test-rul`` (flows 35 and 36).
   * - DR-78
     - Flow with high set, packet at 0xFFFFFF80 scanning 0x200 bytes. A 100-byte content ends
       past the wrap (E = 0x23) and is inserted, then a 4-byte content ends at 0xFFFFFFD3. Its
       event was not past 4 GiB by its own end offset, so "wide depth 200, then narrow" matched
       through the wrapped 0x23.
     - high
     - Every event and check of a packet whose scan range crosses 2^32 is past 4 GiB
       (``ST_STREAM_OFF + ST_SCAN_LEN`` above 2^32, registered at the START). A packet that
       ends exactly at 2^32 does not cross. The per-entry bit of DR-79 was not added.
     - ``test-rul`` (flow 37, and flow 36 ending exactly at 2^32).
   * - DR-79
     - Past 4 GiB "X offset 4" never matches again, although every occurrence inserted after
       the wrap has a true offset of at least 2^32 and passes it. Padding a flow with 4 GiB
       hides it from offset and content-0 distance rules.
     - medium
     - Not fixed. One bit per set entry (8 x 47 bits fit a line) would decide these tests
       exactly, but it changes the set line format, the staging buffer and the write-back, and
       the loss needs a flow past 4 GiB. Listed in ``known_issues.rst``.
     - none (stated limit)
   * - DR-80
     - R1 "A depth 100, then B" and R2 "A, then C distance 5" make A keep first. A ends at 50
       and again at 0x60000000, which overwrote the entry, so B at 0x60001000 missed R1 in a
       flow of 1.5 GiB.
     - medium
     - With DR-77 the overwrite is needed only where serial compares are used, so a keep-first
       entry is overwritten only by an event past 4 GiB.
     - ``test-rul`` (flows 34 and 38).
   * - DR-81
     - A ``RUL_CONTENT`` entry written in the earlier format (bit 22 positional, bit 23 clear)
       read keep mode 0 (none) for a non-positional content, so "A, B" never matched.
     - low
     - Keep modes are encoded 0 first, 1 every, 2 last, 3 none, so an earlier table keeps its
       meaning. The compiler writes this encoding.
     - ``test-rul`` (the bench writes positional contents as mode 1 and others as mode 0,
       and the long-flow phase checks the compiled fields).
   * - DR-82
     - P = 0x7FFFFFFF, E = 0 past the wrap, within 100. The occurrences are less than 2^31
       apart, yet P + w - E = 0x80000063 has bit 31 set, so the stated reach was too wide by up
       to L + x or w.
     - low
     - The specification states the condition on the tested difference, [-2^31, 2^31), and
       that pairs less than 2^31 - 2^17 bytes apart always meet it.
     - text only
   * - DR-83
     - Stale text: the mw_rul context row gave 209 bits without the stream bits, the unit
       document said set entries are only appended, and DR-76 named a keep-mode cross-check
       not in this tree. Unclear text: whether an event that does not append can overflow,
       what ``EN_RUL_STATIC`` compares the stream bits with, and that keep modes are taken
       over every header.
     - low
     - Text corrected. Only an append that finds 32 entries is an overflow. ``EN_RUL_STATIC``
       compares with the bits the slot held before the START, which the RTL now does, so a
       wrap found only at the START is written back.
     - ``test-rul`` (EVICT stream bits of flows 31 to 33).
