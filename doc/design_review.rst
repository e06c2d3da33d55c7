Design review
=============

The architecture plan was reviewed before design work against the requirements alone.
Concrete cases were worked through it, its budgets were recomputed, and only faults that could
be shown with a failing case were kept. A second review of the plan added DR-14 to DR-19, and
the Murphi models of the flow-cache protocol added DR-20 to DR-23. DR-24 comes from working
the mirror descriptor prefetch through the cases where a tail write, a reset or a ring wrap
meets descriptors held on chip. DR-25 to DR-33 come from a review of that design, and DR-25
replaces the back-move part of DR-24. The plan was fixed as the table says, and the fixes are
part of ``spec.rst``. A row whose fix column starts with "None" was not fixed, and
``known_issues.rst`` lists it.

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
       at EVICT.
     - ``test-top-evict`` (the tail and a two-content set survive the trip through DRAM).
       ``test-top-dr5`` (8,192 cached flows, one matched content each, outside ``make test``):
       every check is right, but line rate and the 256-cycle latency are missed (see
       ``known_issues.rst``).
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
     - ``test-ver`` prefix-tree case, ``test-top-corner`` within a segment. Split request: not
       yet run (pending chains not built).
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
       the held descriptors are handled as DR-25 and DR-26 say. (b) An R beat with no read in
       flight is ignored, counts restart at zero with ``MIRROR_POST``, and the host port is
       reset with the block. (c) A read stops at the ring end and at 4 KiB. (d) The room
       counts beats in flight from the issue of their read.
     - (a) ``test-hif`` (``MIRROR_POST`` moved back). (b) ``test-top-mirror-reset`` (resets
       with descriptor reads outstanding, host model fails any later read that is not the next
       posted slot) and ``test-hif``. (c) host models of ``test-hif`` and the top-level tests
       check every read, with rings of 16 slots that wrap. (d) ``mw_hif_chk``
       (``a_store_count``, ``a_store_bound``).
   * - DR-25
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
   * - DR-26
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
   * - DR-27
     - ``mw_hif.rst`` dropped a copy only when ``MIRROR_POST`` equalled ``taken``, while
       ``interface.rst`` also drops when the difference exceeds the ring size. Built from
       ``mw_hif.rst``, with ``fetched`` = 10, ``taken`` = 8 and ``MIRROR_POST`` moved back
       to 6, the third copy takes a slot that is never read and waits for ever.
     - high
     - ``mw_hif.rst`` states the interface's rule (0 or more than the ring size drops). The
       RTL already used it.
     - ``test-hif`` (copies dropped with ``MIRROR_POST`` moved back behind ``taken``),
       ``mw_hif_chk`` (``a_evt_mirror_drop``).
   * - DR-28
     - A ``MIRROR_POST`` write meets a waiting AR. ``MIRROR_POST`` = 8, the AR for slots 0 to
       7 waits on a low ``arready``, and software writes 4. The AR may not change, so it was
       not said whether slots 4 to 7 count as read or when the posted check is made.
     - medium
     - A read is judged, and ``fetched`` advanced, when its AR is first presented. The beats
       past the new limit are dropped as in DR-26. ``interface.rst`` has a row for the case in
       its table of requests that meet.
     - ``test-hif`` (withdrawn slots inside a waiting read, host model judges each AR when
       first presented), ``mw_hif_chk`` (``a_ar_posted`` at the issue).
   * - DR-29
     - A driver that posts one descriptor per completion makes every read one beat. With a
       cap of eight reads in flight, as ``mw_hif.rst`` stated, that gives one descriptor per
       50 cycles at a 400-cycle host, against one per 10.75 cycles the store is sized for.
     - medium
     - The RTL already bounds reads by the store's 64 beats, not by a count, and issues one
       every two cycles. ``mw_hif.rst`` now says so.
     - ``test-hif`` (one descriptor posted at a time on a ring of 128 behind a 400-cycle host,
       60 one-beat reads in flight at once).
   * - DR-30
     - Alert records get two of every ten W beats while 9,000-byte copies run back to back,
       because the write channel alternates by burst, and the rate promised for alerts no
       longer holds while copies are pipelined. mw_vdt stops the stream when its four-entry
       alert queue is full, so 64-byte frames that all alert can then stall ingress.
     - medium
     - None yet. The grant is still by burst. ``mw_hif.rst`` now gives the alert rate under
       mirroring (one record per ten cycles at best) and the stall it leads to.
     - Not yet run.
   * - DR-31
     - ``MIRROR_BASE`` or ``MIRROR_SIZE_LOG2`` written while descriptors are held. It was not
       said whether held descriptors are used or which size the read and wrap rules use.
     - medium
     - ``interface.rst`` allows the change only while ``MIRROR_PROD`` equals ``MIRROR_POST``
       and no copy is outstanding, and leaves any other change undefined.
     - No test (a rule on software).
   * - DR-32
     - ``HIF_MIRROR_DESC_ERR`` was described as descriptors read with an error in one place
       and as reads with an error in the other, so an eight-beat read with every beat in error
       and some of them later discarded could count 8, 1 or fewer.
     - medium
     - Both documents say what the RTL does, one per copy that starts with an errored
       descriptor. The top-level tests account for mirrored frames with this count, so it
       stays per copy, not per beat.
     - ``test-hif`` (descriptor error events equal the completions with the error flag).
   * - DR-33
     - An R beat of a read issued before a reset arrives after the reset while a new read is
       in flight, and it is taken as the new slot 0. The interface puts this on the host
       (it must not answer a read issued before a reset after it).
     - low
     - None yet. The host models of ``test-hif`` and ``test-top-mirror-reset`` drop their
       reads at a reset but do not assert that the host never answers them.
     - Not yet run.
