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

No unit has been routed to the end yet, so ``make pnr`` fails. Only mw_csr has been run
(``make pnr-mw_csr``). It went through synthesis, placement, clock tree synthesis and global routing at
full size (104 counters), and we stopped its detailed routing after 66 minutes, 30% into the
router's first pass, with 3,552 violations open at that point and 12.2 GB of memory in use.
That is past the 8 GB we allow a layout run on the shared machine, and at that rate the routing
would have taken several more hours. The figures below are those after global routing, with
parasitics estimated from the global routes, read by running the same slack queries as
``syn/layout_report.tcl`` by hand on that run's ``5_1_grt.odb``. No make target reads them.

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
   * - Pin access in global routing
     - 23 min
     -

The slow steps were the pin access analysis of global and detailed routing. The likely cause
is the number of ports. mw_csr has 1,230 (the table data bus alone has 512), on the edge of a
core of 16,262 um2 (about 128 um a side) sized for 6,520 um2 of synthesized cells. The other
units of the list (mw_hif, mw_vdt, mw_prs and mw_mem) have not been laid out.

Gate-level checks
-----------------

The gate-level checks use the synthesized netlist of the mw_csr layout build
(``1_2_yosys.v``), because no unit has a routed netlist yet. ``make gl-top`` builds mw_top in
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
