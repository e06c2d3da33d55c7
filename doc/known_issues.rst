Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed or not yet
measured, or a weakness found by a test, a probe or by reasoning. Test targets listed in
``dv/known_failures.txt`` run in ``make test`` and are reported as known failures without
failing it. The list is empty at present.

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
   * - Formal proofs, coverage and layout
     - Not run. No ``make coverage``, ``make formal`` or ``make pnr`` yet. The invariants they
       would cover are bound SVA checkers in simulation. SymbiYosys runs only the mutant
       equivalence proofs (``make formal-mutants``).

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
