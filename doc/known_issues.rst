Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it.

Known failures
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Reason
   * - ``test-churn``
     - With 4M live flows at load one half replaced oldest first, 8M replacements, and stash
       flows moved back into a way as soon as one frees in either candidate bucket, 11,298 new
       flows (0.135%) still take the table-full fail mode, against 15,169 (0.181%) without
       move-back. A stash flow waits for the first departure among the eight flows of its two
       buckets, about 470,000 insertions, in which the stash takes about 260 new flows. The
       same run with one-step relocation (a new flow whose buckets are full first moves one of
       their flows to its other bucket when that has a free way) has no table-full event and
       never uses the stash (``make churn-relocate``, 16,420 relocations). Relocation needs
       each directory way to hold its flow's other bucket and moves a context in DRAM, so it
       is a format change that is not made. Neither move-back nor relocation is built in
       mw_flw, because flows leave the directory only through aging, which is not built.
Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``test-top-chains``
     - Needs mw_ver's pending chains, which are built on their own branch and not yet merged
       with this one. Every string that crosses a segment boundary with its anchor before it
       is then missing on the link, with its alert and counters. The test passes against the
       chains branch alone (commit 920ab58).
   * - ``test-top-stream``, ``test-top-fullset``
     - Need pending chains and the compiler's case twins from the same branch. Without them
       the strings across boundaries are missing and the case twins are refused at bring-up.
       Without chains in the model (``--no-chains``) ``test-top-stream`` agrees with the
       design on every event, alert, egress frame and counter, and fails only on the refused
       case twins, so mw_rul's modifiers and shared groups match the model there. Against
       the chains branch alone, ``test-top-fullset`` did not finish writing the tables through
       AXI4-Lite within its 290 s wall-clock limit on the loaded machine.
   * - ``test-top-swap``, ``test-top-swapreset``
     - Need the epoch swap, which is built on its own branch and not yet merged with this one.
       ``CONTROL.SWAP`` is ignored and ``EPOCH`` stays 0.
   * - ``test-top-ooo``
     - Held segments are off at the top (mw_tro's ``HOLD`` is 0), so an out-of-order segment
       takes the fail mode at once. The model holds it and re-injects it when the gap closes,
       so verdicts, matches and egress order per flow differ (47 fail-closed drops where the
       model expects none, seed 21).
   * - ``test-top-held``
     - Held segments, drains and the in-flight guard are off at the top (``HOLD`` and
       ``DRAINS`` are 0). The directed cases of DR-16 and DR-19, the fifth held segment,
       eviction with held segments and the held-copy cases see the immediate fail mode.
   * - ``test-top-held-timeout``
     - The hold timeout (FLUSH of a flow's held segments) is not built. The test passes for
       now only because held segments are off at the top, and the immediate fail mode gives
       the same verdicts as a timeout would for its three segments per flow.
   * - ``test-top-held-park``
     - Held segments are off at the top, so the four flows' jumbo frames pass at once as
       discontinuities and leave ahead of the gap closers that the model scans first. The
       full-park-buffer case of DR-15 is therefore not yet reached at the top.
   * - ``test-top-held-reset``
     - Held segments are off at the top, so the out-of-order segment sent after the reset
       passes at once as a discontinuity, ahead of the gap closer that the model scans first.
       The reset itself, the register access and the frame offered in the first cycle after
       it pass their checks.
   * - ``test-top-missrate``
     - The miss target is missed (see Targets below). Outside ``make test``.
   * - ``test-top-dr5``
     - 8,192 cached flows, four in each set, each with one content in its matched set, then
       one 64-byte frame per flow at line rate, each completing a two-content rule with the
       alert flag. Every verdict and alert is right and every frame hits, but
       ``s_axis_tready`` is low for 21,683 cycles (104.0 Mpps against 148.8) and the verdict
       latency reaches 1,332 cycles against 256. ``ANC_STALL`` counts 16,272 and
       ``PBF_RSV_WAIT`` 24,560 in the run, so the scan path backs up when every small frame
       carries a candidate. Outside ``make test``.
   * - ``test-top-aging``
     - Aging is not built, so a flow idle past ``IDLE_TIMEOUT`` or ``CLOSE_TIMEOUT`` is not
       removed and its next frame continues the old stream.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current behaviour
   * - Held segments off at the top level
     - Holds, moves, drains, deferral, re-injection and the hold timeout are built in mw_tro
       and pass ``test-tro-hold``, but the top level sets ``HOLD`` to 0 until mw_flw parks
       the MAC packets of draining flows and answers flush requests. Until then an
       out-of-order TCP segment takes its rule group's fail mode at once (open: scanned as a
       discontinuity, closed: dropped and counted as ``VDT_DROP_FAIL``), and no top-level test
       runs held segments. With ``HOLD`` and mw_flw's ``DRAINS`` at 1, ``test-top-smoke``
       stops at the mw_vdt checker's one-reason assertion on the END of a held packet, which
       mw_vdt decides with no reason.
   * - Hold timeout waits for its FLUSH
     - The scan stops while its flush request is outstanding, until the FLUSH record for that
       flow has passed mw_tro. If mw_flw never answers, no other flow times out.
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
   * - Victim guard for packets between mw_flw and mw_tro's drain decision (DR-19)
     - Built in mw_flw behind its ``DRAINS`` parameter and tested in ``test-flw``, where the
       testbench sends the DRAIN_PASS messages. mw_top sets ``DRAINS`` to 0 until mw_tro's
       ``HOLD`` is 1, because without it no DRAIN_PASS arrives. The table holds 32 slots. The
       rule that the DRAIN_PASS comes at the decision on the frame's END is decision 17 of
       ``flow_protocol.rst``.
   * - Draining flows in mw_flw at the top level
     - Built behind ``DRAINS`` and tested in ``test-flw`` with a testbench in mw_tro's place.
       At the top level ``DRAINS`` is 0 until mw_tro's ``HOLD`` is 1, and the top-level drain
       cases have not run.
   * - FLUSH lookup by flow index, eviction of a flow with held segments
     - FLUSH is specified in ``flow_protocol.rst`` (section Flush, decision 18) but not built
       in mw_flw, and ``flush_ready`` stays 0. ``test-flw-flush`` sends requests from mw_tro's
       side and fails for that reason (listed in ``dv/known_failures.txt``). A FLUSH of a stash
       flow needs the cache set and bucket A in each stash entry, which are not there yet.
   * - Pending chains across segments
     - Not built. A string that crosses a segment boundary is found only when its anchor ends
       after the boundary. Other candidates are dropped and counted as ``VER_CUT``.
   * - Epoch swap at the top level
     - mw_csr flips the epoch, holds ``SWAP_PENDING`` until the old epoch's frames are done and
       raises the drain interrupt (``test-csr``). No top-level test runs a swap yet, and
       mw_csr's unit test drives the stamp and done ports itself, so the count of frames in
       flight has not been checked against mw_prs and mw_vdt together. A frame that leaves
       mw_prs's stamp without reaching mw_vdt's free or held END would hold
       ``SWAP_PENDING`` set until the next reset.
   * - Aging and FLUSH records
     - Not built. ``flush_ready`` is held at 0, and flows stay in the table until software
       sweeps the directory again with ``FLOW_START``.
   * - Mirroring at the top level
     - Built and tested in ``test-vdt`` and ``test-hif``. No top-level test posts mirror
       descriptors yet, because the top-level host model does not answer reads, so at the top
       every copy is dropped as ``HIF_MIRROR_DROP``. Copies are made one at a time, so the
       mirror rate is about one frame per host read latency plus eight cycles per 256 bytes,
       and faster mirror verdicts drop copies as ``VDT_MIRROR_BUSY``. The egress rate with
       mirrored frames has not been measured.
   * - Formal proofs, coverage, synthesis and layout
     - Not run. No SymbiYosys proof, no ``make coverage``, ``make synth`` or ``make pnr`` yet.
       The invariants they would cover are bound SVA checkers in simulation. One trial
       synthesis of mw_prs alone (outside the repository) met 2.5 ns; no other unit has timing
       figures.
   * - Mirroring
     - Not built. The mirror action bit is carried and counted (``VDT_MIRROR``), but no copy
       is made and ``mir_ready`` stays 0.
   * - Formal proofs, coverage and layout
     - Not run. No ``make coverage``, ``make formal`` or ``make pnr`` yet. The invariants they
       would cover are bound SVA checkers in simulation. SymbiYosys runs only the mutant
       equivalence proofs (``make formal-mutants``).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Reason
   * - ``test-top-shared135``
     - The top-level model adds one group check per listed header rule to ``RUL_CHECK``,
       while mw_rul counts full checks there and group lines at ``RUL_GROUP_CHECK`` (83), as
       the counter table of the interface page states. The test measures 2 rule checks for
       the shared content (``RESULT rul_checks_135 2 checks``) and fails on the counter
       comparison only.

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Status
   * - 256-byte frames over 1M flows, all missing, DRAM at 400 ns and 70% efficiency
     - Missed. ``test-top-missrate`` measures 40.2 Mpps against 45.3, with 14,848 cycles of
       ``s_axis_tready`` low in 79,676, about 34 DRAM reads outstanding on average and 12.0
       GB/s of DRAM traffic. The test is outside ``make test`` because the sweep of 2^19
       buckets alone takes about 750,000 cycles.
   * - A content shared by 135 rules costs at most 16 rule checks
     - Measured in ``test-rul`` only: 135 rules on one header rule with three companions
       present take 6 rule checks, 10 group lines and 1 index read, and 135 rules on 32 header
       rules take 0 rule checks, 16 group lines and 16 index reads for a flow with 16 of them.
       The top-level figure is ``test-top-shared135``.
   * - Mirroring at the top level
     - Not tested. The mirror ring's entry format is not yet in ``interface.rst``.
   * - Swaps while segments are held and while flows drain
     - Not tested at the top level, because held segments and drains are off in mw_top.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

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
     - The case of the 16,385th flow that wants to hold a segment is checked in the model
       (``test-model``) but not at the top, where it needs 16,385 flows with a gap each.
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
   * - Case twins shorter than 8 bytes
     - Two strings with the same folded bytes and different case flags need two trees. A pair
       of 8 bytes or more is anchored in two classes, and a shorter pair cannot be loaded.
   * - Pattern memory size
     - The pool of 32,768 nodes holds about 96% of a full 16,384-string set with the
       generator's length mix (``dv/gen/ruleset.py --seed 1`` needs about 34,600 nodes, and
       the table compiler refuses 661 strings). The node address is 15 bits in the index
       entry, the child links and the chain slice, so a larger pool needs a format change.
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
   * - Full rule set at the top level
     - ``test-top-fullset`` writes the full set through AXI4-Lite, which takes about a million
       cycles. No test preloads the RAM models.
   * - Wall-clock watchdog of the top-level tests
     - On a machine loaded well beyond its cores a run can reach its wall-clock limit before
       its cycle watchdog (``test-top-stream`` stopped at cycle 393,216 after 190 s once). That
       is reported as a failure, never as a pass.
   * - ``test-flw-full``
     - The full-size mw_flw run (9,000 flows overflowing the cache) builds in about two
       minutes and is outside ``make test``. It passes when run alone.
   * - Test time
     - ``test-hcl`` takes about 100 s on a loaded machine, close to the two-minute budget of a
       unit test.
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
   * - Mutant row 12
     - The old text of row 12 (``tro_act = TRO_SCAN;`` in mw_tro) is no longer in the file, so
       ``make mutants-ci`` reports it as line-gone and fails. By the table's rule the row leaves
       the table and a later draw adds one, which has not been done yet.
   * - mw_flw and mw_vdt refused by the flow
     - ``stash_fp`` in mw_flw_miss (256 x 32 bits, every entry compared each cycle) and
       ``egr_buf_data`` in mw_vdt_egress (3 x 2,048 bits) are arrays over 4,096 bits outside the
       RAM wrappers, which the flow's memory check refuses (they were not run through the flow,
       the sizes are from the elaborated design). They belong in flops and need one
       register per entry, as ``mw_fifo`` now has. The 256-entry fingerprint compare is
       unmeasured until then.
   * - 1R1W arrays in small tiles
     - The largest 1R1W macro of the platform is 128x64, so the 1R1W arrays take about
       17,500 fakeregfile tiles and 5 mm2 of macro area, each array with a read multiplexer over
       its rows of tiles (up to 256 rows in mw_ver's node pool). A two-port compiled RAM would
       cut both.
   * - CI time
     - ``.ci/run`` took 18 minutes before the targets ran side by side. The clean-clone run of
       the side-by-side version took 61 minutes and failed at a load of about 45 (README), so
       the time on an idle machine is not measured yet. On a machine shared with other builds at a
       load of about 45 on 8 cores, unit tests ran three to ten times slower than their
       wall-clock limits allow (``test-hcl`` 377 s against 100 s, ``test-ver`` 225 s against
       40 s), so they failed on their ``timeout``. Run without the limit, each of these passes.
