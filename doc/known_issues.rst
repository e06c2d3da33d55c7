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
   * - Held segments, re-injection, draining flows, hold timeout
     - Not built. An out-of-order TCP segment takes its rule group's fail mode at once
       (open: scanned as a discontinuity, closed: dropped and counted as ``VDT_DROP_FAIL``).
       The ``rij_*``, ``drain_*``, hold-move and DRAM ports of mw_tro are tied off.
   * - Victim guard for packets between mw_flw and mw_tro's drain decision (DR-19)
     - Built in mw_flw behind its ``DRAINS`` parameter and tested in ``test-flw``, where the
       testbench sends the DRAIN_PASS messages. mw_top sets ``DRAINS`` to 0 until mw_tro's
       ``HOLD`` is 1, because without it no DRAIN_PASS arrives. The table holds 32 slots. The
       rule that the DRAIN_PASS comes at the decision on the frame's END is decision 17 of
       ``flow_protocol.rst``.
   * - Draining flows in mw_flw (DRAIN_MARK, DRAIN_END, drain lists), FLUSH lookup by flow
       index, eviction of a flow with held segments
     - Not built in mw_flw. ``drain_*`` messages other than DRAIN_PASS are ignored, and
       ``flush_ready`` stays 0.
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
     - Missed. ``test-top-missrate`` measures 40.2 Mpps against 45.3, with 14,848 cycles of
       ``s_axis_tready`` low in 79,676, about 34 DRAM reads outstanding on average and 12.0
       GB/s of DRAM traffic. The test is outside ``make test`` because the sweep of 2^19
       buckets alone takes about 750,000 cycles.
   * - A content shared by 135 rules costs at most 16 rule checks
     - Not measured, because shared-content groups are not built.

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
