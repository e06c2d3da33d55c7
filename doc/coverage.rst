Coverage
========

``make coverage`` measures which lines and branches of the RTL the tests reach, and counts
the cover points of the test plan. It runs every Verilator unit test and every top-level test
of ``make test`` again on coverage builds of their own in ``build/cov``, with the same seeds
and options, through the tests' own make targets. The target is 90% of the lines and 90% of
the branches of ``rtl/``, with every exclusion given a reason, and every cover point hit.

How it works
------------

Each test target is run as ``make <target>`` with its build folder moved into ``build/cov``
(``FLW_BUILD``, ``TOP_BUILD`` and so on) and Verilator called with ``--coverage-line
--coverage-user``. Verilator 5.052 counts every block of statements (a line point) and every
arm of an ``if``, ``else`` and ``?:`` (a branch point) with ``--coverage-line``, and every
``cover property`` with ``--coverage-user``. Toggle coverage is off. The top level is built
once and shared by the top-level tests. It is built with ``-j 2`` (``COV_TOP_JOBS``), and the
tests run two at a time (``COV_JOBS``).

The test programs do not write coverage data themselves, so the coverage builds add
``dv/cov/mw_cov_dump.sv``, bound to the top module of each build, whose ``final`` block writes
the data to ``build/cov/data/<target>``. Three unit tests (``test-tro``, ``test-vdt`` and
``test-rul``) never called ``final``, so they call it in coverage builds only
(``#if VM_COVERAGE``). Nothing else in the tests changes.

``dv/cov/cov_report.py`` merges the data of the passing runs with ``verilator_coverage``
into ``build/cov/merged`` (``coverage.dat``, an lcov ``coverage.info`` and annotated sources
in ``annotate/``) and writes ``build/cov/report.txt``. A run that fails is listed with its
result and its data is left out of the figures. ``make coverage`` fails when a run fails that
``dv/known_failures.txt`` does not list, when either total is under 90%, when an exclusion is
stale, and when a cover point is missed or has no counted event. ``make coverage-report``
repeats the report alone on the data of the last run.

The figures count points of ``rtl/`` only, merged over instances and builds. A line counts as
covered when every line or branch point whose statements include it was reached in some run,
and a branch arm when it was taken in some run. The unit is the folder under ``rtl/``. Holes are runs of missed lines
and branch arms in one file with no covered line between them, largest first.

Exclusions
----------

``dv/cov/exclusions.tsv`` lists lines or branch lines taken out of the figures, each with the
line's text and a reason. A row whose line no longer holds that text fails the report, and so
does a row without a reason. Exclusions are for lines that no correct stimulus can reach,
never for reaching the target.

Cover points
------------

The cover points of the test plan (``test_plan.rst``, "Cover points") are listed in
``dv/cov/cover_points.tsv`` with the counted event of each. Most are cover properties of
``dv/sva/mw_cover_chk.sv``. The module ``mw_cover_chk`` is bound to mw_top and counts records
and event pulses between the units, so it counts only in the top-level runs, because a unit
test drives those boundaries itself and would count its own stimulus. The modules bound to
mw_prs, mw_flw, mw_tro and mw_hif count what those units put out, in the unit tests too. The
coverage builds of the unit tests add the file for them. The parse shapes are counts that
``test-prs`` prints after ``cover:``.

Results
-------

The figures below are from one run of ``make coverage`` on the development machine with 8
cores, shared with other builds. The run took 2,410 s of wall time, of which the top-level
coverage build took 1,025 s (an earlier run took 2,254 s and 828 s). Every unit test and every
top-level test of ``make test`` passed on its coverage build except the four listed in
``dv/known_failures.txt`` (``test-top-smoke``, ``test-top-mix``, ``test-top-aging-held`` and
``test-top-churn``), which failed as listed there and whose data is left out. The tests
outside ``make test`` (``test-flw-full``, ``test-top-fullset``, ``test-top-held-pool``,
``test-top-missrate``, ``test-top-dr5``) were not run.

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
     - 272 of 272 (100.0%)
     - 112 of 112 (100.0%)
   * - flw
     - 1,424 of 1,455 (97.9%)
     - 550 of 560 (98.2%)
   * - hcl
     - 132 of 132 (100.0%)
     - 42 of 42 (100.0%)
   * - hif
     - 223 of 224 (99.6%)
     - 107 of 108 (99.1%)
   * - mem
     - 112 of 112 (100.0%)
     - 36 of 36 (100.0%)
   * - pbf
     - 161 of 161 (100.0%)
     - 80 of 80 (100.0%)
   * - prs
     - 422 of 424 (99.5%)
     - 140 of 142 (98.6%)
   * - rul
     - 514 of 516 (99.6%)
     - 193 of 194 (99.5%)
   * - tro
     - 555 of 559 (99.3%)
     - 207 of 208 (99.5%)
   * - vdt
     - 261 of 261 (100.0%)
     - 110 of 110 (100.0%)
   * - ver
     - 668 of 668 (100.0%)
     - 308 of 308 (100.0%)
   * - Total
     - 5,147 of 5,187 (99.2%)
     - 2,125 of 2,140 (99.3%)

Both totals meet the 90% target. The three exclusions are the constant functions of
``mw_crc``, ``mw_ram_1rw`` and ``mw_ram_1r1w`` (65 lines), which Verilator evaluates while it
elaborates the localparams that call them, so no simulation ever runs them. Files with only
continuous assignments and instances carry no points (``mw_top.v``, ``mw_anc_hash.v``), and
neither do the include files of constants.

Nearly every hole is in ``mw_flw_miss``. The five largest are the handler's FLUSH of a flow
held in the stash (lines 1090 to 1095, with the stash bucket selects at 793, 799 and 1065), a
FLUSH after a DRAM error (1183 to 1186 and 1284 to 1287), a stash insert that finds the stash
lost (1202 to 1204) and a move-back that finds no freed way (1158 to 1160). The others are the
write-back of an aged flow kept for its held segments (``mw_flw_miss`` 1344, ``mw_flw_write``
415), the phase register's ``default`` arm (``mw_flw_miss`` 1218), two arms of ``mw_tro_held``,
``mw_tro_move`` and ``mw_tro_rij``, two of ``mw_prs`` (456, 495), one of ``mw_rul`` (465) and
``mw_rul_wb`` (102), and one each of ``mw_hif_mirror`` (336) and ``mw_hif_moderate`` (49).
``build/cov/report.txt`` lists them all, and the annotated sources show each point's count.

Of the 85 cover points, the 71 with a counted event were all hit. The other 14 have none yet,
so ``make coverage`` fails:

* flow: a hand-over;
* ordering: a held copy cut and one overtaken;
* scan: a full candidate queue;
* match: case-sensitive and case-insensitive strings, a string of 1,024 bytes, shared
  prefixes;
* rules: 0 and 8 contents, a header-only rule;
* mirror: a copy of each mirrored verdict row, a buffer of 0 bytes, a reset at each step of a
  copy.

None of these shows on a unit boundary or in an event counter. The match and rule points
depend on the table contents behind a content or rule number, so they are best counted by the
tests that build the tables. The others need a signal inside a unit.

Some counts are put down to a cause that the boundary cannot show exactly. A hold overflow or
a hold timeout is counted under the fail mode of the group of the last START that mw_tro took,
and an interrupt counts as by timer when fewer records than ``IRQ_COUNT`` were written since
the last clear.
