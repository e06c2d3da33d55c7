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
     - Not built in mw_flw. ``flush_ready`` stays 0.
   * - Pending chains across segments
     - Not built. A string that crosses a segment boundary is found only when its anchor ends
       after the boundary. Other candidates are dropped and counted as ``VER_CUT``.
   * - Shared-content groups (DR-9) and positional modifiers
     - Not built. Every listed rule costs one check, a content's list holds at most 16 rules,
       and ``RUL_SHARED`` and ``RUL_MOD`` writes are ignored. Positional contents already keep
       every occurrence in the set.
   * - Epoch swap
     - Not built. ``CONTROL.SWAP`` is ignored, the epoch stays 0 and packets read bank 0.
       Software writes bank 0 directly, and a packet may see a mix of old and new entries.
   * - Aging, FLUSH records and stash move-back
     - Not built. ``flush_ready`` is held at 0, and flows stay in the table until software
       sweeps the directory again with ``FLOW_START``. Stash flows therefore never move back
       into ways.
   * - Mirroring
     - Not built. The mirror action bit is carried and counted (``VDT_MIRROR``), but no copy
       is made and ``mir_ready`` stays 0.
   * - Formal proofs, coverage, synthesis and layout
     - Not run. No SymbiYosys proof, no ``make coverage``, ``make synth`` or ``make pnr`` yet.
       The invariants they would cover are bound SVA checkers in simulation. One trial
       synthesis of mw_prs alone (outside the repository) met 2.5 ns; no other unit has timing
       figures.

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Status
   * - 256-byte frames over 1M flows, all missing, DRAM at 400 ns and 70% efficiency
     - Not measured. ``test-top-evict`` makes every packet miss but at a low rate and with
       few flows.
   * - A content shared by 135 rules costs at most 16 rule checks
     - Not measured, because shared-content groups are not built.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and current behaviour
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
   * - mw_flw decision stage timing
     - Not synthesized. The victim choice at stage 2 now also takes the in-flight table (32
       slot compares) and the queued drain marks (16 compares) for the four ways of the set,
       and the set row write adds the wait count. If stage 2 misses 2.5 ns, these compares can
       move to stage 1 with a register and a bypass of the increments in between.
   * - Top-level match invariants
     - The harness has no tap on individual content events. "Every flow is scanned in
       sequence order" and "every match has its bytes at its offset" are checked through the
       model's counters, verdicts and alert stream offsets, not event by event.
   * - Full rule set at the top level
     - Tables are written through AXI4-Lite only. The 16,384-string run (``test-top-false``)
       loads only the Bloom filters, so no top-level test verifies matches against the full set.
   * - ``test-flw-full``
     - The full-size mw_flw run (9,000 flows overflowing the cache) builds in about two
       minutes and is outside ``make test``. It passes when run alone.
   * - Test time
     - ``test-hcl`` takes about 100 s on a loaded machine, close to the two-minute budget of a
       unit test.
   * - CI time
     - ``.ci/run`` took 18 minutes on a clean clone, against an aim of ten. The top-level
       Verilator build (about five minutes) and the 30 mutant rows take most of it.
