Coverage
========

We measure which lines and branches of the RTL the tests reach, and count the cover points of
the test plan. The target is 90% of the lines and 90% of the branches of ``rtl/``, with every
exclusion given a reason, and every cover point counted at least once in a passing test.

There is one set of builds for both the tests and the coverage. ``make test`` builds every
Verilator unit test and the shared top-level model with coverage, and each run writes its data
to ``build/cov/data/<target>``. ``make coverage-report`` then merges that data and checks it
against the targets, and ``make coverage`` is the two in turn. CI runs ``make test`` and then
``make coverage-report`` on its data, so coverage costs CI the slower coverage builds and the
report, and no second run of the tests.

How it works
------------

``COVERAGE=1`` is the default (``dv/cov/cov.mk``). It adds ``--coverage-line
--coverage-user`` to the top-level build flags, whose command stamp then rebuilds the model
when the setting changes, and gives every unit test target of ``make test`` a Verilator
command with the same options. Verilator 5.052 counts every block of statements (a line
point), every arm of an ``if``, ``else`` and ``?:`` (a branch point) and every ``cover
property``. Toggle coverage is off. ``make test COVERAGE=0`` builds and runs the tests
without coverage, and then no report can be made.

The test programs do not write coverage data themselves, so the coverage builds add
``dv/cov/mw_cov_dump.sv``, bound to the top module of each build, whose ``final`` block writes
the data into the folder that ``MW_COV_DIR`` names. ``scripts/run_tests.sh`` clears
``build/cov/data`` and sets that variable for each target, and a run started by hand, without
it, writes nothing. Three unit tests (``test-tro``, ``test-vdt`` and ``test-rul``) never
called ``final``, so they call it in coverage builds only (``#if VM_COVERAGE``).

``dv/cov/cov_report.py`` merges the data of the passing runs with ``verilator_coverage``
into ``build/cov/merged`` (``coverage.dat``, an lcov ``coverage.info`` and annotated sources
in ``annotate/``) and writes ``build/cov/report.txt``. It takes each run's result from the
logs of ``make test`` in ``build/infra/test_logs``. The data of a failed run is left out of the
figures. The report fails when a run fails that ``dv/known_failures.txt`` does not list, when
a passing Verilator test wrote no data, when either total is under 90%, when an exclusion is
stale, and when a cover point is missed or has no counted event.

The figures count points of ``rtl/`` only, merged over instances and builds. A line counts as
covered when every line or branch point whose statements include it was reached in some run,
and a branch arm when it was taken in some run. The unit is the folder under ``rtl/``. Holes
are runs of missed lines and branch arms in one file with no covered line between them,
largest first.

Exclusions
----------

``dv/cov/exclusions.tsv`` lists lines or branch lines taken out of the figures, each with the
line's text and a reason. A row whose line no longer holds that text fails the report, and so
does a row without a reason. Exclusions are for lines that no correct stimulus can reach,
never for reaching the target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lines
     - Reason
   * - ``mw_crc.v`` 19 to 52
     - Constant function, evaluated only while Verilator elaborates the localparam that calls
       it
   * - ``mw_ram_1rw.v`` 28 to 79
     - The same, for the tile count of the RAM wrapper
   * - ``mw_ram_1r1w.v`` 30 to 50
     - The same, for the tile area of the RAM wrapper

Files with only continuous assignments and instances carry no points (``mw_top.v``,
``mw_anc_hash.v``), and neither do the include files of constants.

Cover points
------------

The cover points of the test plan (``test_plan.rst``, "Cover points") are listed in
``dv/cov/cover_points.tsv`` with the counted event of each. Most are cover properties of
``dv/sva/mw_cover_chk.sv``. The module ``mw_cover_chk`` is bound to mw_top and counts records
and event pulses between the units, so it counts only in the top-level runs, because a unit
test drives those boundaries itself and would count its own stimulus. The modules bound to
mw_prs, mw_flw, mw_tro and mw_hif count what those units put out, in the unit tests too.

Four points only show on a signal inside a unit, and ``dv/cov/mw_cover_unit_chk.sv`` counts
them in the coverage builds:

.. list-table::
   :header-rows: 1
   :widths: 28 28 44

   * - Point
     - Bound to
     - Event
   * - a hand-over
     - ``mw_flw_miss``
     - ``release_now`` of a handler that another active handler's ``wait_for`` names
   * - a held copy cut, one overtaken
     - ``mw_tro``
     - a START decided at stage 3 (not deferred) with ``tro_anom`` and ``tro_cut``, or with
       ``tro_anom`` and the held overlap of ``mw_tro_held``
   * - a full candidate queue
     - ``mw_ver_queue``
     - ``alloc_valid`` while ``alloc_ready`` is low

These bind to internal names of mw_flw and mw_tro. A renamed signal stops the coverage build,
and with it ``make test``, so the checker must follow such a change.

The parse shapes are counts that ``test-prs`` prints after ``cover:``. The match and rule
points depend on what stands behind a content or rule number, so ``test-top-cover`` counts
them from what the design did: content events on the mw_ver to mw_rul link by the kind of the
content, and alert records on the ring by the rule they name. The same test checks every one
of those events and records against the model.

Some counts are put down to a cause that the boundary cannot show exactly. A hold overflow or
a hold timeout is counted under the fail mode of the group of the last START that mw_tro took,
and an interrupt counts as by timer when fewer records than ``IRQ_COUNT`` were written since
the last clear.

Results
-------

The figures below are from one run of ``scripts/ci.sh`` on a clean clone, on the development
machine with 8 cores. 104 of the 109 targets of ``make test`` passed on their coverage
builds, and the other five are listed known failures, whose data is left out. The figures merge the data of the passing runs.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines
     - Branch arms
   * - anc
     - 259 of 259 (100.0%)
     - 154 of 154 (100.0%)
   * - common
     - 144 of 144 (100.0%)
     - 86 of 86 (100.0%)
   * - csr
     - 277 of 277 (100.0%)
     - 110 of 110 (100.0%)
   * - flw
     - 1,710 of 1,740 (98.3%)
     - 678 of 686 (98.8%)
   * - hcl
     - 132 of 132 (100.0%)
     - 42 of 42 (100.0%)
   * - hif
     - 243 of 244 (99.6%)
     - 135 of 136 (99.3%)
   * - mem
     - 112 of 112 (100.0%)
     - 36 of 36 (100.0%)
   * - pbf
     - 161 of 161 (100.0%)
     - 80 of 80 (100.0%)
   * - prs
     - 426 of 428 (99.5%)
     - 144 of 146 (98.6%)
   * - rul
     - 565 of 567 (99.6%)
     - 207 of 208 (99.5%)
   * - tro
     - 993 of 998 (99.5%)
     - 317 of 320 (99.1%)
   * - vdt
     - 281 of 281 (100.0%)
     - 118 of 118 (100.0%)
   * - ver
     - 693 of 699 (99.1%)
     - 335 of 340 (98.5%)
   * - Total
     - 5,996 of 6,042 (99.2%)
     - 2,442 of 2,462 (99.2%)

Both totals meet the 90% target. Most holes are in mw_flw (``mw_flw_miss`` lines 942 to 945,
1015, 1016, 1046 to 1049, 1059, 1060, 1072 to 1074, 1088, 1154 to 1157 and 1172, ``mw_flw.v`` lines
795 to 798, ``mw_flw_lookup`` lines 630 to 632, ``mw_flw_visit`` lines 280 and 281 and a branch
of ``mw_flw_alloc`` line 237). The others are lines 315 to 317, 359, 369 and 370 of
``mw_ver_queue``, three lines of ``mw_tro_decide`` (251, and 324 and 326, the overlap arm of a
frame that wins over held entries), one line each of ``mw_tro_move`` (294) and ``mw_tro_rij``
(307), the default arms of their state machines, two of ``mw_prs`` (493, 532), one of ``mw_rul`` (477) and ``mw_rul_wb`` (102), one of
``mw_hif_mirror`` (432) and a branch of ``mw_hif_moderate`` (54). ``build/cov/report.txt``
lists them all, and the annotated sources show each point's count.

Every one of the 93 cover points of the test plan was hit in that run.
