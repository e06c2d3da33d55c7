Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. ``dv/known_failures.txt``
names each failing test target together with the check that fails, as the test prints it
(``FAIL check: <text>``). Such a target runs in ``make test`` and is reported as a known
failure only while every finding of its run is one of its listed checks. Any other finding, a
crash, a time-out or a build error fails ``make test``. ``test-top-missrate`` and
``test-top-dr5`` are listed the same way, although they run only by hand.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Reason
   * - ``test-top-missrate``
     - The miss target is missed (Targets below). Outside ``make test``.
   * - ``test-top-defer-long``
     - The run of design review DR-31. In each of its three trials the design holds a frame
       that the model scans at once (frames 253, 806 and 1,359 from stream offset 300, and in
       the third trial 1,360 from 400), and the design then scans the flow's next frame from
       400 while the model's next byte is 300. The run passed on the design before the drain
       mark count of DR-31 was merged with the mw_flw timing changes, the long-flow changes of
       mw_rul and the mw_ver changes of DR-5, and it fails the same way with and without the
       held-segment rules of HS-6 to HS-9. A drain that the mark count keeps owed, which the
       model does not know, is the likely cause by reasoning. No probe has confirmed it, so a
       design fault is not ruled out.
   * - ``test-top-oneflow``
     - One TCP flow of 64-byte frames at line rate. Without a match it reaches 148.8 Mpps with
       no ``s_axis_tready`` stall (74.5 Mpps before the mw_ver changes of design review DR-5).
       With an alerting match in each frame it gives 28.0 Mpps and 39,158 stall cycles, and
       with a string open across every boundary 26.4 Mpps (reported only), because a segment
       with a candidate waits for the chain write-back of the older segment of its flow
       ("Small segments of one flow" below).
   * - ``test-top-dr5``
     - 8,192 cached flows, each 64-byte frame completing a two-content alert rule. Every
       verdict and alert is right, but ``s_axis_tready`` is low for 10,521 cycles (138.5 Mpps
       against 148.8) and the verdict latency reaches 996 cycles against 256
       (``make test-top-dr5 COVERAGE=0``). Before the mw_ver changes of design review DR-5 the
       run gave 138.4 Mpps, 10,649 stall cycles and 990 cycles, so those changes did not move
       it. ``ANC_STALL`` still counts 9,220 (9,279 before), so mw_ver still holds off mw_anc,
       and ``PBF_RSV_WAIT`` 16,347. Which of mw_ver's input conditions is low (ring room,
       record room, the 14 packets in flight or the hit FIFO), and whether mw_rul or a unit
       behind it holds mw_ver's output, has not been found. ``PBF_RSV_WAIT`` also counts the cycles in
       which the next frame's reservation waits for the first beat of the frame reserved
       before it, so it does not show a stall by itself. Outside ``make test``.
   * - ``test-top-drain-rate``
     - Ingress is back-pressured while a drain re-injects under 64-byte frames at line rate
       (Targets missed below). Every frame agrees with the model.
   * - ``test-top-owed-drain``
     - The scenario was written for the rule that gave a segment over a held segment with new
       bytes after it the fail mode. Its gap closers then passed the held segment and left it
       owed. Under the split resend they are scanned up to the held segment and held, so no
       entry is owed that way. The run agrees with the model in every frame, verdict, counter
       and alert, but two counts written for the old scenario fail: flow A's later gap closer
       starts 0 drains (1 expected) and ``TRO_HOLD_TIMEOUT`` counts 3 (2 expected). The test
       must make its owed entries another way (a fail-open gap or a split that cannot be
       held) before those counts mean anything again.
   * - ``test-top-hs13``
     - Design review HS-20. The test clears the directory way of a flow that holds a segment,
       as a failed DRAM write of that line would. The lost flow no longer keeps its held-flow
       entry (the scan asked for it twice in 40 ticks), but its held frame
       is discarded without leaving m_axis and no drop counter counts it (``TRO_HELD`` 2,
       ``TRO_REINJ`` 1 at the end). The phase before it, a FLUSH whose DRAM reads fail, passes.

Features not built or off at the top level
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and current behaviour
   * - FLUSH of a stash flow
     - Built (the stash entry keeps the cache set and bucket A). ``test-flw-flush`` picks only
       flows with a directory way. ``test-top-flush-stash`` sends four, for cached and uncached
       stash flows in each fail mode, and passes.
   * - Case coverage of ``test-flw-flush``
     - The ``flush-slow-b`` run sends about 30 requests, and at 1 of 12 other seed offsets
       (``FLW_SEED_OFFSET``) one of its cases is not exercised and the run fails on that check
       alone. The fixed seed of the target exercises every case.
   * - Table-full check of the mw_flw unit test
     - ``test-flw-relocate`` accepts a table-full outcome only when every resident of both
       lines had a reason in the specification to stay. The testbench cannot see handlers and
       infers that a bucket is held from outside (packets of flows that missed, FLUSH requests
       in service, DRAM accesses under other tags), so it can accept an outcome where the
       relocation rule would have moved a resident while its other bucket only looked held.
       A build without relocation fails it at 6 of 20 outcomes (3 of 8 before the change
       below), but a build that never tries way 0 was not caught. The check also failed the other way at some seed offsets
       (``FLW_SEED_OFFSET``) of the 480-flow relocate run, with one table-full outcome
       whose resident the testbench thought could move, at offset 4 before the decision
       register and at offset 1 after it. Just before the changes for DR-31 and DR-35 the
       run passed at offsets 1 and 4 in the coverage build and at 1 to 8 without coverage,
       so that case was not seen again and its cause was not found. One such case was found
       in the ``aging`` run of ``test-flw`` and was the testbench's: a visit kept the
       resident's other bucket in ``PH_AGE_NEXT``, waiting for an aged EVICT's context, with
       no DRAM access, after the testbench's hold of that bucket had ended at the visit's
       line read. The testbench now lets a hold last until its tag's next read, for up to
       1,000 cycles, which makes the check weaker. The relocate run passes at offsets 0 to 4
       with that change.
   * - Stash move-back and relocation limits
     - Move-back and one-step relocation are built in mw_flw, but neither moves a flow that is
       cached, has held segments, has matched-set lines or a pending write-back, because its
       flow index changes and the set lines are not copied. Such a flow stays where it is until
       it qualifies at a later visit or miss. Aging does not visit the stash, so an idle stash
       flow stays until it moves back. Relocation runs only when both buckets and the stash are
       full, one at a time, and a miss whose residents cannot move reads up to eight lines and
       contexts before it takes the table-full mode. A directory image written without the
       recorded other-bucket bits is never relocated. A visit waits while another visit's
       move-back runs, and tries the stash flows of its bucket in entry order until one can
       move. The ``move-back`` run of ``test-flw``
       moves 11 stash flows at its fixed seed. At 1 of 8 other seed offsets it moved none, a
       count made before the decision register and not repeated since.
   * - Aging rate
     - With eight visits in flight and a directory read each, aging visits at most about one
       bucket every 23 cycles (400 ns reads), so an ``AGING_RATE`` above about 20 buckets per
       500-cycle tick is not reached and flows stay longer than ``IDLE_TIMEOUT`` plus one
       programmed pass. A bucket that misses keep busy is skipped until a later pass. The
       misses of one bucket are served one after another, about one every 220 cycles in
       ``test-top-aging-held``, so a stream of new flows on one bucket faster than that keeps
       it busy, and its flows unaged, for as long as the queue of misses lasts.
   * - FLUSH records of aging
     - Aging sends no FLUSH record. A cached flow leaves by its EVICT and a flow in DRAM has
       no state on chip, so no unit needs one, and ``FLUSH_AGING`` is unused.
   * - Coverage and formal proofs in CI
     - Coverage runs in CI (``make test`` on coverage builds, then ``make coverage-report``,
       ``coverage.rst``), and the report fails CI below 90% of lines or branches or with a
       cover point of the test plan not counted. The set overflow is counted in ``test-rul``,
       because the keep modes leave the sets of the top-level runs in ``make test`` with room.
       ``make formal`` runs in CI and passes
       (``formal.rst``), but the free-list ownership proof of mw_pbf is bounded at 20 cycles
       from reset and ``mw_pbf_wr`` is in no proof. The one-handler-per-bucket rule of mw_flw
       is proved at 2 handlers only, and no proof ties the context reads at the DRAM port to
       it, so that form is checked in simulation only. The park-buffer order is proved at 2
       entries and bounded at 15 cycles from reset. The concurrent copies of the formal
       properties (``dv/sva/mw_formal_*_chk.sv``) run in the unit builds of their blocks and
       in the top-level tests.
   * - Layout
     - ``make pnr`` fails. No unit has been routed to the end on the current design. mw_mem,
       mw_hif, mw_csr, mw_vdt and mw_prs meet setup and hold at both corners after global
       routing (``make pnr-grt-<unit>``, ``layout.rst``). The detailed router's process was
       killed for lack of memory on mw_hif with 7 violations left (15.1 GB peak), and on mw_csr
       and mw_mem in their first pass (12.0 and 16.2 GB), each beside other builds on the 24 GB
       machine. It was not run on mw_vdt and mw_prs. mw_hif was routed to the end once on the design
       before the held-copy definitions (setup +88.3 ps, hold +4.6 ps at the worst corners).
       Which layouts ran on which design is in ``layout.rst``.
   * - Layout of the large units
     - mw_pbf, mw_tro, mw_flw, mw_anc, mw_rul, mw_hcl and mw_ver are in ``make pnr`` at
       reduced sizes but have not been taken through global routing. They are 63,263 to 468,968 cells at those sizes
       (``layout.rst``), and ``mw_pbf_rd``, ``mw_ver_queue``, ``mw_rul_mod``, ``mw_rul_work``,
       ``mw_prs_parse`` and ``mw_anc_bloom`` are each past 40,000 cells alone at every parameter
       set. They need a machine with more memory for the detailed router or a hierarchical
       flow that hardens such modules as blocks.
   * - Gate-level checks on a routed netlist
     - ``make gl-top`` and ``make gl-reset`` pass on the synthesized netlist of the mw_csr
       layout build, not on a routed one, because mw_csr has not been routed. Buffers, the clock tree
       and hold cells added in layout are therefore not simulated.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 256-byte frames over 1M flows, all missing, DRAM at 400 ns and 70% efficiency
     - Missed after two redesigns. The first admitted by park credit alone with a shared wait
       list. The second raised mw_flw's DRAM read credit from 64 to 256 beats, because in
       the run before it every handler spent 235 of its 643 cycles waiting for that credit
       and all 64 handlers were busy in 32,000 of 79,744 cycles. ``test-top-missrate`` measured
       41.6 Mpps against 45.3, with ``s_axis_tready`` low for 28,917 of 76,910 cycles and
       12.6 GB/s of DRAM traffic, before mw_flw's decision register, and 41.1 Mpps with
       31,534 stall cycles in 77,814 after it (``make test-top-missrate COVERAGE=0``). In the
       earlier run 61.4 handlers are busy on average and all 64 in
       17,106 cycles, but a miss spends 164 cycles on each of its two DRAM reads and 254
       cycles ready or replaying its parked frames into mw_flw's held output, so the
       handlers wait for the pipeline behind them, not for DRAM. The limit is mw_anc. Its
       sequencer passes one item a cycle to the hash stage and is busy in 76,535 of 76,928
       cycles, because a 256-byte
       frame that misses needs about ten items (the START, seven payload beats with the END,
       the FILL and the EVICT). mw_anc therefore holds off mw_tro in 60% of the cycles, and
       the backpressure reaches ingress. The third step is to let FILL and EVICT records pass
       the sequencer beside a payload beat instead of in items of their own, which brings
       such a frame to eight items against 8.83 cycles. The run now sends 252 bytes on
       ``s_axis`` for each 256-byte frame. Before, it sent 256 bytes, which the MAC model
       paces at 44.6 Mpps, below the run's own pass mark of 99% of 45.3 Mpps. The stall count
       is higher than the 14,848 cycles of the first redesign because the frames now wait in
       front of mw_anc instead of in the 256 park entries.
   * - DR-5, 8,192 cached flows at line rate with a matched content each
     - Missed, ``test-top-dr5`` (above).
   * - Line rate while a drain re-injects
     - Missed (design review HS-17). The move engine reads one cell, writes it as one burst
       and then reads the next, about 32 bytes a cycle, but re-injection reads whole frames
       and is not paced to the spare half of ingress. Under 64-byte frames at line rate, a
       drain of four 9,000-byte held segments re-injected at 45.0 bytes a cycle against the
       spare 32, and ``s_axis_tready`` was low for 552 of the drain's 1,763 cycles
       (``make test-top-drain-rate COVERAGE=0``). The moves in that run took 31.4 bytes a
       cycle.
   * - One flow of 64-byte frames at line rate, with or without a match
     - Missed, see "Small segments of one flow" below. mw_ver alone takes about 16 cycles a
       packet when every packet of one flow holds a string (``test-ver``).
   * - Timing at 2.5 ns
     - Every unit meets it in ``make synth``. mw_flw has the least margin (+65 ps, ``make
       synth-mw_flw``), which is small for placement, and mw_flw has not been placed.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and current behaviour
   * - Drains postponed by a burst of minimum-size frames
     - mw_prs takes MAC frames ahead of re-injected ones while its input FIFO is at least half
       full. Under 900 frames of 60 bytes at line rate (``make test-top-drain-stall``) that FIFO
       stays above half, so the drain waits at mw_prs's re-injection port and its last held
       frame leaves 3,293 cycles after the first MAC frame, 869 cycles after the MAC has gone
       idle. Ingress is never stalled in that run. Packets of the flow deferred behind the drain
       wait as long. By reasoning, a long enough burst with packets of that flow in it would
       fill the deferred queue and stop mw_tro; no test makes that case. Pacing re-injection to
       the spare half of ingress (HS-17) would bound the wait.
   * - Held-segment readings of the model
     - The model follows ``mw_tro.rst`` where it speaks: a copy inside held bytes is dropped, a
       segment at next is scanned only up to a held segment it runs into and then held behind
       it, an entry that a fail-open segment ended inside is cut to its
       bytes beyond next while the drain is owed, and every scanned copy of a fail-open hold
       timeout counts as out of order and fail open, with the discontinuity on the first one
       only. Where the page is silent we chose as follows. The frames of a drain are ordered by
       sequence number (owed frames first), where the page ranks the others by distance from
       next. The two orders differ only for an entry that next passed at the END that starts the
       drain, which comes back as old data either way. Entries left behind by a drain of owed
       entries alone keep the flow's first-hold tick in the model as in the design, but no test
       makes a timeout after such a drain.
       The model follows the three newer hold-timeout rules of ``mw_tro.rst``. A fail-open
       timeout whose nearest held segment that is not owed lies at next starts a plain drain,
       and ``TRO_HELD_DROP`` counts at the decision of each re-injected frame that is dropped
       (``test-top-timeout-next``). The model's drains take no time, so a FLUSH never meets a
       running drain there, and the model gives the outcome of the FLUSH asked for after the
       drain, which is what the rule that such a FLUSH changes nothing leads to
       (``test-top-flush-drain``). The model's frame-by-frame decisions still follow the hold
       rules as ``mw_tro.rst`` states them, including the cases HS-6 to HS-9 where those
       rules break first copy wins or leave bytes unscanned. The runs of those cases
       therefore check the design against the first copy of each stream, which the model
       keeps, and not against the model's decisions.
   * - One drop sequence per flow
     - mw_vdt keeps one drop sequence per flow, the first new byte of the first scanned TCP
       segment that a rule or a fail-closed overflow dropped, and drops a later segment for it
       only when the segment covers that byte. Two kinds of resend therefore still pass
       unscanned, because mw_tro trims them as old data. One is a resend of only a later
       dropped segment while an earlier drop sequence is saved, as a SACK sender makes: with
       4,000 to 4,009 dropped by rule and 4,010 to 4,019 dropped for an overflow, a lone resend
       of 4,010 to 4,019 passes (the ``fail-closed-resend`` phase of ``make test-vdt`` shows
       it). The other is a resend cut into smaller segments than the dropped one, whose pieces
       after the first do not cover the saved byte. The receiver cannot hand those bytes on, because the byte at the
       drop sequence never reaches it, but they do leave ``m_axis`` uninspected.
   * - Four drains at once
     - mw_tro drains at most four flows at once, and a drain that finds no free entry waits
       for a later frame of its flow, which a model without timing cannot predict. Tests that
       set up four running drains (``test-top-owed-overlap``, ``test-top-owed-drain``) tell
       the model so (``Model::drains_taken``) from the four gap closers until the design holds
       only the owed segments, and check on the mw_ver to mw_rul link that every case frame
       was decided after each busy flow's gap closer and before its last re-injected frame.
       A case frame decided outside that window fails the run as a setup fault.
       ``test-top-ooo`` interleaves four flows at a time. The pcap tests (smoke, corner, mix
       and ring) accept a hold that the model did not make only when the model had already
       drained an earlier held segment of that flow at or before its sequence number, and
       then count it in the model. In such flows the order of scanned frames against frames
       that scan nothing is not checked, and frames re-injected as old data are ordered only
       among themselves. Their check that the design holds no more segments than the model
       once traffic has ended would also fail in a case the specification allows (a flow
       whose last good END found all four drain entries taken), which no run has shown.
   * - Receivers keep the frame's bytes, not the held copy's
     - Found by reasoning, not run. The held copy wins for the scan, but a frame that fills the
       gap ahead of a held segment and also carries its bytes (a tail hold or a split resend)
       reaches the receiver in order after the held copy. Linux queues in-order data whole
       and discards the out-of-order data that it covers, and BSD reassembly trims queued
       segments that follow a new one, so such a receiver keeps the frame's copy of the held
       bytes. When the two copies differ, the receiver gets bytes that no scan saw. The frame
       now leaves only after the held copy's verdict, so a held copy dropped by rule still
       drops the frame (it covers the saved drop sequence), but a frame whose differing
       bytes hold a string that the held copy lacks passes.
   * - A frame over held entries with the flow's four entries taken
     - A segment at next over held entries that cannot be held because the flow's four entries
       are taken (or that comes back in a hold-timeout drain) is scanned whole, so its copy
       wins over the held copies, which come back as old data (``mw_tro.rst``, Split resend).
       First copy wins is broken for those bytes, although every byte that leaves is scanned.
       The same holds for a fail-open segment that reaches over a held run.
   * - Frames over held entries while four drains are busy
     - Found by reasoning, not run. A split resend or tail hold is held only when its own END
       can start the drain, and otherwise it is dropped for the sender to resend, under either
       fail mode. While all four drain entries stay busy, every such resend of the flow is
       dropped. The hold-timeout FLUSH needs a drain entry too, so the timeout does not bound
       this wait. No test measures it under load.
   * - Alert records of a split frame
     - A split frame's passes are scanned as separate packets, so each pass whose rule alerts
       writes its own alert record, both under the frame's one rule version. The carried
       mirror and drop bits of a copy that is lost to a DRAM error stay in mw_vdt's slot word
       until the flow's next split pass, FILL or EVICT. Only a copy reads them, so they change
       no verdict. Found by reasoning, not run.
   * - Model and design differences found while writing the model
     - Found by reasoning, not run in a top-level test. The model starts a drain at a
       fail-closed gap drop while entries are owed, which the design does not, because such a
       drop writes nothing back. A segment that both covers the saved drop sequence and meets
       a set or chain overflow under fail closed is counted ``VDT_DROP_TCP`` by the model, where
       the verdict table gives ``VDT_DROP_FAIL``. The random part of ``test-tro-hold`` takes
       the drain room as given when a frame over held entries is decided, so it does not
       exercise the wait rule of a busy drain, which the directed parts do. For the same
       reason it sends nothing to a flow between its ``DRAIN_END`` and mw_flw's free of that
       drain's mark, and it injects no DRAM error.
   * - A held-flow index freed while a flow still names it
     - Found by reasoning, not run. mw_flw answers ``FLW_NONE`` to a FLUSH whose DRAM read
       fails, and two such answers one scan pass apart mark the held-flow table entry stale,
       so its index goes back to the allocator. If the flow was only evicted, its context
       still names that index. A new flow can then take the index and hold in the same held
       slots, and the first flow's gap closer later re-injects the new flow's frames: they
       leave ``m_axis`` a second time or count down the new flow's drain, and the first flow's
       drain entry waits for good. A FLUSH answer that tells a read error from a missing flow
       would mend this.
   * - Pool of held segments full
     - The case of the 16,385th flow that wants to hold a segment needs 16,385 flows with a
       gap each, so its top-level test (``test-top-held-pool``) runs outside ``make test``.
   * - Aging timing at the top
     - The model does not know the tick phase or the order of aging visits, so
       ``test-top-aging`` keeps every flow well clear of its timeout and checks flows that
       arrive as their idle time runs out only with frames whose outcome is the same either
       way.
   * - Reassembly cross-check of overlaps into early segments
     - The generator gives no overlapping copy to a segment sent ahead of its predecessor.
       There the design keeps the held copy's bytes (first copy wins) and tshark keeps the
       predecessor's, so the two cannot be compared. The model test covers the design's rule.
   * - Flop models in gate-level Verilator runs
     - ``make gl-top`` takes the flops from the flow's ``dff.v`` and ``syn/gl_cells.v``, not
       from the table models of the platform's sequential library. With the table models the
       smoke test stopped at its cycle watchdog. The cause was not found, so a Verilator run
       with the platform's own flop models is not available.
   * - Statistics of the miss-rate run
     - ``test-top-missrate`` reads handler phases, park and credit counts and the stream
       handshakes through Verilator public access (``dv/top/stats.vlt``) for its statistics
       alone. They are not checked against anything, and a renamed signal breaks the
       testbench build rather than the figures.
   * - Runs of one repeated byte against a self-anchoring string
     - Every byte of the run is a candidate ('A' x 100 against a run of 'A'), so mw_ver
       verifies a few bytes a cycle and stalls mw_anc. Every match is reported.
   * - mw_anc sequencer at one item a cycle
     - The sequencer emits one item a cycle, and a FILL or EVICT takes an item of its own, as
       does a START without its tail beat. In ``test-top-missrate``, where every 256-byte frame
       misses and evicts, a frame takes about 9.7 items against 8.83 cycles at line rate, so
       mw_anc holds mw_tro in about 60% of the cycles (41.6 Mpps against 45.3 Mpps). A FILL or
       EVICT could ride beside a payload beat, but mw_ver and mw_rul would then need a rule
       for the order of a slot operation and a beat of another packet in one item.
   * - Modifier checks hold the check pipeline
     - A check of a rule with modifiers stays in s4 for its content count plus three cycles,
       so a rule of 8 contents costs 11 cycles of check time. Traffic whose events list many
       rules with modifiers runs below one check a cycle.
   * - mw_rul timing and area
     - ``make synth-mw_rul`` meets 2.5 ns by 758 ps (area 1,916,972 um2). Synthesis takes
       1 hour 33 minutes and 4.3 GB, about an hour of it in one ABC call on the modifier stage
       (``mw_rul_mod``), whose 33 by 33 occurrence compares with two 34-bit compares each
       (2,178 comparators) make it the largest block of logic. Two earlier runs were stopped
       by the kernel's out-of-memory killer at 4.3 and 4.8 GB on a machine shared with other
       builds. The 200 worst endpoints are all read enables of the rule list RAM's tiles, so
       the rule check of 8 contents against 32 set entries and the modifier stage have more
       than 761 ps of slack. These figures are from the design before the keep modes and the
       past 4 GiB select. The modifier stage keeps its 2,178 34-bit compares and adds a mux per
       compare that takes bit 31 instead of bit 33 past 4 GiB, and the insert adds 16 header
       compares, one limit compare and 32 age subtracts beside the 32 content compares in one
       s2 cycle, but ``make synth-mw_rul`` has not been run on it. The limit compare depends
       only on the event and could move to s1 if the insert path fails. The content table
       grows from 23 to 55 bits a word (2 x 16,384 words).
   * - Stream offsets past 4 GiB
     - Below 4 GiB every modifier is exact. Once a flow has wrapped, and in the packet that
       crosses 2^32, distance and within of later contents are serial compares, which give the
       plain result only while the tested difference lies in [-2^31, 2^31), so a set entry
       about 2 GiB or more older than the event can pass or fail wrongly. There a keep-first
       entry is overwritten by an occurrence 2^30 bytes or more after it, which loses the
       checks that only the old occurrence served (a next content that starts within its
       distance after the new one), and an entry 2^32 and a little older looks young and is
       kept. Past 4 GiB every test against the stream start fails, an offset alone included,
       although the true offset would pass it. One bit per set entry marking entries inserted
       before the wrap would decide these exactly. In the crossing packet this also loses
       absolute matches of its bytes before 2^32. ``test-rul`` states its expected matches for
       these packets by hand, because the reference model in the tree compares plain
       numbers.
   * - Set capacity with contents pulled both ways
     - A content whose positions pull both late and early (for example "abcd", then "wxyz"
       distance 2 within 6, which makes "abcd" keep every) takes an entry for each occurrence
       below its limit, so 33 of them in a flow still overflow the set and take the fail mode.
       The keep modes are exact only while the set has room. The reference model in the tree
       keeps every occurrence of a positional content, so ``test-rul`` predicts the kept set
       with the specification's insert rule in its long-flow phase.
   * - Group line cost
     - A group line takes two cycles (read, dictionary compare) plus one per selected rule,
       and lines of one header rule are read one after another. A line holds 16 rules and
       15 companions, so rules with many distinct companions need more lines (135 rules with
       40 companions take 10 lines in ``test-rul``, not 9).
   * - Shared index buckets
     - The index has four ways per bucket (content + 3 h) mod 8,192. The compiler keeps the
       plain list for a content whose pairs do not fit, and for a content that would overflow
       the 8,192 group lines (with ``--shared-from 4`` the full generated rule set fills them).
   * - mw_flw decision stage timing
     - Stage 2 no longer writes the handler table (the decision register takes its results),
       but it still reads the handler state of the four ways (active, generation, attached and
       now the slot, each a 64-way multiplexer), the in-flight table (32 slot compares) and
       the queued drain marks (16 compares), and writes the set row with the wait count. If
       stage 2 misses 2.5 ns, these compares can move to stage 1 with a register and a bypass
       of the changes in between.
   * - Top-level match invariants
     - The content tests (``test-top-chains``, ``-stream``, ``-fullset``, ``-shared135``,
       ``-swap``) and the held-segment, reorder and aging tests check every event on the
       mw_ver to mw_rul link. The older top-level tests (smoke, corner, mix, ring, evict and
       the DR runs) still check matches through counters, verdicts and alert stream offsets.
   * - Table loads on the table write bus
     - ``test-top-fullset`` loads its tables on mw_csr's table write bus from the harness,
       with assertions off during the load because mw_csr's checker ties each pulse to an
       AXI4-Lite response. ``test-top-tableload`` shows that such a load leaves every RAM
       word as an AXI4-Lite load does, for an image that writes all 14 tables, but it does
       not compare table state held in registers outside the RAM wrappers.
   * - ``test-flw-full``
     - The full-size mw_flw run (9,000 flows overflowing the cache) builds in about two
       minutes and is outside ``make test``. It passes when run alone.
   * - Whole-design synthesis
     - ``make synth`` synthesizes the design unit by unit from one config, not mw_top in one
       run. The design holds 129 Mbit of RAM in 18,565 macro tiles, and the large units alone
       take over an hour each, so one run would take many hours.
   * - mw_tro timing
     - ``make synth-mw_tro`` meets 2.5 ns by 242 ps (TNS 0 ps) since the slice compares of
       stage 2 are made ahead and picked by the forward (design review HS-21). The worst path
       runs from ``u_pend.tro_pend_slice[5]`` into ``u_pipe.tro_skip[5]``, 59 cells.
       The figure is before placement and without wire load.
   * - Timing without placement
     - The timing step of ``make synth`` buffers and sizes the synthesized netlist with
       ``repair_design -pre_placement`` and then reports, with no placement and no wire load.
       High fanout no longer shows as a failing path, but no path carries wire delay, so every
       slack is optimistic until the design is placed.
   * - mw_flw timing margin
     - ``make synth-mw_flw`` meets 2.5 ns by 65 ps at full size, before placement and without
       wire load. The worst path runs from the read row of the lookup's slot RAM into the park
       buffer's free list (71 cells). The 300 ps margin wanted for placement is not met.
   * - Relocation claim beside a release
     - A way is passed over when a holder of its other bucket releases it in the cycle of the
       claim test (DR-54), so a miss can end in table full although the move was possible.
   * - mw_ver ring room path
     - ``make synth-mw_ver`` missed 2.5 ns by 4 ps on 180 endpoints of the extractor's hit
       FIFO, on the path from the candidate queue's head pointer through the ring position of
       the queue's head, the ring room check and ``up_ready`` into the FIFO's write. The queue
       now loads the position of its next head into a register, so the room is exact and
       needs no margin. ``make synth-mw_ver`` gives +342 ps with the direct anchor lookup
       (mw_ver candidate pick) and the slice entry in the ring room, worst from the
       extractor's window into the slice in front of the queue, and +319 ps before them.
   * - mw_ver candidate pick
     - Before its fix ``make synth-mw_ver`` missed 2.5 ns by 1,753 ps on the path from the
       extractor's window through the pick of the lowest final start into the candidate
       queue's entries. The pick is now a tree (``mw_ver_pick``) and a register slice sits in
       front of the queue. The slice delays every candidate by a cycle. An entry that reaches
       the queue with no older entry waiting for its anchor lookup now starts its lookup in the
       cycle it is written, which takes that cycle back. Entries queued behind a waiting
       lookup still lose it. ``make test-ver`` takes 2.52, 2.77 and 2.90 cycles a packet for
       6-byte packets over 16 flows with seeds 1 to 3, against 2.71, 2.79 and 2.73 with the
       slice alone and 2.44, 2.58 and 2.83 before it. These figures move with the random
       traffic (see mw_ver's unit document), so three seeds show no clear gain. The testbench
       that ``make test-ver`` builds, run by hand with seeds 4 to 21, averages 2.44 cycles a
       packet (3.27 with hits) against 2.64 (3.47) with the slice alone. A 1,024-byte string
       takes 20 cycles from its last beat to its END, as with the slice alone, where it took
       19. The 64-byte frames of line rate arrive every 2.69 cycles.
   * - Flow options per unit
     - mw_hcl, mw_flw, mw_mem, mw_anc and mw_vdt are synthesized hierarchically and mw_rul and
       mw_ver also with ABC's area script (``SYN_VARS_<unit>`` in ``syn/syn.mk``). A kept
       module is mapped without the logic around it, and the area script maps for area first,
       so their slack is pessimistic against a flat run with the speed script. The area script
       also keeps a priority chain as a ripple (mw_ver's pick above). mw_hcl and mw_ver are
       timed from timing models of their group and lane modules (``SYN_BLOCKS_<unit>``), so
       each path into or out of such a module carries one port buffer more than in a flat run,
       and the module is buffered without the loads around it.
   * - 1R1W arrays in small tiles
     - The largest 1R1W macro of the platform is 128x64, so the 1R1W arrays take about
       17,500 fakeregfile tiles and 5 mm2 of macro area, each array with a read multiplexer over
       its rows of tiles (up to 256 rows in mw_ver's node pool). A two-port compiled RAM would
       cut both.
   * - Deferred queue bound
     - The deferred queue holds eight packets for each of the four drain entries, the packets
       between the mw_flw lookup and mw_tro's decision while a ``DRAIN_MARK`` travels. When it
       is full mw_tro stops taking records, and a drain whose re-injected frames are behind
       that stop would never end, so the queue must not fill (checker ``a_defer_room``). The
       bound holds only while mw_flw applies a mark at once. mw_flw holds ``MARK_HANDLERS``
       (4) handlers back for marks, and mw_tro starts a drain only while fewer than four of
       its marks are outstanding, counting each until mw_flw reports the mark's handler free
       (``drain_free_count``). That a mark then never waits rests on the counting argument
       of ``flow_protocol.rst`` and is asserted in simulation (``a_mark_no_wait``), not
       proved. A cost of the count is that a drain can be owed while an ended drain's
       handler releases its list, although a drain entry is free. No test measures how often
       that happens at the top.
       bound holds only while mw_flw applies a mark at once. mw_flw now holds
       ``MARK_HANDLERS`` (4) handlers back for marks, so four drains at a time find a handler
       even with every other handler busy (``drains-busy`` run of ``test-flw``). A mark can
       still wait while drain handlers whose DRAIN_END has passed are releasing their lists
       and hold the reserve, until the next handler is freed, and the flow's MAC packets are
       deferred meanwhile. For example, four drains hold the four handlers, mw_tro ends one
       whose handler must release about 200 parked frames (400 cycles), and starts a new drain
       on that entry at once. The new mark waits up to the release time or a miss handler's
       free, and at 64-byte line rate about 150 frames of its flow are deferred. DRAIN_ENDs
       queued behind the waiting mark cannot pass it. ``make test-top-defer-long`` makes
       that case in two of its three trials, where the fifth gap closer is decided right
       after the short drain's re-injected frame, and passes: ``TRO_DEFER`` rose by at most 2
       packets in a trial. The replay of the long list kept later STARTs out of the lookup, so
       the fifth flow's packets did not get past it while the mark waited. In the third trial
       the gap closer, sent 8 cycles later, reached the mw_ver to mw_rul link only after the
       whole replay, 1,319 cycles after it was sent, with ``s_axis_tready`` low meanwhile. The
       deferred queue's fill is not visible at the ports, so the bound itself is only checked
       by ``a_defer_room``. Counting a
       drain entry of mw_tro as busy until its handler is freed, or a small drain table in
       place of handlers for marks, would close it. The earlier trial that kept a handler
       back tripped ``a_drain_known`` because of the generation wrap. With fewer handlers
       for misses, each handler number comes round faster, a way keeps naming a freed
       handler whose generation has come round on an unrelated miss, and a mark for that way
       is then neither a hold nor an attach and is dropped as stale. The same design with
       the handlers held back but without the slot test of a way's handler trips
       ``a_drain_known`` in the ``drains`` run of ``test-flw``, and passes with it.
   * - Chain drop after an epoch change without chains
     - When a packet flagged with ``ST_EPOCH_CHG`` carries no chains, mw_ver keeps the saved
       chains. mw_tro's stale mark moves the drop to the flow's next packet that carries
       chains, so ``VER_CHAIN_DROP`` counts the dropped chains there, or never if the flow ends
       first. This was found by reasoning, and no test checks when that counter moves.
   * - Drain time under backpressure
     - Under egress backpressure the re-injected frames move at the egress rate like every
       other frame, so a drain of ``test-top-smoke`` lasts 1,383 cycles (61 packets) on
       average and one of ``test-top-mix`` 1,020 cycles (48 packets), against 260 to 330
       cycles without other traffic (``mw_tro.rst``, Drains). These figures come from a probe
       build of mw_tro that is not kept. Before mw_prs alternated MAC and re-injected frames
       at a nearly full input FIFO, re-injected frames waited for a lull in MAC traffic and the
       drains of ``test-top-smoke`` took 5,249 cycles.
   * - Drains limited to four flows at once
     - A drain that should start while all four drain entries are taken does not start. The
       entries that next has passed are marked owed, and the drain starts at a later good END
       of the flow or at its hold timeout's FLUSH, whichever first finds a free entry. Packets
       of the flow decided meanwhile leave before the owed frames, which a drain started at
       once would have sent first (``mw_tro.rst``, Drains). A fail-open segment that ends
       inside a held entry stops next at the entry, so copies of its bytes lose to the held
       copy. ``test-tro-hold`` checks this with all four drain entries taken.
   * - Line rate and latency with the full set loaded
     - ``test-top-linerate`` and ``test-top-latency`` load the 16,384 strings and 32,768 rules
       of ``test-top-fullset`` and send random payload. In the four line-rate runs mw_anc
       passed 1,213 candidates in 6,340 frames, mw_ver confirmed 2 and mw_rul made 10 checks,
       so these runs show that the loaded tables leave the hit path at line rate, not that
       frames with matches reach it. Runs with a match in every frame miss line rate
       (``test-top-oneflow``, ``test-top-dr5``).
   * - Lookup cycles after operations with a handler result
     - Stage 2 keeps every operation other than an END for one cycle behind a miss
       allocation, a drain result or a FLUSH insert in the decision register, so a MAC START
       right behind a drain or FLUSH insert operation waits a cycle. Aging and invalidation
       results no longer hold it, and a START waits behind an operation that writes a row only
       when it reads the same set, so an aging visit costs two pipeline cycles per valid way
       instead of three. At the fastest aging with two valid ways a bucket that is about 17%
       of the pipeline against the 26% that 64-byte line rate leaves. The ``line-rate-aging``
       run of ``make test-flw`` measures 2.216 cycles per packet against 2.69 with every
       bucket of its small table visited each tick. No top-level test measures line rate with
       aging on.
   * - Files above the split size
     - ``rtl/flw/mw_flw_miss.v`` was split once more: the free handler, the handlers held back
       for marks, the bucket waits of a new handler, the release of buckets and the FLUSH and
       visit takes are now ``mw_flw_alloc``. Counting every line that is not blank, a comment,
       part of the module's port list, a port, net or variable declaration without an
       assignment, or an instance port line, ``mw_flw_miss.v`` has 584 lines of logic, down
       from 630 by the same count before this work (the earlier figure of about 710 used a
       count that could not be repeated exactly). The handler state updates are still one
       always block of about 400 lines in that module, and the next cut would move the field
       updates of the scheduled action out of it. ``rtl/flw/mw_flw.v`` (279 by the count
       above) and ``rtl/ver/mw_ver.v`` (about 370 of 1,049) are under 600 lines of logic, but
       long, mostly from declarations and the wiring of their submodules. mw_tro is split into
       its pipeline, decision, pending change and deferred queue, and its largest file is now
       ``rtl/tro/mw_tro_decide.v`` (about 210 of 410 lines).
   * - Hold timeout waits for its FLUSH
     - The scan stops while its flush request is outstanding, until the FLUSH record for that
       flow has passed mw_tro, because mw_flw serves one request at a time. The checker
       ``a_flush_wait`` bounds the wait at 8,192 cycles in which mw_tro's pipeline moves, so a
       FLUSH that mw_flw never answers fails the run. The bound is asserted in simulation and
       not proved, and under a long egress stall the pipeline does not move, so no other
       flow times out meanwhile.
       The 8,192 cycles are not derived from mw_flw. A FLUSH of a flow that mw_flw must
       fetch from DRAM behind other fetches, or of a flow parked behind its own drain, may
       take longer on legal traffic and then fails the run, and flows due at once add their
       waits (design review HS-16).
   * - Held frames that wait past ``hold_timeout``
     - A fail-open hold timeout whose nearest entry lies at next starts a plain drain, and a
       frame of it that still lies beyond next is held again under a fresh index, so it waits
       for a second full ``hold_timeout``. A hold-timeout FLUSH of a slot whose drain still
       runs changes nothing, so that flow's timeout waits for the drain to end and a later
       scan pass. Neither wait has a stated bound in ``mw_tro.rst``.
   * - Segments dropped while held bytes wait for a drain entry
     - While all four drain entries are taken, a flow whose held bytes start at next drops
       every segment beyond next that it cannot hold, under fail open too, until a resend
       finds a free drain entry or the hold timeout comes (design review HS-6). No test
       measures how long such a flow waits under load.
   * - A segment beyond next over the start of a held segment takes the fail mode
     - A segment beyond next that overlaps the start of a held segment is not held and takes
       its group's fail mode so that the held first copy wins (``mw_tro.rst``, Held
       segments). With next at 600 and 800 to 849 held, a segment 700 to 899 is dropped under
       fail closed until a shorter copy or the hold timeout closes the gap. Under fail open
       only 850 to 899 is scanned, with ``ST_TRO_DISC``, and the held frame comes back as old
       data, so 700 to 849 are never scanned (design review HS-19). No top-level test sends
       such a segment.
   * - Held frames of a flow that is lost
     - Aging keeps a flow while it holds segments. Its held frames are still lost when a
       DRAM error response loses its held state: a failed write of its directory line or
       context, or two hold-timeout FLUSHes of the uncached flow whose reads both fail. The
       stale FLUSH then clears the held-flow table entry and returns the index, and the held
       frames are never forwarded and no counter counts them (design review HS-20). After
       the two failed reads the flow's context still names the index, which the allocator can
       give to another flow, so a later drain of the flow would re-inject that flow's slots.
       Found by reading, not run.
   * - Order of owed frames after 64 KiB
     - The order of owed frames once next has moved 64 KiB or more past them is not
       specified. ``interface.rst`` does not yet say that this order is free, and the model
       does not accept any order (design review HS-18).
   * - Small segments of one flow
     - A segment that carries chains waits in mw_ver, before its first queue entry, until the
       older segments of its flow that had a candidate or a saved chain have retired and
       written their chains back. Back-to-back small segments of one flow that each hold a
       candidate are therefore verified one at a time. Counting the stages a candidate
       passes (slice, anchor lookup, compare, retirement, write-back and the next read), such
       a segment holds the next one for about 20 cycles, which is not measured at the top.
       Before the changes below, ``make test-top-oneflow`` (one cached flow of 64-byte frames
       at line rate) gave 74.5 Mpps without a match, 26.4 Mpps with a match in every frame and
       24.9 Mpps with a chain open at every boundary, against 148.8. A segment no longer waits
       for an older one that read a chain count of 0 and was sealed without a candidate
       start, and its chain read may fall in the cycle of the write-back it waits for.
       ``make test-ver`` figures are in mw_ver's unit document. With a match in every frame,
       a segment would have to enter the queue before the older one has decided its chains,
       for example as one entry that waits for the write-back and then walks the chains it
       receives one after another, with the marker carried by a packet's last candidate so
       that a packet with one candidate still takes two entries. That changes the
       architecture and is not built.
   * - Case-sensitive strings that differ only in case
     - Such strings part at a wide node with k = 6 and load at every length. Each place
       where they part takes 64 select nodes, and a case-insensitive string through that
       byte has its nodes written under both cases. The seed-1 generator set loads with no
       refusal in 35,136 nodes (``make top-compile``, then ``mw_compile`` on
       ``dv/gen/ruleset.py --seed 1 --contents 16384 --rules 32768``), but a set with many
       such pairs behind one long shared prefix could fill the pattern memory sooner. The
       unit testbench's own compiler does not build these splits, so ``make test-ver`` does
       not run them. ``test-top-chains`` and ``test-top-fullset`` do.
   * - mw_flw arrays outside the RAM wrappers
     - The stash fingerprints, sets and buckets of mw_flw are one register per entry, because
       every entry is compared each cycle, but the unit has no synthesis figure yet. mw_vdt,
       whose egress cell buffer was changed the same way, meets 2.5 ns.
   * - Churn at the flow-table level
     - ``test-top-churn`` runs the churn through mw_top with a 256-bucket table and the
       full-size stash and follows every directory write. It does not check the bucket each
       insert picks, because the order in which concurrent misses insert is not given to the
       testbench. Its stash of 256 entries against 1,024 ways never fills, so relocation is
       not reached there (``test-top-relocate`` reaches it on a build with 4 stash entries),
       and the table-full rate of ``test-churn`` is not reproduced. Move-back is
       checked only at visits whose bucket has no stash flow that may still be cached, because
       the order of the stash search is not specified. The C++ run of ``test-churn`` does not
       model the conditions that keep a resident in place (cached, held segments, set lines,
       write-back, another handler on its other bucket), so its table-full count of zero is a
       lower bound for the design's.
   * - Clear of the mirror interrupt at the top
     - The interface does not give the cycle in which a write of 1 to ``IRQ_STATUS`` takes
       effect. ``test-top-mirror-irq`` therefore leaves the ``irq`` pin unchecked from the
       clear's write until two cycles after its response, and a completion response in that
       window makes the count unknown until the next clear, so the rule that a response in the
       cycle of the clear counts toward the next interrupt is checked only in ``test-hif``.
       In the runs the pin fell in the third cycle after the clear's AW and W were taken.
   * - Mirror copy rate
     - Descriptors are read ahead, so a copy does not wait for the host's read latency, and
       the host write channel sets the copy rate. With reads and writes answered after 400
       cycles and every frame mirrored at line rate, ``test-top-mirror-latency`` copies 33.8%
       of the 64-byte frames and 78.2% of the 1,518-byte frames. The rest are dropped as
       ``VDT_MIRROR_BUSY``, with no ingress stall. Each copy needs an AW per 256 bytes and
       one for its completion, and the host model takes an AW only after the last W beat of
       the burst before, so a 60-byte copy holds the channel for about eight cycles. With one
       flow in four mirrored every copy is made at both sizes. A tag is also held until its
       frame has left egress, so frames queued for egress keep tags busy (67 of 338 copies
       dropped in the mirrored egress phase of ``test-vdt``, whose ENDs come faster than line
       rate).
   * - Which mirror copies are dropped
     - Whether a mirror verdict finds eight copies outstanding or no descriptor posted depends
       on the host's timing, which the model does not have. The top-level tests check that
       every copy equals a distinct frame the model mirrors, in order per flow, and that the
       mirrored frames without a copy equal ``VDT_MIRROR_BUSY``, ``HIF_MIRROR_DROP`` and
       ``HIF_MIRROR_DESC_ERR`` together. ``test-top-mirror-full`` sets up cases whose drop
       counts are exact, and ``test-top-mirror-latency`` requires no drop at all with one flow
       in four mirrored. Copy order across flows is not checked, because verdict order across
       flows depends on cache misses.
   * - Alert records beside mirror copies
     - The write channel alternates between alert records and mirror bursts a burst at a
       time, so while long copies run back to back alert records get two of every ten W
       beats. When every 64-byte frame alerts, mw_vdt's alert queue can then fill and stop
       the stream. No test measures the alert rate under mirroring (DR-47).
   * - Read beats answered after a reset
     - An R beat of a read issued before a reset that arrives after it, while a new read is
       in flight, is taken as a descriptor of the new read. The interface forbids a host to
       answer such a read. The host models of ``test-hif`` and ``test-top-mirror-reset``
       forget their reads at a reset, but neither asserts the rule on the host side (DR-50).
   * - Waits of the top-level harness
     - ``Bench::wait_for`` bounds its wait by loop passes, and a condition that reads event
       counters spends several clock cycles in each pass on AXI4-Lite reads. A wait that never
       succeeds therefore runs for several times the cycles it names, and a top-level run
       whose expected condition no longer holds can reach its wall-clock limit before it
       reports the condition (``test-top-owed-drain`` did, before it waited for the model's
       held count).
   * - Wall-clock limits of the tests
     - Every unit and top-level run also has a wall-clock limit (``timeout`` in its make
       fragment, ``--seconds`` for the top level) beside its cycle watchdog. On a machine
       loaded well beyond its cores a run can reach the wall-clock limit first, which is
       reported as a failure, never as a pass. The limits were raised threefold after runs
       beside other builds failed on them.
