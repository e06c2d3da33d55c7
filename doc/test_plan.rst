Test plan
=========

The block is checked at two levels. Each unit has a self-checking Verilator testbench in
``dv/unit/<unit>`` that drives its ports from C++, and the whole block runs in the top-level
harness in ``dv/top`` against the transaction-level reference model in ``dv/model``. Expected
values come from the reference model or from independent reference functions in
``dv/model/ref``, never from the design. Bound SystemVerilog checkers in ``dv/sva`` run in
every simulation with assertions on.

Every test runs on fixed seeds, starts from random register contents (``--x-initial
unique``), has a cycle watchdog, and fails on any assertion. ``make test`` runs them all.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - What it checks
   * - ``test-common``
     - FIFOs, skid buffer, arbiter, CRC, priority encoder and RAM wrappers against C++
       models, with random backpressure and resets in mid-traffic
   * - ``test-ref``
     - the reference functions against known values
   * - ``test-model``
     - the reference model's reassembly against tshark's stream following
   * - ``test-pbf``
     - random frames with backpressure on every read client, cut-through progress, cell
       conservation, the re-injection reserve, reset in mid-traffic
   * - ``test-mem``
     - three clients against a reordering AXI slave with errors, read-after-write on one line,
       read credits
   * - ``test-prs``
     - parse results against the reference parser, errors, line-rate ingress, park credits
   * - ``test-hcl``
     - 4,096 random header rules against the reference classifier (DR-12)
   * - ``test-flw``
     - hits, misses, collisions in few buckets, parking order, eviction, table full,
       directory sweep
   * - ``test-tro``
     - in-order, retransmitted, overlapping and out-of-order segments, SYN, FIN, RST, UDP,
       bad frames leaving no trace
   * - ``test-anc``
     - hit vectors against an independent H3 and Bloom implementation, tail, cut-through,
       no bubble between packets
   * - ``test-ver``
     - match events against a brute-force search, DR-6 and DR-7 cases, case folding
   * - ``test-rul``
     - rule matches against the reference rule evaluation, set commit at END, staging and
       write-back
   * - ``test-vdt``
     - verdict table, drop reasons, egress bytes and order, drop sequence
   * - ``test-hif``
     - ring writes, full ring, interrupt by count and by timer
   * - ``test-csr``
     - every register, table-write pulses, atomic counter reads

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it checks
   * - ``test-top-smoke``
     - TCP and UDP flows end to end, alerts on the ring, counters
   * - ``test-top-corner``
     - the generator's directed corner cases (DR-6, DR-7, DR-14, overlapping retransmission,
       anchor in the last byte, bad frames, parse errors) against the model, half of the rule
       groups failing closed
   * - ``test-top-mix``
     - 40 flows with reordered segments and UDP, MAC errors, backpressure, parse errors
       dropped, mixed fail modes
   * - ``test-top-ring``
     - an alert ring of 16 records that software does not consume: records dropped and counted
   * - ``test-top-evict``
     - seven flows in each of 16 cache sets, so every packet misses and evicts, and the tail
       and the matched set survive the trip through DRAM
   * - ``test-top-dramerr``
     - the same traffic with error responses on 2% of DRAM bursts and the group failing
       closed: every frame leaves once or is dropped with a counted reason, flows keep order
   * - ``test-top-linerate``
     - no ingress backpressure at line rate for 64- to 73-byte and 1,518-byte frames whose
       contexts hit, reports Mpps
   * - ``test-top-latency``
     - verdict latency of in-order packets whose contexts hit, reports the maximum
   * - ``test-top-reset``
     - reset in mid-traffic, then an access on every port in the first cycle after reset
   * - ``test-top-false``
     - false candidates a cycle on random payload with 16,384 strings loaded
   * - ``test-top-chains``
     - strings across segment boundaries: a pattern over three segments with a 1-byte middle
       one, an anchor in the last byte followed by a 1-byte segment (4- and 16-byte anchors),
       1,024-byte strings across a jumbo boundary and across 37-byte segments, a chain saved
       by eviction and resumed after the fetch, five open chains in each fail mode and four,
       case twins across a boundary
   * - ``test-top-stream``
     - 48 generated TCP and UDP flows against 400 strings and 800 rules with 30% positional
       rules, 40 rules sharing one content and header, and a case twin, with backpressure
   * - ``test-top-fullset``
     - 40 generated flows against the full 16,384 strings and 32,768 rules, with positional
       rules, 135 rules sharing a content and case twins, tables written through AXI4-Lite
   * - ``test-top-shared135``
     - a content shared by 135 rules on one header rule: the cycles mw_rul holds the link for
       its event (index reads, group lines and full checks), alone and with one companion
       present, reported as ``rul_checks_135``
   * - ``test-top-swap``
     - two epoch swaps under line-rate traffic with strings across segments, a refused second
       request, the drain interrupt, a bank rewritten under traffic. The model evaluates
       each frame under the rule version of the epoch stamp that the link shows
   * - ``test-top-swapreset``
     - reset while a swap drains, then bring-up and a clean swap under traffic

Invariants
----------

Every top-level test checks three invariants. Every frame leaves once or is dropped with a
counted reason, so the drop counters and the frames seen on ``m_axis`` add up to the frames
sent. Every flow is scanned in sequence order, which the model's stream offsets of the match
events show. Every reported match has its exact bytes at its stream offset in the model's
reassembled stream.

The content tests (``dv/top/test_content.cc``) check the last two event by event. A tap bound
into mw_top (``dv/top/mw_content_tap.sv``) hands every transfer on the mw_ver to mw_rul link to
the harness through DPI-C. Each packet on the link is matched to the frame sent (the next frame
of its flow key, or the held frame with its sequence number when re-injected). Its scan must
start at the flow's next stream offset unless ``ST_TRO_DISC`` or ``ST_NEWFLOW`` is set, every
event must end in the scanned bytes, events must leave in start order, the bytes of the
stream (the frame's own scanned bytes, earlier ones from the model's stream) must equal the
content under its case rule, and for a good frame the events must equal the model's matches
exactly, none missing and none extra. The model finds a string anywhere in the stream once
its last byte has arrived and not again when it lies wholly in the tail, keeps at most four
pending chains per flow (the first four by start offset), and drops them on a discontinuity
and an epoch change. The same tests compare egress, alert records and every modelled counter,
and check that the verdict counters add up to ``PRS_FRAME`` and to the frames sent.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Case
     - Test
     - Status
   * - A pattern spread over three segments
     - ``test-top-chains``
     - needs pending chains, not built (known failure)
   * - An overlapping retransmission with different bytes (first copy wins)
     - ``test-tro``, ``test-top-corner``, ``test-model-reasm``
     - passes
   * - An anchor in the last byte followed by a 1-byte segment
     - ``test-top-corner``, ``test-top-chains``
     - passes where the anchor ends after the boundary; other strings need pending chains
       (``test-top-chains`` is a known failure)
   * - Eviction while a packet of that flow is parked
     - ``test-flw``, ``test-top-evict``
     - passes
   * - A rule swap mid-flow
     - ``test-top-swap``
     - the swap is built on its own branch and not yet in this one (known failure)
   * - A dropped segment retransmitted (DR-14)
     - ``test-vdt``, ``test-top-corner``
     - passes
   * - Segment closing a gap ends with a MAC error (DR-16)
     - top-level
     - needs held segments, not built
   * - Positional content repeated (DR-17)
     - ``test-rul``, ``test-top-stream``
     - see ``known_issues.rst``
   * - Reset with flows in DRAM (DR-18)
     - ``test-flw``, ``test-top-reset``
     - passes
   * - Victim slot with a packet in flight (DR-19)
     - Murphi message model
     - needs drains, not built

Cover points
------------

The tests report these counts, and each must be non-zero in at least one test:

* parse: VLAN tags 0, 1 and 2, IPv4 with and without options, IPv6 with 0 to 3 extension
  headers, TCP, UDP, each parse status, each frame error;
* flow: hit, miss of a known flow, new flow, table full, eviction with and without a static
  write-back, a parked packet, a hand-over;
* ordering: in order, trimmed whole, partial overlap, gap with fail open and with fail closed,
  SYN, FIN, RST;
* scan: each anchor class, a candidate from the tail, a full candidate queue, a stall;
* match: case-sensitive and case-insensitive strings, a string of 1,024 bytes, shared prefixes;
* rules: 0 and 8 contents, a header-only rule, a set overflow, each verdict, alert;
* egress: each drop reason, backpressure on ``m_axis``;
* host: a full alert ring, an interrupt by count and one by timer.
