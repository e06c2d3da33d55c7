Layout
======

We take the design through placement and routing with the stock OpenROAD flow on ASAP7, unit
by unit, from the same ``syn/config.mk`` and ``syn/constraint.sdc`` that ``make synth`` uses.
The whole design is far past 40,000 cells (129 Mbit of RAM in 18,565 macro tiles), so no unit
is laid out inside mw_top. ``make pnr`` takes all twelve units and prints one row a unit, and
``make pnr-<unit>`` runs one unit. It runs outside CI.

mw_hif and mw_csr are laid out at full size. Every other unit is past 40,000 cells at full
size and is laid out with smaller tables or fewer copies (``PNR_PARAMS_<unit>`` in
``syn/syn.mk``). Each reduced unit keeps every one of its modules, so its paths keep their
shape. Most units stay far past 40,000 cells even so, because their datapaths are fixed by
the 512-bit stream and do not shrink with any parameter.

.. list-table::
   :header-rows: 1
   :widths: 12 40 16 16 16

   * - Unit
     - Parameters in layout
     - Cells at full size
     - Cells in layout
     - Fixed part that keeps it large
   * - mw_mem
     - ``WRITES_MAX=8 FLW_RBUF_BEATS=64 TRO_RBUF_BEATS=72``
     - 86,626
     - 25,001
     -
   * - mw_hif
     - full size
     - 41,669
     - 41,669
     -
   * - mw_csr
     - full size
     - 42,603
     - 42,603
     -
   * - mw_vdt
     - ``SLOTS=1024``
     - 65,261
     - 60,141
     - three-cell egress buffer
   * - mw_pbf
     - ``CELLS=512``
     - 119,649
     - 63,263
     - four 2,057-bit read responses
   * - mw_prs
     - ``FIFO_BYTES=4096``
     - 105,840
     - 106,395
     - parser datapath
   * - mw_tro
     - ``SLOTS=1024 HELD_FLOWS=1024``
     - 190,324
     - 141,450
     - stage-2 slice compares
   * - mw_flw
     - ``SLOTS=1024 HANDLERS=16 PARK_ENTRIES=64 PENDING_EVICTS=16 STASH_ENTRIES=32``
     - not counted
     - 202,063
     - set compare, output FIFO
   * - mw_anc
     - ``SLOTS=1024 REPLICAS=2``
     - not counted
     - 251,955
     - 96 window hashes, cell FIFO
   * - mw_rul
     - ``SLOTS=32 CONTENTS=256 RULES=1024 LISTS=512 MOD_BLOCKS=256 BUCKETS=256 GROUPS=256``
     - not counted
     - not counted
     - modifier stage, 416,029 gates before mapping
   * - mw_hcl
     - ``GROUPS=2``
     - 3.37 million
     - 468,968
     - 207,264 cells a group
   * - mw_ver
     - ``SLOTS=1024 NODES=1024 QUALS=1024``
     - about 1.2 million
     - 348,371
     - candidate queue, root index

The counts are the ``synth_stat.txt`` totals of the flow's synthesis step with the layout's
settings, the first step of ``make pnr-place-<unit>``, run on its own. Those of mw_anc,
mw_hcl and mw_ver come from a hierarchical run of the same step, and the full-size mw_hcl
count from ``make synth``. Synthesis of mw_flw at full size and of mw_rul at any size ran past
40 minutes in ABC and was stopped, so they have no count. The modifier stage of mw_rul alone
gave 416,029 generic gates in Yosys before mapping.

Constraints
-----------

The clock is 2.5 ns at both corners. Every port except the clock has a minimum and a maximum
delay against it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Ports
     - Delay (ps)
     - Meaning
   * - Inputs, maximum
     - 500
     - Data arrives at most 500 ps after the edge (setup)
   * - Inputs, minimum
     - 50
     - Data changes no earlier than 50 ps after the edge (hold)
   * - Outputs, maximum
     - 500
     - The receiver needs data 500 ps before the next edge (setup)
   * - Outputs, minimum
     - -50
     - The receiver needs data held 50 ps after the edge (hold)

In layout every delay counts from the clock at one of the unit's own registers (the first of
``all_registers -clock_pins``, given as ``-reference_pin``), not from the clock port. The units
on either side of a port sit on the same clock tree and see the edge about as late as we do,
so their data changes about one insertion delay after the edge at the port. Counted from the
port, the 50 ps minimum failed hold by that whole delay. In mw_hif the tree's insertion delay
is 310 to 430 ps at WC and 190 to 290 ps at BC, and the first run found 6,705 hold violations of
up to 324 ps after clock tree synthesis, inserted 9,042 hold buffers and stopped at the
resizer's buffer limit. With the reference pin the same netlist had 48 hold violations. The
skew between the reference register and the others (about 90 ps) is left to the hold repair.
Synthesis does not set ``MW_LAYOUT`` and keeps the port as its reference.

``rst_n`` has the input delays in layout, so its release is timed as recovery and removal at
every flop. Synthesis keeps it as a false path, because the reset tree is only buffered in
placement. The SDC tells the two apart by ``MW_LAYOUT``, which ``make pnr`` sets. Synthesis
times setup only, so its figures do not depend on the minimum delays.

The corners are the platform's WC (slow, SS libraries) and BC (fast, FF libraries), set by
``CORNERS = WC BC``, and setup and hold are both checked at both corners. The final timing
uses parasitics extracted by OpenRCX from the routed layout.

Floorplan and flow
------------------

The core is square with a 2 um margin, sized for 40% utilization unless ``PNR_VARS_<unit>``
says otherwise. mw_mem has 4,719 port bits on 3,400 um2 of cells, so its core is sized for its
pins at 12% (a die of 173 um a side, about 0.14 um of edge a pin), and mw_vdt with 5,469 port
bits at 7%. mw_csr and mw_prs are sized at 25%. The placement
density is the flow's lower bound plus a fifth of the room above it
(``PLACE_DENSITY_LB_ADDON``). RAM macros get a 2 um halo. Everything else is the flow's
default for asap7, run under ``nice``. Each unit has its own build folder
``build/pnr/<unit>``.

``make pnr`` runs in two steps. ``make pnr-place-<unit>`` takes a unit through synthesis,
floorplan, placement, clock tree and global routing (log ``place.log``), and ``make pnr``
runs three of these at once (``PNR_PARALLEL``), sharing the eight threads of ``PNR_JOBS``.
Then ``make pnr-<unit>`` finishes each unit in turn with all eight threads (log
``flow.log``), from where its build folder left it. Detailed routing runs one unit at a time
because the router's memory grows quickly in its first pass. On mw_hif it reached 5.0 GB at
10% of the first pass, 13 GB at the end of it and 15.1 GB later, and on mw_mem with a core of
341 um 12.6 GB at 10%, so two units at once do not fit in the machine's 24 GB. Each of the two steps of a
unit is stopped after ``PNR_HOURS`` (4) hours and then fails.

After the flow's ``finish`` step, ``syn/layout_report.tcl`` loads the final database with its
extracted parasitics and writes ``6_layout.rpt`` beside the flow's reports. It holds the worst
setup and hold slack of each corner and the number of signal nets with more than one pin and
no wire. ``scripts/pnr_report.py`` reads that report, the last violation count of the
detailed router's log and the cell count of synthesis, and prints one row a unit. A unit
passes with every net routed, no router DRC violation and no negative slack at either corner.
A missing report, or a report without one of these figures, fails it.

Results
-------

``make pnr`` does not pass. No unit has been routed to the end on the current design. mw_pbf
was stopped in global routing to free memory, and the units from mw_tro down in the table
above have not been placed. The figures below are from
``make pnr-grt-<unit>``, which loads a unit's global-route database with the settings of
``syn/syn.mk``, estimates parasitics from the global routes and reports the worst slack of
each corner, the instance count (with buffers, fill and tap cells) and the cell area. They
are estimates, not the sign-off figures of ``pnr-check``.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 14 12 12 24

   * - Unit
     - Die side (um)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Instances
     - Area (um2)
     - Detailed routing
   * - mw_mem
     - 173
     - +553 / +1,240
     - +41 / +6
     - 30,746
     - 3,812
     - ran out of memory in its first pass
   * - mw_hif
     - 128
     - +47 / +1,064
     - +47 / +5
     - 45,235
     - 6,515
     - 7 violations left when it ran out of memory
   * - mw_csr
     - 165
     - +1,067 / +1,500
     - +32 / +12
     - 55,904
     - 7,370
     - ran out of memory in its first pass
   * - mw_vdt
     - 406
     - +744 / +1,243
     - +10 / +2
     - 81,554
     - 12,684
     - not run
   * - mw_prs
     - 271
     - +797 / +1,324
     - +18 / +18
     - 115,586
     - 18,846
     - not run

Every one of these meets setup and hold at both corners after global routing. The global
router left no overflow on any layer in mw_csr, mw_mem and mw_prs. The step to the end of
global routing took 11 minutes (mw_csr, mw_mem), 29 minutes (mw_hif), 47 minutes (mw_prs) and
61 minutes (mw_vdt), on two threads beside other builds.

The detailed router is what stops ``make pnr`` on this machine. On mw_hif it left 10,937
violations after its first pass, then 1,077, 548 and 7, and its process was killed by the
kernel for lack of memory in the stubborn-tile pass after 81 minutes, at a peak of 15.1 GB,
while a 10.7 GB compile ran beside it. mw_csr was killed twice in its first pass, at 12.0 and
10.2 GB, with 0 violations found up to that point. mw_mem with a core of 341 um (3%
utilization) reached 12.6 GB at 10% of its first pass and was stopped. At 12% it reached 70% of
its first pass with 3,478 violations open at 15.0 GB in 8 minutes, and was then killed for lack
of memory at 16.2 GB beside other builds. mw_hif was routed to the end once before, on the design
before the held-copy definitions were added to ``rtl/include``, with every net routed, no
violation and setup +88.3 / +1,133.1 ps and hold +35.9 / +4.6 ps at WC / BC, in 74 minutes at
a peak of 13.2 GB. That run has not been repeated to the end.

mw_pbf, mw_tro, mw_flw, mw_anc, mw_rul, mw_hcl and mw_ver are between 63,000 and 470,000
cells even at their reduced sizes, and several hold a single module past 40,000 cells that no
parameter shrinks (``mw_pbf_rd``, ``mw_ver_queue``, ``mw_rul_mod``, ``mw_rul_work``,
``mw_prs_parse``, ``mw_anc_bloom``). Laying them out needs either a machine with more memory
for the detailed router or a hierarchical flow that hardens such modules as blocks, and
neither has been done.

mw_csr ran earlier with the port delays counted from the clock port and a 128 um core. Its
detailed routing was then stopped after 66 minutes, 30% into the first pass, with 3,552
violations open and 12.2 GB in use.

Gate-level checks
-----------------

The gate-level checks use the synthesized netlist of the mw_csr layout build
(``1_2_yosys.v``), not a routed one. ``make gl-top`` builds mw_top in
Verilator with that netlist in place of ``rtl/csr`` and without the mw_csr checker, which
reads signals inside the unit. The combinational cells come from the platform's Verilog
models, and the flops from the flow's ``dff.v`` and from ``syn/gl_cells.v`` (the flop with
asynchronous set and reset), not from the table models of the platform's sequential library.
With the table models the smoke test stopped at its cycle watchdog, and with these it passes.
The run is the smoke test of ``make test-top-smoke``, with the same seed, rules and frames.

``make gl-reset`` writes a testbench for the netlist from its port list
(``scripts/gl_reset_tb.py``) and runs it in Icarus with the platform's cell models
(``*RVT*.v`` and ``empty.v``). Every flop starts unknown, ``rst_n`` is low from time zero for
16 cycles with all other inputs at zero, and every output must be known from the last reset
cycle on for 32 cycles. The same testbench with ``rst_n`` held high reports 1,248 unknown
output samples, so the check sees a netlist that does not reset.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Make target
     - Result
     - Run
   * - ``make gl-top``
     - pass
     - 924 frames (885 passed), 41 alerts and 196 match events, checked against the model
       as in ``make test-top-smoke``
   * - ``make gl-reset``
     - pass
     - every output of mw_csr known for 32 cycles from the last reset cycle
