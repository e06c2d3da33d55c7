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
   * - CI time
     - ``.ci/run`` took 18 minutes on a clean clone, against an aim of ten. The top-level
       Verilator build (about five minutes) and the 30 mutant rows take most of it.
