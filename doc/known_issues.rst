Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it (``test-top-missrate``, ``test-top-dr5`` and ``test-top-fullset`` are listed there
too, although they run only by hand).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Reason
   * - ``test-top-ooo``, ``test-top-held``, ``test-top-held-park``, ``test-top-held-reset``
     - Held segments and drains are off at the top (mw_tro's ``HOLD`` and mw_flw's ``DRAINS``
       are 0), so an out-of-order segment takes its rule group's fail mode at once, where the
       model holds it and re-injects it when the gap closes. Verdicts, matches and egress
       order per flow differ. The reset, register access and first-cycle frame of
       ``test-top-held-reset`` pass their checks. With both parameters at 1,
       ``test-top-smoke`` passed only 323 of 924 frames in 100 s of simulation (108,544
       cycles) and was not investigated further, so they stay at 0.
   * - ``test-top-held-overlap``, ``test-top-held-evict``, ``test-top-held-pool``
     - Held segments are off at the top, as for ``test-top-held``. ``test-top-held-pool`` is
       outside ``make test``.
   * - ``test-top-aging-held``
     - Held segments are off at the top, so the flows that should hold a segment past their
       idle time take the fail mode at once.
   * - ``test-top-churn``
     - Stash move-back is not built, so a stash flow stays in the stash after a way frees in
       one of its buckets.
   * - ``test-top-swap``
     - Under line-rate traffic with swaps, every content event on the mw_ver to mw_rul link,
       every verdict and every egress frame agree with the model under the epoch of its stamp,
       but 141 of the 1,686 expected alert records are missing from the ring (seed 25). The
       test serves the ring only once traffic has ended, so the 1,024-record ring fills and
       mw_hif drops the 141 records and counts them in ``HIF_ALERT_DROP``, as the interface
       specifies. With a ring of 4,096 records the same run passes, every record equal to the
       model's. The test is to be changed, the design is not.
   * - ``test-top-fullset``
     - Writing the full 16,384-string and 32,768-rule tables through AXI4-Lite takes about a
       million cycles and did not finish within the test's 230 s wall-clock limit, so no verdict
       on the design is reached. No test preloads the RAM models yet.
     - The run reaches a verdict with the tables loaded on the table write bus. Every content
       event, verdict, egress frame and alert record agrees with the model, but the test fails
       for two reasons. The table compiler refuses 15 of the set's 16,384 strings and the 84
       rules that name them (see case-sensitive strings below). ``RUL_SET_OVF`` reads 58 where
       the model expects 54, because the model marks only the contents that carry a modifier
       as positional, while the specification and the compiler mark every content of a rule
       with modifiers. A model-only run with the specification's rule gives 58.
   * - ``test-flw-flush``
     - The FLUSH lookup by flow index is specified (``flow_protocol.rst``, section Flush,
       decision 18) but not built, and ``flush_ready`` stays 0, so the first request is never
       answered.
   * - ``test-churn``
     - With 4M live flows at load one half replaced oldest first, 8M replacements, and stash
       flows moved back into a way as soon as one frees in either candidate bucket, 11,298 new
       flows (0.135%) still take the table-full fail mode, against 15,169 (0.181%) without
       move-back. One-step relocation (``make churn-relocate``) has no table-full event, but
       it is not built (``spec.rst``, Flow table in DRAM), so the churn target is missed.
       mw_flw moves back only stash flows that are not cached and hold no segments or set
       lines, so its RTL figure can only be worse than the C++ run's.
   * - ``test-top-missrate``
     - The miss target is missed (Targets below). Outside ``make test``.
   * - ``test-top-dr5``
     - 8,192 cached flows, each 64-byte frame completing a two-content alert rule. Every
       verdict and alert is right, but ``s_axis_tready`` is low for 21,683 cycles (104.0 Mpps
       against 148.8) and the verdict latency reaches 1,332 cycles against 256.
       ``ANC_STALL`` counts 16,272 and ``PBF_RSV_WAIT`` 24,560, so the scan path backs up when
       every small frame carries a candidate. Outside ``make test``.

Features not built or off at the top level
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and current behaviour
   * - Held segments and drains at the top level
     - Holds, moves to DRAM, drains, deferral, re-injection and the hold timeout are built in
       mw_tro and pass ``test-tro-hold``. Draining flows and the in-flight victim guard of
       DR-19 are built in mw_flw and pass ``test-flw``, where the testbench plays mw_tro. Both
       are off in mw_top, as above.
   * - Slot of a FLUSH before mw_tro's DRAIN_MARK
     - A FLUSH record is not counted in the in-flight table, and mw_tro sends no DRAIN_PASS
       for it. When the timeout fails open, mw_tro marks the flow as draining, and between the
       FLUSH leaving mw_flw and that mark a miss in the same set can take the flow's slot, so
       the mark is dropped as stale and the re-injected frames find the flow not cached. This
       is the case of decision 17 for a FLUSH, found by reasoning. It cannot happen at the top
       today, because ``HOLD`` and ``DRAINS`` are 0 there. The fix counts a FLUSH with a slot
       like a START and needs mw_tro to send one DRAIN_PASS for it.
   * - FLUSH of a stash flow
     - Built (the stash entry keeps the cache set and bucket A), but ``test-flw-flush`` picks
       only flows with a directory way, so no test sends one.
   * - Case coverage of ``test-flw-flush``
     - The ``flush-slow-b`` run sends about 20 requests, and at 6 of 12 other seed offsets
       (``FLW_SEED_OFFSET``) one of its cases is not exercised and the run fails on that check
       alone. The fixed seed of the target exercises every case.
   * - Stash move-back limits
     - Move-back is built in mw_flw, but a stash flow that is cached, has held segments or
       has matched-set lines is not moved, because its flow index changes and the set lines
       are not copied. Such a flow stays in the stash until it qualifies at a later visit.
       Aging does not visit the stash, so an idle stash flow stays until it moves back.
       The ``aging-reset`` run of ``test-flw`` moves one stash flow at its fixed seed, and
       at 4 of 10 other seed offsets none. Relocation is not built (``spec.rst``, Flow table
       in DRAM).
   * - Aging of a cached flow with held segments
     - mw_flw does not see the held segments of a cached flow, so it relies on
       ``HOLD_TIMEOUT`` being shorter than ``IDLE_TIMEOUT``. With a longer hold timeout such a
       flow can be aged and its held segments lost. Not possible at the top today, where
       held segments are off.
   * - FLUSH records of aging
     - Aging sends no FLUSH record. A cached flow leaves by its EVICT and a flow in DRAM has
       no state on chip, so no unit needs one, and ``FLUSH_AGING`` is unused.
   * - Mirror copy rate
     - mw_hif makes one copy at a time and reads each copy's descriptor only when the copy
       starts, so every copy waits for the host's read latency. With four copies outstanding in
       mw_vdt, further mirror verdicts are dropped as ``VDT_MIRROR_BUSY`` (6 of 10 back-to-back
       frames with 3,000-cycle descriptor reads in ``test-top-mirror-full``). Reading posted
       descriptors ahead of the copies would remove the wait, and is not built. The egress
       rate with mirrored frames has not been measured.
   * - Swaps while segments are held or flows drain
     - Not tested, because held segments and drains are off in mw_top.
   * - Shared bit helpers of the unit testbenches
     - The unit testbenches still each carry their own bit get and put helpers.
   * - Coverage, formal proofs and layout
     - No ``make coverage``, ``make formal`` or ``make pnr`` yet. The invariants they would
       cover are bound SVA checkers in simulation. SymbiYosys runs only the mutant
       equivalence proofs (``make formal-mutants``).

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 256-byte frames over 1M flows, all missing, DRAM at 400 ns and 70% efficiency
     - Missed after the first redesign of the admission rule (park credit alone, shared wait
       list). ``test-top-missrate`` measures 40.2 Mpps against 45.3, with 14,848 cycles of
       ``s_axis_tready`` low in 79,676, about 34 DRAM reads outstanding on average (peak 43)
       and 12.0 GB/s of DRAM traffic.
   * - DR-5, 8,192 cached flows at line rate with a matched content each
     - Missed, ``test-top-dr5`` (above).
   * - Timing at 2.5 ns
     - mw_prs, mw_pbf, mw_mem, mw_hif and mw_csr meet it in ``make synth``. mw_tro fails by 379 ps, and mw_hcl, mw_flw, mw_anc,
       mw_ver, mw_rul and mw_vdt have no figures (Weaknesses below).
   * - CI time of ten minutes
     - Missed after two attempts (targets one after another, then side by side): a clean-clone
       run of ``.ci/run`` took 984 s on an 8-core machine, of which ``make test`` took
       984 s. The README gives the steps of an earlier run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and current behaviour
   * - Held-segment readings of the model
     - The model follows ``mw_tro.rst`` where it speaks (a copy inside a held segment is old,
       a segment at next is scanned only up to a held segment it runs into, a 64 KiB window,
       16,384 holding flows). Where it is silent, the model re-injects every held segment
       that a fail-open segment has left behind next, and a hold timeout decides all of the
       flow's held segments in sequence order with the fail mode for those beyond next.
   * - Held-segment counters at the top
     - With held segments the top-level tests compare the frame, verdict, match and alert
       counters, and not the ordering and header counters, whose counts for held and
       re-injected frames are not specified yet.
   * - Four drains at once
     - mw_tro drains at most four flows at once, and a drain that finds no free entry waits
       for a later frame of its flow, which a model without timing cannot predict.
       ``test-top-ooo`` therefore interleaves four flows at a time.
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
   * - Handlers in use in the miss-rate run
     - The harness sees no handler state, so ``test-top-missrate`` reports the DRAM read IDs
       with a burst outstanding, which counts handlers waiting for a directory line or a
       context and misses those in other states.
   * - Runs of one repeated byte against a self-anchoring string
     - Every byte of the run is a candidate ('A' x 100 against a run of 'A'), so mw_ver
       verifies a few bytes a cycle and stalls mw_anc. Every match is reported.
   * - mw_anc sequencer at one item a cycle
     - The sequencer emits one item a cycle, and a FILL or EVICT takes an item of its own, as
       does a START without its tail beat. In ``test-top-missrate``, where every 256-byte frame
       misses and evicts, a frame takes about 9.7 items against 8.83 cycles at line rate, so
       mw_anc holds mw_tro in about 60% of the cycles (41.1 Mpps against 45.3 Mpps). A FILL or
       EVICT could ride beside a payload beat, but mw_ver and mw_rul would then need a rule
       for the order of a slot operation and a beat of another packet in one item.
   * - Modifier checks hold the check pipeline
     - A check of a rule with modifiers stays in s4 for its content count plus three cycles,
       so a rule of 8 contents costs 11 cycles of check time. Traffic whose events list many
       rules with modifiers runs below one check a cycle.
   * - mw_rul timing and area
     - mw_rul has no timing figure. Both runs were stopped by the kernel's out-of-memory
       killer at 4.3 and 4.8 GB, the flat one in ABC and the hierarchical one after an hour,
       on a machine whose 23 GB were shared with other builds. The modifier stage compares
       every occurrence with every occurrence of the previous content, 33 by 33, with two
       34-bit compares each (2,178 comparators), and the shared walk goes from the registered
       header list through the pick and the bucket add into the index RAM address in one
       cycle. By count of gate levels (about 25 cells of 40 ps at most, behind a registered
       read of the rule RAM and its 512-row multiplexer) the rule check of 8 contents against
       32 set entries should fit in a cycle, but this is an estimate, not a timing run.
   * - Stream offsets past 4 GiB
     - Modifier bounds compare 32-bit end offsets as plain numbers, so a flow whose stream
       offset wraps sees distance and within fail across the wrap, and offset and depth hold
       again after it. The reference model does the same.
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
     - Not synthesized. The victim choice at stage 2 now also takes the in-flight table (32
       slot compares) and the queued drain marks (16 compares) for the four ways of the set,
       and the set row write adds the wait count. If stage 2 misses 2.5 ns, these compares can
       move to stage 1 with a register and a bypass of the increments in between.
   * - Top-level match invariants
     - Only the content tests (``test-top-chains``, ``-stream``, ``-fullset``, ``-shared135``,
       ``-swap``) check every event on the mw_ver to mw_rul link. The older top-level tests
       still check them through counters, verdicts and alert stream offsets.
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
     - ``make synth-mw_tro`` fails by 379 ps with more than 200 failing endpoints. The worst
       path runs from ``tro_slice_s3`` through the stage-3 held-entry and forward selects
       (about 1.95 ns) into a 32-bit subtract (``tro_end_diff_s3``, 73 cells with buffers).
       The stage-3 write data of the slice RAM fails by 105 ps. The figure is for the RTL
       before the held segments were switched on. A register between the select and the
       subtract must keep the stage-3 to stage-2 forward of the slice, or the second packet
       of a flow sees the old next sequence number.
   * - Timing without placement
     - The timing step of ``make synth`` buffers and sizes the synthesized netlist with
       ``repair_design -pre_placement`` and then reports, with no placement and no wire load.
       High fanout no longer shows as a failing path, but no path carries wire delay, so every
       slack is optimistic until the design is placed.
   * - Units without timing figures
     - ``make synth`` fails for want of figures of mw_hcl, mw_flw, mw_anc, mw_ver, mw_rul and
       mw_vdt. The development machine ran other builds at a load of 15 to 25 on 8 cores, so
       ABC got about a fifth of a core. mw_hcl and mw_ver were still in synthesis after 100
       and 75 minutes, mw_ver in ABC on one lane's node pool read multiplexer (196,000
       gates). mw_anc kept 288 probe and 96 hash modules in hierarchical synthesis, one ABC
       call each at about 20 s, and was stopped after an hour. mw_rul was stopped
       twice for memory (above). mw_flw and mw_vdt were not started for want of a free slot
       of the four runs allowed at once.
   * - Flow options per unit
     - mw_hcl, mw_flw, mw_mem, mw_anc and mw_vdt are synthesized hierarchically and mw_rul and
       mw_ver also with ABC's area script (``SYN_VARS_<unit>`` in ``syn/syn.mk``), because
       the speed script's five passes over a flattened unit of up to a million gates did not
       end in hours. A kept module is mapped without the logic around it, and the area script
       maps for area first, so their slack is pessimistic against a flat run with the speed
       script.
   * - 1R1W arrays in small tiles
     - The largest 1R1W macro of the platform is 128x64, so the 1R1W arrays take about
       17,500 fakeregfile tiles and 5 mm2 of macro area, each array with a read multiplexer over
       its rows of tiles (up to 256 rows in mw_ver's node pool). A two-port compiled RAM would
       cut both.
   * - Deferred queue bound
     - The deferred queue holds 16 packets. It is sized for the packets between the mw_flw
       lookup and mw_tro's decision once mw_flw parks draining flows. When it is full mw_tro
       stops taking records, and a drain whose re-injected frames are behind that stop would
       never end, so the queue must not fill. No test has filled it.
   * - mw_tro stage 3 not timed
     - The held-entry comparisons, the deferral match and the drain-order ranking were added
       to stage 3 and the END cycle without a synthesis run.
   * - Drains limited to four flows at once
     - A drain that should start while all four drain entries are taken does not start. The
       held entries stay, and the drain starts at a later good END of the flow that finds a
       free entry, or at the hold timeout.
   * - Hold moves and re-injection at one cell at a time
     - The move engine reads one cell, writes it as one burst and then reads the next, about
       32 bytes a cycle. Re-injection reads whole frames. Neither rate has been measured
       against the spare ingress bandwidth.
   * - mw_tro.v above the split size
     - ``rtl/tro/mw_tro.v`` keeps the pipeline, the decision, the pending change and the
       deferred queue, about 900 lines with its declarations. The held-entry comparisons, the drain table,
       the allocator, the scan and both DRAM engines are separate modules.
   * - Hold timeout waits for its FLUSH
     - The scan stops while its flush request is outstanding, until the FLUSH record for that
       flow has passed mw_tro. If mw_flw never answers, no other flow times out.
   * - Small segments of one flow
     - A segment that carries chains waits in mw_ver, before its first queue entry, until the
       older segments of its flow have retired and written their chains back. Back-to-back
       small segments of one flow are verified one at a time, and a single flow of 64-byte
       frames cannot keep line rate. The chain read of the next segment is issued in the
       cycle the current one finishes its resume, so segments of different flows resume one
       a cycle. In ``make test-ver`` 6-byte packets over 16 flows take 2.44, 2.58 and 2.83
       cycles each with seeds 1 to 3 (3.05, 2.69 and 2.83 before the read-ahead, 2.1 before
       chains). Not measured at the top level.
   * - Case-sensitive strings that differ only in case
     - A node stores one raw byte per position, so two case-sensitive strings that differ only
       in case inside one prefix-tree node cannot share the tree, and a string shorter than
       8 bytes cannot move to another anchor class. The table compiler refuses 8 of the
       16,384 strings of the seed-1 generator set for this reason (``make top-compile``,
       then ``mw_compile`` on ``dv/gen/ruleset.py --seed 1 --contents 16384 --rules 32768``).
   * - mw_flw and mw_vdt arrays outside the RAM wrappers
     - ``stash_fp`` in mw_flw and the egress cell buffer of mw_vdt are now one register per
       entry, as the flow requires, but neither unit has been run through ``make synth`` since.
   * - ``test-top-held-timeout``
     - Passed only because held segments are off at the top, where the immediate fail mode
       gives the same verdicts as a timeout would for its three segments per flow. The run
       now also times out flows evicted with their held segments.
   * - Churn at the flow-table level
     - ``test-top-churn`` runs the churn through mw_top with a 256-bucket table and the
       full-size stash, and checks the directory after every round against the live flows and
       the two-choice and move-back rules. It does not check the way each insert picks,
       because the order in which concurrent misses insert is not given to the testbench, and
       a stash of 256 entries against 1,024 ways cannot fill, so the table-full rate of
       ``test-churn`` is not reproduced. A run of the mw_flw unit with a small stash waits for
       the aging ports of mw_flw.
   * - Wall-clock limits of the tests
     - Every unit and top-level run also has a wall-clock limit (``timeout`` in its make
       fragment, ``--seconds`` for the top level) beside its cycle watchdog. On a machine
       loaded well beyond its cores a run can reach the wall-clock limit first, which is
       reported as a failure, never as a pass. The limits were raised threefold after runs
       beside other builds failed on them.
