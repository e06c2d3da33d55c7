Layout
======

We take the design through placement and routing with the stock OpenROAD flow on ASAP7, unit
by unit, from the same ``syn/config.mk`` and ``syn/constraint.sdc`` that ``make synth`` uses.
The whole design is far past 40,000 cells (129 Mbit of RAM in 18,565 macro tiles), so no unit
is laid out inside mw_top. The small units are laid out at full size and the units with large
tables at reduced parameters. ``make pnr`` runs the units below one after another and prints
the figures, and ``make pnr-<unit>`` runs one unit. It runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - Parameters
     - Note
   * - mw_csr
     - full size (``COUNTERS=104``)
     - 42,790 cells after synthesis
   * - mw_hif
     - full size
     -
   * - mw_vdt
     - ``SLOTS=1024`` (8,192 in mw_top)
     - the slot RAM stays in macro tiles
   * - mw_prs
     - ``FIFO_BYTES=4096`` (16,384 in mw_top)
     - the ingress FIFO stays in macro tiles
   * - mw_mem
     - full size
     -

The sizes are set by ``PNR_PARAMS_<unit>`` in ``syn/syn.mk``. The other seven units are each
over 200,000 um2 at full size and are not in the list yet (``known_issues.rst``).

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

The core is square, sized for 40% utilization with a 2 um margin. The placement density is
the flow's lower bound plus a fifth of the room above it (``PLACE_DENSITY_LB_ADDON``), which
gave 0.586 for mw_csr. RAM macros get a 2 um halo. Everything else is the
flow's default for asap7, run with three threads (``PNR_JOBS``) under ``nice``. Each unit has
its own build folder ``build/pnr/<unit>``, and the flow log is ``build/pnr/<unit>/flow.log``.

After the flow's ``finish`` step, ``syn/layout_report.tcl`` loads the final database with its
extracted parasitics and writes ``6_layout.rpt`` beside the flow's reports. It holds the worst
setup and hold slack of each corner and the number of signal nets with more than one pin and
no wire. ``scripts/pnr_report.py`` reads that report, the last violation count of the
detailed router's log and the cell count of synthesis, and prints one row a unit. A unit
passes with every net routed, no router DRC violation and no negative slack at either corner.
A missing report, or a report without one of these figures, fails it.

Results
-------

mw_hif has been routed to the end, and the other units have not, so ``make pnr`` still
fails. ``make pnr-mw_hif`` routes every net of mw_hif at full size, and the detailed router
leaves no DRC violation. ``pnr-check`` reads the routed database with parasitics extracted
from the routes and finds setup and hold met at both corners. mw_hif ran with the port delays
counted from a register of its own (Constraints above).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure (mw_hif, routed)
     - Value
     - Make target
   * - Worst setup slack, WC / BC
     - +88.3 / +1,133.1 ps
     - ``make pnr-mw_hif``
   * - Worst hold slack, WC / BC
     - +35.9 / +4.6 ps
     - ``make pnr-mw_hif``
   * - Cells
     - 41,669
     - ``make pnr-mw_hif``
   * - Cell area
     - 6,515 um2
     - ``make pnr-mw_hif``
   * - Unrouted nets, DRC violations
     - 0, 0
     - ``make pnr-mw_hif``
   * - Wall time
     - 74 min, of which detailed routing 55 min
     - three threads under ``nice``, beside other builds

The worst setup path at WC runs from the ``mirror_size_log2`` input into
``u_fetch.fetch_index``, next to the path that is worst in ``make synth-mw_hif``. The detailed
router left 10,937 violations after its first pass, 1,077, 548 and 16 after its three
optimization passes, and none after three passes over the remaining tiles, with 13.2 GB at
its peak. Two earlier runs of the same unit were stopped in detailed routing, the second in its
third pass with 964 violations at 40%, on a machine shared with more builds.

``make pnr-grt-<unit>`` loads a unit's global-route database, estimates parasitics from the
routes and prints the worst setup and hold slack of each corner, the cell count and the area
(``syn/grt_report.tcl``). These are estimates, not the sign-off figures of ``pnr-check``.

mw_csr ran earlier, with the port delays counted from the clock port. We stopped its detailed
routing after 66 minutes, 30% into the router's first pass, with 3,552 violations open at that
point and 12.2 GB of memory in use. The figures below were read by running the same slack
queries by hand on that run's ``5_1_grt.odb``, before ``pnr-grt`` existed, and that database is
gone.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure (mw_csr, after global routing)
     - Value
     - Note
   * - Cells after synthesis
     - 42,790
     - ``synth_stat.txt``
   * - Cell area
     - 7,535 um2
     - with 3,224 hold buffers from clock tree synthesis
   * - Worst setup slack, WC / BC
     - +1,087 / +1,577 ps
     - worst WC path is the release of ``rst_n`` into the table data register
   * - Worst hold slack, WC / BC
     - +86 / +40 ps
     -
   * - Wall time to the end of global routing
     - 55 min
     - three threads under ``nice`` on a machine loaded to 15 to 37

The slow steps were the pin access analysis of global and detailed routing. mw_csr has 1,230
ports (the table data bus alone has 512) on the edge of a core of about 128 um a side.

``make pnr-mw_mem`` placed mw_mem at full size at 41% utilization (11,712 um2 of cells) and
met timing after global routing with +60.1 ps of setup slack and +2.9 ps of hold slack. The
first pass of detailed routing took 41 minutes and 23.7 GB and left 29,505 violations, and the
run was stopped in the second pass because the machine's memory was full. mw_vdt and mw_prs
have not been laid out.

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
