# Milkweed-DPI

Milkweed-DPI is an inline deep packet inspection block for a 100 Gb/s Ethernet path, written in
Verilog-2005. It sits between a 100GbE MAC and a switch, keeps up to 4M TCP and UDP flows with
their context in DRAM, scans each flow's reassembled byte stream for up to 16,384 content strings,
and applies up to 32,768 header-and-content rules before each packet leaves. It runs on one clock
near 400 MHz with ASAP7 as the reference flow.

```
              +---------------------- re-injected frames <----------------------------+
              v                                                                        |
 s_axis -> mw_prs -> mw_hcl -> mw_flw -> mw_tro -> mw_anc -> mw_ver -> mw_rul -> mw_vdt -> m_axis
   512b       |        header    | ^     TCP       | Bloom     exact    rules     |  |   512b
              v        rules     | |     order     | anchors   verify   sets      |  v
            mw_pbf <-------------|-|---------------+------------------------------+  mw_hif -> m_axi_host
         1 MiB cells             v |                                                 alert ring, irq
                               mw_mem -> m_axi_dram (flow table, contexts, matched sets)
 s_axil -> mw_csr: registers, table writes, 64-bit event counters
```

The design is described in `doc/spec.rst`, and everything seen at the ports and registers is in
`doc/interface.rst`. `doc/design_review.rst` keeps the faults found in the plan and their fixes,
`doc/flow_protocol.rst` the flow-cache protocol and its Murphi runs, `doc/test_plan.rst` the
tests and `doc/known_issues.rst` what is missing or failing. `sw/include/mw_regs.h` is the
register header for software.

## Features

Each of these runs in mw_top and is exercised by a top-level test against the reference model,
unless the line says otherwise.

- Parsing of Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with up to three
  extension headers, TCP and UDP, with flow key, both flow hashes and frame error checks (mw_prs).
- 4,096 header rules in 16 groups with a pipelined interval search per field, the first 16
  matching header IDs and header-only actions (mw_hcl).
- A context cache of 8,192 slots with 64 miss handlers, a park buffer with a shared wait list,
  admission by park credit alone, a two-choice DRAM flow table with a stash, eviction and
  write-back, the directory sweep after start, aging of idle and closed flows at a programmed
  rate with move-back of stash flows into the ways it frees, one-step relocation of a
  resident to its other bucket once the stash is full, and the FLUSH lookup by flow index
  that answers mw_tro's hold-timeout requests (mw_flw). Relocation and move-back run in the
  mw_flw unit tests (`make test-flw-relocate`) and at the top on a build with 64 slots and a
  4-entry stash (`make test-top-relocate`).
- TCP sequence tracking with trimming of retransmissions, up to four held segments a flow
  moved to DRAM, drains with a deferred queue, re-injection in sequence order, the hold
  timeout and fail modes for the overflow cases (mw_tro), with draining flows and the
  in-flight victim guard in mw_flw. `make test-top-held`, `-held-park`, `-held-reset`,
  `-held-overlap`, `-held-evict`, `-held-timeout`, `-flush-race`, `-flush-stash` and `-ooo`
  (with the tshark cross-check of reassembly) pass, and `make test-top-held-pool` fills the
  pool of held segments outside `make test`. A drain that finds all four drain entries taken
  is owed and starts at a later good END or at the hold timeout. A resend that runs into a held
  segment is scanned up to it and held behind it, and one with new bytes on both sides of a
  held segment is scanned in two passes, so that the held copy wins, the new bytes are
  scanned in order, and the frame leaves only after the held copy's verdict, with the
  verdicts of both passes (`make test-top-hs7`, `-split-verdict`, `-split-wait`,
  `-tail-hold`, `-split-carry`). A copy whose new bytes all lie in held segments is dropped
  (`make test-top-heldcopy-beyond`, `-heldcopy-owed`). Every pass of a split frame, and the
  held frames between its passes, are decided under the rule version of its first pass, also
  across a swap (`make test-top-split-swap`). Re-injection streams each held frame to the
  parser as its DRAM read arrives, once its header beats are in. A held frame whose hold move
  or re-injection read gets a DRAM error response is dropped and counted, before the parser
  when the error is on the move or the header beats and at its END otherwise, its drain goes
  on, and the sender's resend is scanned in order (`make test-top-held-read-err`,
  `-held-read-late`, `-held-write-err`, `-split-copy-lost`). The cases these rules do not
  cover are in the known issues. Re-injection is not held to the spare half of ingress, so a
  drain under 64-byte frames at line rate back-pressures ingress (`make test-top-drain-rate`,
  a known failure). On the input of `make test-top-drain-stall` ingress is not stalled, and
  the drain waits until the burst of 64-byte frames ends.
- Scanning of 32 bytes a cycle through Bloom filters for 4-, 8- and 16-byte anchors (mw_anc),
  exact verification against a prefix tree of fragments with up to 256 children a node and
  case twins from 4 bytes (mw_ver), and up to 4 pending chains a flow, so that strings are
  found across segment boundaries and across eviction.
- Rule checks against the flow's matched-content set at one check a cycle, positional
  modifiers (offset, depth, distance, within) over every occurrence, rule lists of any length,
  and shared-content groups filtered by the flow's header matches (mw_rul).
- Verdicts, drops with one counted reason each, egress in stream order and alert records
  (mw_vdt), the alert ring with interrupt moderation (mw_hif), registers, table writes, the
  epoch swap with its drain status and interrupt, and 64-bit event counters read atomically
  (mw_csr), the packet buffer (mw_pbf) and the DRAM port (mw_mem).
- Mirroring of frames to the host mirror ring with its own interrupt moderation (mw_vdt,
  mw_hif). Descriptors are read ahead in bursts, so copies do not wait for the host's read
  latency. Tested at the top by `make test-top-mirror` and the other `test-top-mirror-*`
  targets.

`doc/known_issues.rst` lists every failing test and every feature that is not built.

## Measured results

Top-level figures come from the Verilator harness on the full-size design with fixed seeds, and
each make target prints them as `RESULT <name> <value> <unit>`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line rate, 64-byte frames, contexts hit, full set of `test-top-fullset` loaded (16,384 strings, 32,768 rules), random payload | 148.8 Mpps, no ingress backpressure | 148.8 Mpps, no `s_axis_tready` stall in 3,000 frames (1,213 candidates and 2 matches in the 6,340 frames of the four runs) | `make test-top-linerate` |
| Line rate, 64- to 73-byte frames, full set loaded | line rate, no backpressure | 141.2 Mpps (line rate for the mix), no stall in 3,000 frames | `make test-top-linerate` |
| Line rate, 1,518- and 9,000-byte frames, full set loaded | line rate, no backpressure | 8.14 and 1.404 Mpps, no stall | `make test-top-linerate` |
| Verdict latency, in order, context hit, MAC at line rate, full set loaded | 256 cycles | 98 cycles at most | `make test-top-latency` |
| The same line-rate and latency runs with no rule loaded | as above | 148.8, 141.2, 8.14 and 1.404 Mpps with no stall, 92 cycles at most | `make test-top-linerate-norules`, `make test-top-latency-norules` |
| Drain of four held 9,000-byte frames under 64-byte frames at line rate (three strings and six rules loaded) | no ingress backpressure | missed: `s_axis_tready` low for 552 of the drain's 1,763 cycles, re-injection at 45.0 bytes a cycle against the spare 32 | `make test-top-drain-rate` |
| Drain of four held 9,000-byte frames under 900 frames of 60 bytes (64 with the FCS) at line rate, every context hit, one pass rule | no ingress backpressure | no `s_axis_tready` stall, on both cache sizes; the drain waits for the burst to end, and its last held frame leaves 869 cycles after the last MAC frame | `make test-top-drain-stall`, `-drain-stall-small` |
| False candidates, random payload, 16,384 strings' Bloom filters loaded | 0.08 a cycle | 0.046 a cycle | `make test-top-false` |
| Rule checks of a content shared by 135 rules on one header rule | at most 16 | 11 (1 index read, 9 group lines, 1 full check) | `make test-top-shared135` |
| 16,384 strings and 32,768 rules loaded, 671 generated frames of 40 flows, every event, verdict, egress frame and alert against the model | no difference | no difference: every string loads (34,832 nodes), 585 events and every verdict, frame and alert agree | `make test-top-fullset` |
| Table load through AXI4-Lite, 18,247 entries (54,722 register writes) | none | 3.00 cycles a register write, 164,166 cycles | `make test-top-tableload` |
| Same image on the table write bus, every RAM word compared with the AXI4-Lite load | no difference | 54,744 cycles, 5,404,128 words in 1,187 RAMs equal | `make test-top-tableload` |
| 256-byte frames, 1M flows in DRAM, every frame a miss, DRAM 400 ns at 70%, no rule loaded | 45.3 Mpps, no ingress backpressure | missed: 41.1 Mpps, 31,534 stall cycles in 77,814; 12.6 GB/s of DRAM; mw_anc's one item a cycle is the limit | `make test-top-missrate` |
| 8,192 cached flows, every 64-byte frame completing a two-content alert rule (DR-5) | line rate, no backpressure, verdict within 256 cycles | missed: 138.5 Mpps, 10,521 stall cycles, 996 cycles at most | `make test-top-dr5` |
| One TCP flow of 64-byte frames at line rate with two strings loaded, no match, a match in each frame, a string open across every boundary | line rate, no backpressure (the third phase is only reported) | no match: 148.8 Mpps, no stall. Missed with a match in each frame: 28.0 Mpps, 39,158 stall cycles. A string open at every boundary: 26.4 Mpps, 41,835 stall cycles (3,000 frames a phase) | `make test-top-oneflow` |
| One flow with 1,000 occurrences of a positional content and 40 single-content matches | no set overflow | no set overflow, 1,041 content events as the model finds them | `make test-top-setcap` |
| Distance, within, offset and depth across the 4 GiB wrap of the stream offset | every rule as the model decides | every event, match and alert as the model decides, 10 events and 4 alerts (`make test-top-wrapfix`: flows of 2.5 GiB and a packet across 2^32, 7 events and 3 alerts) | `make test-top-wrap` |
| Five "/cgi-bin/..." strings of one anchor, requests split after "/cgi-bin/" (DR-7) | no chain overflow | no chain overflow, 12 events as the model finds them | `make test-top-dr7split` |
| 64-byte frames each completing a content of 16 rules (DR-10) | none (limit of the specification, about a sixth of line rate) | 26.4 Mpps, 15.7 rule checks a frame | `make test-top-dr10` |
| RTL table fill at load one half, 2,048 flows in 1,024 buckets (DR-3) | no table-full event | 0 table-full events, no stash entry | `make test-top-dr3` |
| Flows at 4M filled with two choices and a 256-flow stash (C++ table run) | no table-full event | 0 table-full events, 56 stash entries | `make test-dr3` |
| 4M flows replaced oldest first, 8M replacements, stash flows moved back and residents relocated once the stash is full (C++ table run of the specified algorithm) | no table-full event | 0 table-full events (11,806 relocations; move-back alone gives 11,298) | `make test-churn` |
| False candidates a cycle, 16,384 strings, random payload (model of the Bloom stage) | at most 0.08 | 0.048 | `make test-dr13-model` |
| Every frame mirrored to the host ring, 64- and 1,518-byte frames, host answering in 20 cycles | line rate, no backpressure | 148.8 and 8.1 Mpps, no `s_axis_tready` stall | `make test-top-mirror-rate` |
| One flow in four mirrored, 64- and 1,518-byte frames, host reads and writes answered after 1 us | line rate, no backpressure, no copy dropped while descriptors are posted | 148.8 and 8.1 Mpps, no stall, 1,000 of 1,000 and 125 of 125 mirror verdicts copied | `make test-top-mirror-latency` |
| Every frame mirrored, 64- and 1,518-byte frames, host reads and writes answered after 1 us | line rate, no backpressure | 148.8 and 8.1 Mpps, no stall, 33.8% and 78.2% of mirror verdicts copied (the rest dropped and counted) | `make test-top-mirror-latency` |
| mw_flw back-to-back hits | one packet every 2 cycles | 2.000 cycles a packet | `make test-flw` |
| mw_pbf writes of 64- to 73-byte frames | one frame every 2.69 cycles | 2.00 cycles a frame | `make test-pbf` |
| mw_ver, 6-byte packets each holding a string, 16 flows in turn | one packet every 2.69 cycles | 2.62, 2.73 and 2.69 cycles a packet with seeds 1 to 3 | `make test-ver` |
| mw_ver, 6-byte packets of one flow, each holding a string | one packet every 2.69 cycles | missed: 16.11, 16.16 and 16.23 cycles a packet with seeds 1 to 3 | `make test-ver` |
| mw_rul checks with 16-rule content events | one check a cycle | 0.998 checks a cycle | `make test-rul` |
| mw_vdt egress of 1,518-byte frames | 64 bytes a cycle | 1.000 beats a cycle | `make test-vdt` |
| mw_hif alert records, a record offered every cycle, host answering writes after 60 cycles | one record every 2.69 cycles | 2.00 cycles a record | `make test-hif` |

The miss-rate and DR-5 runs are outside `make test` because each takes several minutes, and
they run on a build without coverage (`make test-top-missrate COVERAGE=0`). Each figure comes
from one run on this tree.

`test-top-linerate` and `test-top-latency` load the full set on the table write bus as
`test-top-fullset` does, and are outside `make test` for the same reason. On a build without
coverage each run took 4 to 9 minutes of wall time and about 3 minutes of CPU time (two runs
of each on the loaded development machine), most of it in the load of 626,691 cycles, and the
coverage counters make a run about three times slower. `make test` runs the same traffic with no rule loaded (the `-norules` targets),
where no candidate reaches mw_ver or mw_rul.

The full-set run is outside `make test` too. Its image holds 208,896 entries, which through
AXI4-Lite would take 1,073,674 register writes, or 3.2 million cycles at 3 cycles each. The
full-size model simulated 1,400 to 3,800 cycles a second in three runs on the development
machine under the load of other builds (`test-top-tableload` prints the rate), so that load
alone would take 14 to 38 minutes. The test therefore puts the entries on mw_csr's table write
bus from the harness, one every 3 cycles. In the last run (`make test-top-fullset COVERAGE=0`)
the 626,695 cycles of the load took 177 s.
`test-top-tableload` checks that both ways leave the RAMs the same, and
`doc/test_plan.rst` lists the tests that still write every table kind through AXI4-Lite.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible, g++ and
Python 3 with scapy, and tshark. `.ci/run` installs tshark, ccache and scapy and then runs
`scripts/ci.sh` (also `make ci`), which runs the test command's targets side by side:

```
make lint test coverage-report elab mutants-table mutants-ci formal-mutants formal
```

`make test` builds every Verilator test with line, branch and cover-point coverage, and
`make coverage-report` merges the data of those same runs once `make test` is done, so the
tests and the report share one set of builds (`doc/coverage.rst`). `make coverage` runs the
two in turn, and `make test COVERAGE=0` builds the tests without coverage.

The top-level tests share one Verilator build of mw_top. `make test` starts that build
first, with `TOP_JOBS` compile jobs, and runs the unit tests beside it (`TEST_JOBS` at a time).
The top-level tests have a queue of their own (`TOP_TEST_JOBS` at a time), so that the ones
waiting for the build hold no place of a unit test. Both queues start the runs with the most
CPU time first, ranked by `scripts/test_times.txt` (or by the tree's last `make test`), so
that no long run starts last. The model's fast code is compiled at `-O1` and the slow code at
`-O0`, and the testbench objects compile side by side. `make mutants-ci` starts as soon as
the unit tests of its units have finished and takes their passes as its baselines. Each
mutant row still gets its own copy and build, because every row plants a different fault,
but in CI a compiler cache (ccache, in `build/infra/ccache`, empty on a clean clone) serves
every generated file the fault leaves unchanged. `scripts/ci.sh` sets `TOP_JOBS` and
`TOP_TEST_JOBS` to `nproc` and `TEST_JOBS` and `MUTANT_JOBS` to half of it (at least two),
for a machine of 2 to 8 cores.

The compile level was chosen by measurement on the development machine. Built with
`make top-build TOP_JOBS=2`, the model and testbench took 443 s of CPU time at Verilator's
default `-Os`, 286 s at `-O1` and 196 s at `-O0`. The `test-top-evict` run on those builds
took 18.9 s, 13.6 s and 152 s of CPU time. So `-O1` is both the cheapest build and the
fastest run that we measured. In the mutant rows, the cache cut the CPU time of a row of
mw_flw from 32 s to 10 s (`scripts/mutants/run.sh --ids 8`, after `make test-flw`).

`scripts/ci.sh` on a clean clone of this tree's last full trial, with the job counts it sets for
8 cores (`TEST_JOBS=4 TOP_TEST_JOBS=8 MUTANT_JOBS=4 TOP_JOBS=8`), took 1,881 s of wall time on
the development machine, beside a synthesis run. `make test` ran 109 targets. Every target
passed but the five listed known failures (`test-top-defer-long`, `-drain-rate`, `-hs13`,
`-oneflow` and `-owed-drain`), whose coverage data is left out. The report gave 99.2% of lines
and of branches and 93 of 93 cover points. `make test` printed the wall and CPU time of every
target:

| Step | Wall time | CPU time |
|---|---|---|
| `make test` (109 targets, both top-level builds included) | 1,870 s | 9,683 s |
| `make coverage-report` | 9 s | |
| `make mutants-ci` (30 rows) | 432 s | |
| `make elab` | 226 s | |
| `make lint` | 97 s | |
| `make formal` | 128 s | |
| `make formal-mutants` | 78 s | |
| `scripts/ci.sh` in all | 1,881 s | |

With coverage, the targets of `make test` took 9,683 s of CPU time. The longest path is the
top-level build followed by the longest top-level runs. On a shared machine the wall time
follows the load.

Every unit and top-level run has a wall-clock limit beside its cycle watchdog. The limits
allow about three times the time each run takes alone, so that the side-by-side targets do
not trip them on a machine of 2 to 8 cores. The coverage counters make a top-level run about
three times slower, so on coverage builds the top-level runs get three times their limits
(`dv/cov/cov.mk`).

`make lint` runs Verilator `-Wall` and slang on the shipped build (`rtl/mw_top.f`), `make test`
runs every unit and model test and prints a summary, and `make elab` reads the whole design in
Yosys and fails on a latch, a logic loop, an undriven or multiply driven net or an initial value.
`dv/known_failures.txt` lists each failing test target with the check that fails. Such a
target is reported as a known failure only while every finding of its run is a listed check,
and fails `make test` on any other finding, a crash, a time-out or a build error.
`make model` runs the Murphi models of the flow-cache protocol (needs the Debian package rumur,
outside CI). `make mutants` runs every row of the planted-fault table in
`dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy of the tree), and
`make mutants-ci` the rows of the units listed in `dv/mutants/ci_units.txt`.
`make formal-mutants` proves the surviving rows equivalent (`doc/mutants.rst`). `make formal`
runs the SymbiYosys proofs of `doc/formal.rst` at small sizes. `make coverage-report` checks
the coverage of the last `make test` against 90% of lines and branches and the test plan's
cover points. `make mutants-table` checks that every row of the mutant table still
names a line of its file, that the table holds 30 live rows and that at most two are waived.

The layout is conventional: `rtl/` holds one folder per unit with its `.f` list and the shared
include files in `rtl/include`, `dv/` the unit testbenches, bound checkers (`dv/sva`), the
reference model (`dv/model`), generators (`dv/gen`) and test inputs (`dv/tests/cases`),
`formal/murphi` the protocol models, `formal/mutants` the mutant equivalence proofs and `syn/`
the synthesis config.

## Synthesis

`make synth` synthesizes the full-size design with the stock OpenROAD flow (ASAP7, slang
front end) and times it at 2.5 ns at the slow corner. It runs unit by unit from one config and
SDC (`syn/config.mk`, `syn/constraint.sdc`), each unit with the parameters mw_top gives it, and
not as mw_top in one run. `make synth-<unit>` runs one unit, and `make synth-timing-<unit>`
repeats only the timing step on the unit's last netlist. The whole design holds 129 Mbit of
RAM in 18,565 macro tiles, and the large units take from a quarter of an hour to more than an
hour each, so one run of mw_top would take many hours.

Before placement only data pins are timed, because the reset tree is not buffered yet
(`rst_n` is a false path), and every other input and output has a maximum external delay of
500 ps. The SDC's minimum delays (50 ps in, 50 ps of hold out) only matter for hold, which
synthesis does not time.
The timing step (`syn/timing.tcl`) first buffers and sizes the netlist with
`repair_design -pre_placement`, using the platform's dont-use cells, and then reports. We use
the pre-placement mode because the default mode builds buffer trees from placement and, on
an unplaced netlist, only resizes gates (mw_pbf then kept nets of 269 loads and failed by
4.8 ns). There is no placement and no wire load, so no path carries wire delay, and every
slack below is optimistic by the wire delay of its path.

Seven units are synthesized hierarchically, mw_hcl, mw_flw, mw_mem, mw_anc and mw_vdt with
ABC's speed script and mw_rul and mw_ver with its area script, as `SYN_VARS_<unit>` in
`syn/syn.mk` sets. In a hierarchical run the flow keeps every module above 1,000 gate
equivalents and maps it on its own, so no logic is optimized across its ports, and the area
script maps for area first. The slack of these units is therefore pessimistic against a flat
run with the speed script. The slang front end makes a copy of a module for every instance
unless its instance caching is on, and then the 16 groups of mw_hcl and the 288 Bloom probes
of mw_anc were each mapped on their own. We turn the caching on
(`SYNTH_SLANG_ARGS=--disable-instance-caching=false`), so every distinct parameter set of a
module is mapped once. mw_anc then synthesizes in 14 minutes and mw_hcl in 5.

mw_hcl has 3.4 million cells, most of them in its 16 groups, and OpenROAD's buffering of the
whole unit grew past 14 GB. mw_ver has 1.2 million, 820,000 of them in the node pools of its
two lanes, and its buffering took 32 minutes. We time these units in two levels
(`SYN_BLOCKS_<unit>`, `syn/block_timing.py`). The repeated module is loaded alone, gets a
buffer on each port, is buffered and sized like a unit, and reports its paths between
registers. Its timing model (`write_timing_model`) then stands in for every instance in a run
of the unit, which is buffered and timed against the same SDC. Every path is timed once, inside
the module or in the unit through the model's port arcs. A path that enters or leaves the
module carries one port buffer more than it would in a flat run, so it is slightly pessimistic,
and the module is buffered without the loads around it.

The RAM wrappers build each array over 4,096 bits from the platform's fake macros when
`MW_RAM_MACROS` is defined, as the synthesis config does: `mw_ram_1r1w` from the 1R1W
fakeregfile tiles (128x64, 64x64 or 32x46) and `mw_ram_1rw` from the one-port fakeram7 tiles
(256x256, 2048x39, 64x256, 128x64 or 256x32), whichever shape gives the least macro area. The
write address picks a row of tiles, the registered read row picks the output, and the last
column is padded. Simulation models of these macros are in `rtl/common/macros`
(generated by `scripts/gen_macro_models.py`), and `test-common` compares a tiled RAM of each
kind against the plain array cycle by cycle. Other builds keep the plain arrays. The
top-level test build also defines `MW_RAM_BACKDOOR`, which gives each plain array a DPI-C read
port for `test-top-tableload`. Synthesis, lint, elaboration and the unit builds never define it.

| Unit | Worst path start | Worst path end | Slack (ps) | Cells on path | Area (um2) | Make target |
|---|---|---|---|---|---|---|
| mw_prs | `pbf_mac_room` (input) | `u_ingress.wr_addr[7]` | +1288 | 21 | 21,537 | `make synth-mw_prs` |
| mw_hcl | `u_list/g_step[0].vec_out[211]` (in a group) | `u_list/g_step[1].vec_out[124]` | +188 | 51 | 1,421,384 | `make synth-mw_hcl` |
| mw_flw | `u_lookup/g_slot_ram[1].u_slot_ram` read row | `u_park/u_free.u_ram` entry 100 | +65 | 71 | 209,771 | `make synth-mw_flw` |
| mw_mem | `g_rdq[1].u_rdq/u_queue.rd_ptr` | `g_rdq[0].u_rdq/credit[7]` | +340 | 57 | 12,024 | `make synth-mw_mem` |
| mw_tro | `u_pend.tro_pend_slice[5]` | `u_pipe.tro_skip[5]` | +242 | 59 | 470,764 | `make synth-mw_tro` |
| mw_pbf | `scan_req_valid` (input) | `hold_req_ready` (output) | +1059 | 11 | 402,859 | `make synth-mw_pbf` |
| mw_anc | `pbf_cur_handle[11]` (input) | `pbf_req_valid` (output) | +480 | 24 | 767,638 | `make synth-mw_anc` |
| mw_ver | `u_queue/head_ptr[2]` | `u_queue/head_ring[9]` | +197 | 64 | 2,447,641 | `make synth-mw_ver` |
| mw_rul | `s2_forward` | `u_slice_ram` tile (row 0, column 3) | +490 | 62 | 1,923,743 | `make synth-mw_rul` |
| mw_vdt | `u_alert/count[0]` | `up_ready` (output) | +1393 | 17 | 28,582 | `make synth-mw_vdt` |
| mw_hif | `mirror_post[1]` (input) | `u_fetch.fetch_written[13]` | +139 | 50 | 6,622 | `make synth-mw_hif` |
| mw_csr | `csr_aw_addr[2]` | `swap_irq_next` (output) | +1340 | 17 | 7,373 | `make synth-mw_csr` |

Cells on a path count the buffers that the timing step inserted. Every unit meets 2.5 ns.
The figures of mw_tro, mw_prs and mw_vdt come from their `make synth-<unit>` runs on the
current design, and mw_flw's from `make synth-mw_flw` after the change below. The other
eight units come from one run of `make synth` on the design before that change, and their
RTL has not changed since. Of the units, mw_hif has the least margin, from the
mirror post input through the descriptor fetch to its written count. mw_tro makes the slice
compares of stage 2 ahead and lets the forward pick among them. It missed 2.5 ns by 775 ps
while the forward sat in front of the compares. The 64-bit event counter increments of mw_csr
are not among its 200 worst endpoints. The mw_hcl figure is the worst path inside the group
module, in its rule list, and the unit's own paths through the group's timing model have more
slack. mw_rul spends most of its synthesis time in one ABC call on its modifier stage
(mw_rul_mod), and its worst path runs from the stage-2 forward into a tile of the slice RAM. In
mw_ver the worst path runs from the candidate queue's head pointer into the ring position of
its head.

mw_ver once missed 2.5 ns by 1,753 ps on entries of the candidate queue written in the cycle
in which the extractor picked the lowest final start. The pick was a priority chain over 192
bits, which the area script mapped as a ripple of about 90 gates (1.7 ns). The pick is now a
tree of pairs (`mw_ver_pick`) and a register slice sits in front of the queue.

mw_flw missed 2.5 ns by 284 ps in `make synth-mw_flw` on paths from a handler's phase through
the replay scheduler and the park buffer's arbiter into the read address of its next-pointer
RAM. Four changes took the index multiplexers off these paths. Each reorders logic within a
cycle and adds no cycle of latency. The park buffer keeps a copy of the END flag of every list's head and
selects the head and that flag by the arbiter's one-hot grant. The scheduler registers its
one-hot grant beside the acting handler's index, and the handler table's reads select by it.
The lookup chooses the set row update by the operation, so the late decision only picks
between rows, and the in-flight table finds port A's hit per way and picks the way last. The
unit now meets 2.5 ns by 65 ps. Its worst path runs from the read row of the lookup's slot RAM
into the park buffer's free list (71 cells). The margin is small for placement, and mw_flw
has not been placed.

Area is the cell and macro area after the timing step's buffering. `make synth` writes the table to
`build/syn/summary.md`, every unit's 200 worst endpoints with their slack to
`build/syn/paths.txt`, and each unit's ten worst paths in full to
`build/syn/<unit>/report/paths.txt`. It fails while any unit has no figures or a negative
slack.

## Layout

`make pnr` places and routes the design with the stock OpenROAD flow on ASAP7, from the same
config and SDC as synthesis, at 2.5 ns with the slow (WC) and fast (BC) corners and a minimum
and a maximum delay on every port. The whole design is far past 40,000 cells, so it is laid
out unit by unit, and not inside mw_top. All twelve units are in `make pnr`. mw_hif and mw_csr
are laid out at full size, and the other ten, each past 40,000 cells at full size, with
smaller tables or fewer copies (`PNR_PARAMS_<unit>` in `syn/syn.mk`, listed with their cell
counts in `doc/layout.rst`). `make pnr` takes the units to global routing three at a time
(`make pnr-place-<unit>`), then finishes them one at a time with all eight threads (`make
pnr-<unit>`), because the detailed router took 13 to 16 GB on units of 25,000 to 42,000 cells. A
step that runs past four hours (`PNR_HOURS`) fails. A unit passes with every net routed, no
DRC violation left by the detailed router and no negative setup or hold slack at either
corner.

In layout the port delays count from the clock at one of the unit's own registers
(`-reference_pin` in `syn/constraint.sdc`), because the units on either side sit on the same
clock tree. Counted from the clock port, the 50 ps minimum input delay failed hold by the whole
insertion delay of the tree.

`make pnr` does not pass. mw_mem, mw_hif, mw_csr, mw_vdt and mw_prs have been taken through
global routing and meet setup and hold at both corners there (`make pnr-grt-<unit>`):

| Unit | Setup WC / BC (ps) | Hold WC / BC (ps) | Make target |
|---|---|---|---|
| mw_mem | +553 / +1,240 | +41 / +6 | `make pnr-grt-mw_mem` |
| mw_hif | +47 / +1,064 | +47 / +5 | `make pnr-grt-mw_hif` |
| mw_csr | +1,067 / +1,500 | +32 / +12 | `make pnr-grt-mw_csr` |
| mw_vdt | +744 / +1,243 | +10 / +2 | `make pnr-grt-mw_vdt` |
| mw_prs | +797 / +1,324 | +18 / +18 | `make pnr-grt-mw_prs` |

No unit has been routed to the end on the current design. The detailed router ran out of the
machine's 24 GB on mw_hif with 7 violations left and on mw_csr and mw_mem in their first pass,
each beside other builds. The other seven units are 63,000 to 470,000 cells even at their reduced sizes
and have not been taken through global routing. `doc/known_issues.rst` lists these misses. `make pnr` runs outside CI.

The gate-level checks take the synthesized netlist of the mw_csr layout build, not a routed
one. `make gl-top` builds mw_top in Verilator with that netlist in place
of the mw_csr RTL and runs the smoke test of `make test-top-smoke` on it. `make gl-reset` takes
the netlist alone through reset in Icarus, from unknown state with the inputs idle, and fails
if any output is unknown from the last reset cycle on.

| Check | Result | Make target |
|---|---|---|
| mw_top with the mw_csr netlist, smoke test against the model | pass (924 frames, 41 alerts, 196 match events) | `make gl-top` |
| mw_csr netlist from unknown state through reset | pass, every output known for 32 cycles | `make gl-reset` |

The `gl-top` build takes about 45 minutes of wall time with `TOP_JOBS=2` on a loaded machine.
