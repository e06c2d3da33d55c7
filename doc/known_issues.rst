Known issues
============

Each line is a feature not yet built, a test that fails, a target that is missed, or a weakness
found by a test, a probe or by reasoning. Test targets listed in ``dv/known_failures.txt`` run
in ``make test`` and are reported as known failures without failing it.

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
   * - Pending chains across segments
     - Not built. A string that starts more than 15 bytes before a segment boundary and
       crosses it is not found. The candidate is counted as ``VER_CUT``.
   * - Shared-content groups (DR-9) and positional modifiers
     - Not built. Every listed rule costs one check, so a content listed by 135 rules is
       refused by the content table (lists hold 16 rules).
   * - Epoch swap
     - Not built. ``CONTROL.SWAP`` is ignored and the epoch stays 0, so table writes during
       traffic go to bank 1 while packets read bank 0 (see Rule versions).
   * - Aging and FLUSH records
     - Not built. Flows stay in the table until software rewrites the directory.
   * - Mirroring
     - Not built. The mirror action bit is carried but no copy is made.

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
   * - Stash under flow replacement
     - At 4M flows and load one half, filling an empty table needs about 60 of the 256 stash
       entries, but when flows are replaced oldest first the stash fills and about 0.2% of new
       flows take the table-full fail mode (``build/table/table_run --churn``). Stash flows are
       not moved back into ways when a way frees.
   * - Pattern memory size
     - The pool of 32,768 nodes holds about 96% of a full 16,384-string set with the
       generator's length mix (``dv/gen/ruleset.py --seed 1`` needs about 34,600 nodes, and the
       table compiler refuses 661 strings). The node address is 15 bits in the index entry,
       the child links and the chain slice, so a larger pool needs a format change.
