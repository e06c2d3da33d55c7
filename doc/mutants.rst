Mutant testing
==============

We measure how well the unit tests catch real faults by planting one-line faults in the RTL
and running the test that should catch each one. The faults are listed in
``dv/mutants/table.tsv``. Every row is a deliberate test bug: ``scripts/mutants/run.sh``
plants it alone in a copy of the tree under ``build/mutants/``, and the product never carries
it, not even behind a switch. A design is never weakened so that a fault gets caught.

The table holds 30 rows, half of them in control logic. Each row gives the id, the unit, the
file and line, the old text (the exact line), the new text, the class (control or data), the
test target that should catch it (``test-<unit>``) and the operator that made the fault.

Drawing the rows
----------------

``scripts/mutants/draw.sh`` draws the lines and writes the table. The candidate lines are the
lines of ``rtl/<unit>/*.v`` that carry logic, for the twelve units (prs, hcl, flw, mem, tro,
pbf, anc, ver, rul, vdt, hif, csr), taken only from files that the unit's own file list
compiles. A line carries logic when it holds part of a continuous or procedural assignment
(``wire x = ...`` included), an ``if`` or ``case`` condition, or a case label. Declarations,
port lists, instance connections and loop headers are left out. So are lines that mention
``rst_n`` and conditions on parameters alone, because every test kills a broken reset at once
and a parameter condition is settled at elaboration.

A candidate is a control line when it is an ``if`` or ``case`` condition or a case label, or
when the signal it assigns has a control word in its name (for example ``valid``, ``ready``,
``state``, ``count``, ``ptr``, ``full``, ``empty``, ``busy``, ``done``, ``grant``, ``fire``,
``stall``, ``credit``, ``req``, ``ack``, ``head``, ``tail``, ``prod``, ``phase``). Every other candidate
is a data line.

Every unit gets at least two rows and the rest are shared in proportion to the units'
candidate counts. Within a unit the rows are split between control and data so that the table
holds 15 of each. For each unit and class, ``shuf -n`` picks the lines with
``--random-source`` set to a byte stream made from the seed (SHA-256 of the seed, the first new
id, the unit, the class and a counter), so a draw on the same tree gives the same table.

The fault of a row comes from a fixed, ordered operator list. The search starts at position
``(id - 1) mod 11`` and takes the first operator that applies to the line. A plain copy
(``a <= b;``) has none of them, so the inverted value is the fallback.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``and_or``
     - ``&&`` and ``||`` swapped
   * - ``lt_le``
     - ``<`` and ``<=`` swapped (comparison only, never the assignment)
   * - ``gt_ge``
     - ``>`` and ``>=`` swapped
   * - ``add_sub``
     - binary ``+`` and ``-`` swapped, outside bit selects and replication counts
   * - ``not_cond``
     - an ``if`` condition, or a boolean right-hand side, inverted as ``!(...)``
   * - ``const_bit``
     - ``1'b0`` and ``1'b1`` swapped
   * - ``drop_term``
     - the right operand of the first ``&&`` or ``||`` removed
   * - ``const_inc``
     - a constant one higher (one lower when it would overflow its width)
   * - ``bit_index``
     - a constant bit select ``[k]`` changed to ``[k ^ 1]``
   * - ``bitwise``
     - ``&`` and ``|`` swapped, ``^`` made ``|``
   * - ``invert_data``
     - fallback: the right-hand side inverted as ``~(...)``

The table is committed before any run. The draw is made once every unit has landed, from the
repository root::

   scripts/mutants/draw.sh

Its defaults are the table ``dv/mutants/table.tsv``, the seed ``milkweed-mutants``, 30 rows
and all twelve units. On an existing table the script only appends rows with new ids, from
lines not yet drawn (for example ``scripts/mutants/draw.sh --count 2 --min 0 hif``). A row
leaves the table only if it does not build or its line is gone.

Running the rows
----------------

``make mutants`` runs every row and ``make mutants-ci`` runs the rows of the units listed in
``dv/mutants/ci_units.txt``. A unit is added to that list in the landing where its own tests
first pass. Both targets call ``scripts/mutants/run.sh``, which runs four rows at a time
(``MUTANT_JOBS``). In a trial on a busy eight-core machine, a row took one to four minutes,
compile included, with four rows running at a time.

For each selected unit the script first runs the test in an unmodified copy. If that baseline
fails, the unit's rows are reported as not run, because a kill would mean nothing. For each
row it then copies the tree (without ``build/`` and ``.git``) to
``build/mutants/<id>/tree``, checks that the old text is still on its line, writes the new
text and runs the row's test target there with a wall-clock limit of 600 s
(``--timeout``). When the line has moved but its text is unique in the file, the fault is
planted where the text now is and the result says so.

Wrappers in front of ``verilator`` and ``timeout`` record every compile and every test run.
The wrapper adds ``-Wno-fatal``, so a lint warning caused by the fault (an operand left unused,
say) does not stop the build. ``MUTANT_LINT_FATAL=1`` turns this off. The fault is still
judged by its test only.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Outcome
     - Counts as a kill
     - Meaning
   * - killed
     - yes
     - the test failed by a check, an assertion (``Assertion failed`` in the log) or its
       cycle watchdog
   * - survived
     - no
     - the test passed
   * - no-build
     - no
     - Verilator or the C++ compile failed
   * - line-gone
     - no
     - the old text is no longer in the file
   * - timeout
     - no
     - a wall-clock limit ended the run, ours or the one in the unit's make fragment
   * - crash
     - no
     - the test binary died by a signal with no check or assertion failing
   * - error
     - no
     - make failed outside a compile or test run
   * - not-run
     - no
     - the unit's test fails without a fault

The results go to ``build/mutants/results.tsv`` with the time of each row, and the logs stay in
``build/mutants/<id>/`` (``--keep`` also keeps the copied tree). The run fails unless every
selected row is killed or waived.

``make mutants-table`` checks the table without running a row, and CI runs it. It fails when
a row's old text is no longer a line of its file, or stands on several lines none of which is
the row's own, when the table does not hold 30 live rows, when more than two rows are waived
or a waiver has no reason, and when a row listed as equivalent has no ``make
formal-mutant-<id>`` proof in ``formal/mutants``. A row whose text moved to one other line
passes with a note, because the run plants it where the text now stands. The line numbers in
the table are brought up to date by hand when the notes pile up.

Survivors and waivers
---------------------

A survivor gets a new test that kills it, or is proved equivalent to the original design with
eqy, mcy or an SBY miter. At most two rows may be waived, each listed in
``dv/mutants/waived.tsv`` with its id and a reason.

An equivalence proof takes the lines around the row and the readers of the changed register
into a small fragment (``formal/mutants/row<id>/frag_gold.v``), with whatever feeds them as
shared inputs. ``scripts/mutants/frag_gate.py`` applies the row's old and new text from the
table to that fragment, so the mutant side is never written by hand, and an SBY miter asserts
that every output agrees in every cycle after reset. ``make formal-mutants`` runs all of them
(``make formal-mutant-<id>`` one), unbounded with abc pdr, in about 30 s of CPU time. We
checked the miters of rows 15, 22 and 33 once by planting a second, observable change in the
mutant side (for row 33 a reset value of 1 for ``egr_hold`` as well), and each failed as it
should.

Results
-------

The table was drawn once, with every unit landed, and committed before its first run
(``make mutants``). Of the 30 rows, 27 are killed: 11 by a scoreboard check, most others by a
bound assertion and one by a testbench's cycle watchdog. Row 7 (mw_flw) survived the first
run, and the ``insert-burst`` run of ``test-flw`` was added for it. It measures 12 new flows
against a bound of 960 cycles that follows from misses having to overlap, and it now kills
the row. Three rows of that run survive and are proved equivalent, and so is row 33 of a
later draw:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Proof
     - Reason
   * - 8
     - ``make formal-mutant-8``
     - ``dir_first`` in mw_flw_write is read only while the write-back flag of its tag is set.
       The dropped term changes it only in a cycle whose B response clears that flag, and the
       next write-back issue rewrites it.
   * - 15
     - ``make formal-mutant-15``
     - A reset value of ``b_phase`` in mw_anc_bloom. The shipped build has no reader of it, and
       a phased build reloads it every cycle and reads it only with ``b_valid``, which resets
       to 0. The proof covers 32 replicas (the shipped build), 8 and 1.
   * - 22
     - ``make formal-mutant-22``
     - A reset value of ``stage_done_handler`` in mw_rul. mw_flw reads it only with
       ``stage_done_valid``, which resets to 0, and it is reloaded every cycle. The fragment
       takes in the ``stage_busy`` flags of mw_flw_miss, its only reader.
   * - 33
     - ``make formal-mutant-33``
     - A reset value of ``egr_hold_drop`` in mw_vdt_egress. It is reloaded every cycle and
       read only while ``egr_hold`` is set, and ``egr_hold`` resets to 0. The fragment holds
       the whole free-port choice, with the sent FIFO's head, the drop request and the free
       port's ready as inputs.

``dv/mutants/equivalent.tsv`` lists these rows with their make targets, and
``make mutants-ci`` fails on any other row that is not killed.

Four rows have left the table because their old text is no longer one line of its file:
row 27 (mw_hif, rewritten for the mirror ring), rows 12 (mw_tro) and 24 (mw_vdt), whose
text now stands on two lines each, so that the run cannot tell which one the row meant, and
row 7 (mw_flw), whose insert condition now also takes the aging write. Later draws of one row
each added rows 31 (mw_hif), 32 (mw_tro), 33 (mw_vdt) and 34 (mw_flw), for example
``scripts/mutants/draw.sh --count 1 --min 1 hif``, so the table still holds 30 rows. Row 34
is killed by a bound assertion in ``test-flw``. Row 6 (mw_flw) names ``mw_flw_sched.v``,
where its line went unchanged when the handler scheduler left ``mw_flw_miss.v``, so its file
and line were updated and the row kept. Row 20
(mw_ver) first crashed ``test-ver``, whose testbench read the evicted chain slice of a slot
whose EVICT the fault had stopped; the testbench now reports that as an error, and the row is
killed by its cycle watchdog.

The lines of twelve rows moved with later changes to their files (rows 3, 8, 11, 18, 20, 22,
23, 25, 26, 28, 29 and 30), and their line numbers were updated to where the same text now
stands. The four rows that left the table and the four that replaced them changed the split
of the live rows to 17 control and 13 data, against 15 of each in the first draw, because the
later draws of one row each all landed on control lines.

Rows 32 and 33 survived their first run. Row 33 is now proved equivalent (above). Row 32 is
the one waived row (``dv/mutants/waived.tsv``): it only delays mw_tro's move engine by one
cycle after each cell free, which no check observes. A bound on the move rate, measured at the
top level, could kill it.
