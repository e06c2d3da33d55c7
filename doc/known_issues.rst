Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it.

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
     - Not measured. ``test-top-evict`` makes every packet miss but at a low rate and with
       few flows.
   * - A content shared by 135 rules costs at most 16 rule checks
     - Measured in ``test-rul`` only: 135 rules on one header rule with three companions
       present take 6 rule checks, 10 group lines and 1 index read, and 135 rules on 32 header
       rules take 0 rule checks, 16 group lines and 16 index reads for a flow with 16 of them.
       The top-level figure is ``test-top-shared135``.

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
