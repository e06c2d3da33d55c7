Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``test-top-smoke``, ``test-top-corner``
     - The harness builds its expectations with the model's pending chains off
       (``spec_config`` in ``dv/top/top_test.cc``), while mw_ver now finds strings through
       pending chains, so the model expects fewer matches, drops and alerts. With the model's
       pending chains on (a local change of that line, not committed) both pass, given more
       than their 100 s of wall time on a loaded machine. ``test-top-chains`` passes as is.
   * - ``test-top-fullset``
     - Stops at its wall-clock watchdog before the 16,369-string table image is programmed
       (tried with 760 s at a load average near 30), so it gives no verdict on the design.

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
     - Not built, because mw_tro defers no packet until drains exist. The rule is in
       ``flow_protocol.rst`` (decisions 4 and 5).
   * - Shared-content groups (DR-9) and positional modifiers
     - Not built. Every listed rule costs one check, a content's list holds at most 16 rules,
       and ``RUL_SHARED`` and ``RUL_MOD`` writes are ignored. Positional contents already keep
       every occurrence in the set.
   * - Epoch swap
     - Not built. ``CONTROL.SWAP`` is ignored, the epoch stays 0 and packets read bank 0.
       Software writes bank 0 directly, and a packet may see a mix of old and new entries.
   * - Aging and FLUSH records
     - Not built. ``flush_ready`` is held at 0, and flows stay in the table until software
       sweeps the directory again with ``FLOW_START``.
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
   * - Stash under flow replacement
     - At 4M flows and load one half, filling an empty table needs about 60 of the 256 stash
       entries, but when flows are replaced oldest first the stash fills and about 0.2% of new
       flows take the table-full fail mode (``build/table/table_run --churn``). Stash flows are
       not moved back into ways when a way frees.
   * - Miss parallelism under the MAC admission rule
     - mw_flw reports ``park_free`` as the smaller of free park entries and free handlers, and
       mw_prs keeps a slack of 40 (the packets mw_hcl can hold). A MAC frame is therefore
       admitted only while more than 40 of the 64 handlers are free, which leaves about 24
       handlers for misses, against about 41 misses in flight that the miss target needs.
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
