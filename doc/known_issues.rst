Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it (``test-top-missrate`` and ``test-top-dr5`` are listed there too, although they run
only by hand).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Reason
   * - ``test-top-held-timeout``
     - The verdict counter sum of the testbench still counts ``TRO_HELD_DROP`` as a verdict of
       its own. The held frames of a fail-closed timeout are now re-injected and dropped with
       ``VDT_DROP_FAIL``, as the model expects, so every model comparison passes and only the
       sum fails.
   * - ``test-top-corner``, ``test-top-mix``, ``test-top-dramerr``, ``test-top-mirror``
     - With held segments on at the top, a segment behind a gap that nothing closes (a
       MAC-errored frame never sent again, a frame dropped for a DRAM error, the reordered
       pcap) is held for good, where a model without held segments took the fail mode at
       once. The model of every top-level test now holds segments and, when some are still
       held once traffic has settled, the test releases them on both sides with a one-tick
       hold timeout. Not yet rerun with held segments on.
   * - ``test-top-smoke``
     - Rerun with held segments on and the model holding them (seed 7): 885 frames leave
       against 883 the model passes, ``TRO_OOO`` reads 57 against the model's 12 and
       ``TRO_FAIL_OPEN`` 11 against 12, and frames of two flows leave after later frames of
       their flow. Not yet diagnosed, so it is not known whether the design or the model
       differs from the specification.
   * - ``test-top-aging-held``
     - mw_flw leaves one FLUSH request of mw_tro's hold-timeout scan unanswered (the checker
       reports flow 1336 at the end) while new flows keep missing on one contended bucket.
       The scan waits for that answer, so no later timeout is taken, and the two flows that
       hold segments are neither released nor aged. Their last frames are held where the
       model starts new flows. With held segments off, five quiet flows were not aged at all
       after the same misses (266 new flows on one bucket for a whole aging pass, 184 of them
       on the wait list), although two more passes followed. Not yet diagnosed.
   * - ``test-top-churn``
     - A stash flow that is cached is not moved back when a way frees in one of its buckets
       (see Stash move-back limits below), and every flow of the run is cached. Besides, at
       ``AGING_RATE`` 128 on 256 buckets 1 to 6 flows a round are still in the directory 12
       ticks past ``IDLE_TIMEOUT`` while the rest of their round is gone. Not yet diagnosed.
   * - ``test-top-fullset``
     - Writing the full 16,384-string and 32,768-rule tables through AXI4-Lite takes about a
       million cycles and did not finish within the test's 230 s wall-clock limit, so no verdict
       on the design is reached. No test preloads the RAM models yet.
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
   * - Slot of a FLUSH before mw_tro's DRAIN_MARK
     - A FLUSH record is not counted in the in-flight table, and mw_tro sends no DRAIN_PASS
       for it. When the timeout fails open, mw_tro marks the flow as draining, and between the
       FLUSH leaving mw_flw and that mark a miss in the same set can take the flow's slot, so
       the mark is dropped as stale and the re-injected frames find the flow not cached. This
       is the case of decision 17 for a FLUSH, found by reasoning. A fail-closed timeout now
       drains too, so it has the same window. No test makes a miss in the flow's set at that
       moment. The fix counts a FLUSH with a slot like a START and needs mw_tro to send one
       DRAIN_PASS for it, at the FLUSH found in the cache and at the one sent after a FLUSH
       brought the flow in.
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
       flow can be aged and its held segments lost. Held segments are on at the top, and no
       test sets a hold timeout longer than the idle timeout.
   * - FLUSH records of aging
     - Aging sends no FLUSH record. A cached flow leaves by its EVICT and a flow in DRAM has
       no state on chip, so no unit needs one, and ``FLUSH_AGING`` is unused.
   * - Mirroring at the top level
     - Built and tested in ``test-vdt`` and ``test-hif``. No top-level test posts mirror
       descriptors yet, because the top-level host model does not answer reads, so at the top
       every copy is dropped as ``HIF_MIRROR_DROP``. Copies are made one at a time, and the
       egress rate with mirrored frames has not been measured.
   * - Swaps while segments are held or flows drain
     - Not tested. No top-level swap test sends segments out of order.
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
     - Only mw_prs, mw_csr and mw_hif meet it in ``make synth``. mw_tro fails, and the other
       units have no figures (Weaknesses below).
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
   * - Modifier checks hold the check pipeline
     - A check of a rule with modifiers stays in s4 for its content count plus three cycles,
       so a rule of 8 contents costs 11 cycles of check time. Traffic whose events list many
       rules with modifiers runs below one check a cycle.
   * - mw_rul timing and area
     - mw_rul has not been synthesized. The modifier stage compares every occurrence with
       every occurrence of the previous content, 33 by 33, with two 34-bit compares each
       (2,178 comparators), and the shared walk goes from the registered header list through
       the pick and the bucket add into the index RAM address in one cycle. These are the
       paths most likely to need another register.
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
   * - ``test-flw-full``
     - The full-size mw_flw run (9,000 flows overflowing the cache) builds in about two
       minutes and is outside ``make test``. It passes when run alone.
   * - Whole-design synthesis
     - ``make synth`` synthesizes the design unit by unit from one config, not mw_top in one
       run. The design holds 129 Mbit of RAM in 18,565 macro tiles, and the large units alone
       take over an hour each, so one run would be far past 40 minutes.
   * - mw_tro timing
     - ``make synth-mw_tro`` fails by 8,341 ps from ``tro_type_s3`` to ``tro_slice_reg_s2``
       (15 cells). 8.2 ns of it is one NAND2 with 258 loads, the select of the stage-3 write
       forward into the stage-2 slice register, because the netlist is timed unbuffered.
   * - Timing before buffering
     - The timing step of ``make synth`` reports the netlist as synthesized, without the flow's
       ``repair_design``, so any net with a few hundred loads shows as a failing path. It
       should buffer first and then report.
   * - Units without timing figures
     - mw_hcl, mw_anc and mw_mem were stopped in ABC after 75 to 110 minutes each on a
       loaded machine, and mw_pbf, mw_ver and mw_rul were not run, so ``make synth`` fails for
       want of their figures. Their paths are unmeasured, among them the rule check
       of mw_rul (8 contents against 32 set entries in one cycle). mw_prs, mw_csr and mw_hif
       meet 2.5 ns.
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
       bound holds only while mw_flw applies a mark at once. A mark that finds the flow's way
       without a handler and no free handler waits 15 cycles and tries again, and meanwhile
       the flow's MAC packets still reach mw_tro and are deferred, with no limit. This needs
       all 64 handlers busy with misses, found by reasoning, and no test makes it. Keeping a
       handler back for marks would close it.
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
       frames cannot keep line rate. In ``make test-ver`` 6-byte packets over 16 flows take
       2.89 cycles each (2.1 before chains). Not measured at the top level.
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
     - With held segments on, every model comparison passes and only the testbench's verdict
       sum fails (Failing tests above). The run also times out flows evicted with their held
       segments.
   * - Churn at the flow-table level
     - ``test-top-churn`` runs the churn through mw_top with a 256-bucket table and the
       full-size stash, and checks the directory after every round against the live flows and
       the two-choice and move-back rules. It does not check the way each insert picks,
       because the order in which concurrent misses insert is not given to the testbench, and
       a stash of 256 entries against 1,024 ways cannot fill, so the table-full rate of
       ``test-churn`` is not reproduced. The ``test-flw`` aging runs follow every directory
       write against a bucket table, but no run of the mw_flw unit replaces flows oldest first
       with a small stash yet.
   * - Wall-clock limits of the tests
     - Every unit and top-level run also has a wall-clock limit (``timeout`` in its make
       fragment, ``--seconds`` for the top level) beside its cycle watchdog. On a machine
       loaded well beyond its cores a run can reach the wall-clock limit first, which is
       reported as a failure, never as a pass. The limits were raised threefold after runs
       beside other builds failed on them.
