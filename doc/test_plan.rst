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
     - the reference model's directed cases, held segments, split resends and aging
       included, and its reassembly against tshark's stream following, with reordered
       traffic and held segments
   * - ``test-model-content``
     - the model's pending chains, positional modifiers and shared-content groups against
       directed cases
   * - ``test-dr13-model``
     - false candidates a cycle of the Bloom stage with 16,384 strings (DR-13)
   * - ``test-pbf``
     - random frames with backpressure on every read client, cut-through progress, cell
       conservation, the re-injection reserve, reset in mid-traffic
   * - ``test-mem``
     - three clients against a reordering AXI slave with errors, read-after-write on one line,
       read credits
   * - ``test-prs``
     - parse results against the reference parser, errors, line-rate ingress, park credits,
       kept stamps of re-injected frames (``ST_EPOCH`` from ``rij_epoch``, no ``stamp``),
       and re-injected frames with ``rij_lost`` on the last beat, which end with
       ``FSTAT_LOST`` at any length and move no PRS event
   * - ``test-anc-phased``
     - ``test-anc`` on a build with fewer Bloom replicas read in phases
   * - ``test-hcl``
     - 4,096 random header rules against the reference classifier (DR-12)
   * - ``test-flw``
     - hits, misses, collisions in few buckets, parking order, eviction, table full, line rate
       with aging visiting every bucket each tick (``line-rate-aging``, at most 2.69 cycles
       per packet), directory sweep, park credits with a full park buffer and the wait list, the victim
       guard against DRAIN_PASS, drains with a reset in mid-drain, aging of flows idle for 8
       ticks (every cleared directory way must belong to a flow idle that long and no longer
       cached, and the bucket table follows the clears), aging with a reset in mid-traffic,
       stash flows moved back into freed ways in a run of 64 flows in 8 buckets (the bucket
       table follows the move, and the flow's next FILL must carry its context from the new
       index), a handler recycled 16 times until its generation comes round while a way still
       names it (``gen-wrap``), drains while every handler that a miss may take is busy
       (``drains-busy``, no MAC packet may pass a waiting mark), and a drain that would start
       while an ended drain's handler releases eight packets, with every other handler kept
       busy (``drains-release``, the drain must wait for mw_flw's report of a free handler
       and the mark must not wait in mw_flw). The testbench counts marks against the reported
       frees as mw_tro does, in every drain run
   * - ``test-flw-flush``
     - FLUSH requests from mw_tro's side for a cached flow, an uncached flow, a flow whose
       bucket a miss owns, and a request in the first cycle after reset
   * - ``test-flw-full``
     - the full-size mw_flw with 9,000 flows overflowing the cache (outside ``make test``)
   * - ``test-dr3``
     - the C++ run of the flow-table algorithm at 4M flows, no table-full event (DR-3)
   * - ``test-churn``
     - 4M flows replaced oldest first, 8M replacements, with stash move-back and, when both
       buckets and the stash are full, one-step relocation in the order mw_flw tries it. No
       table-full event. The runs without relocation and without move-back are printed
   * - ``test-tro``
     - in-order, retransmitted, overlapping and out-of-order segments, SYN, FIN, RST, UDP,
       bad frames leaving no trace (held segments off)
   * - ``test-tro-hold``
     - held segments on: holds, moves, drains, deferral, re-injected bytes and order, the
       decision channel, overlaps with held data, overflow and timeout under both fail modes,
       owed drains while every drain entry is taken, a fail-open segment that ends inside a held
       entry and copies of its bytes, later copies over held entries under both fail modes,
       holds refused or trimmed against held entries, hold-timeout FLUSH answers for a flow
       that is gone or whose flow index names a new flow, a fifth segment dropped while held
       bytes at next wait for a drain entry, two contiguous copies at a fail-open
       timeout, reset in mid-drain, copies of held bytes dropped at and beyond next, tail
       holds, frames over held entries that wait for a drain entry or win with no free entry,
       fail-open scans over a held run, held frames lost to DRAM read or write errors (gap
       closer, three-frame job, deferred packets, both timeout modes, five lost drains in turn
       and four at once), and 1,500 random segments on four flows against a TCP model. A read
       error on one of the four header beats loses the frame inside mw_tro, and one on a later
       beat sends it with ``rij_lost`` and takes it back with an END of ``FSTAT_LOST``, in a gap
       closer's drain, in the middle of a job and at the start of a fail-open timeout drain,
       whose ``ST_TRO_DISC`` then goes to the next frame as well.
       ``a_held_apart``, ``a_scan_not_held`` and ``a_last_drains`` hold in every run
   * - ``test-tro-copy``
     - ``ST_TRO_COPY`` on the re-injected copy of a split frame and on nothing else: a split
       resend, a copy split again, drains without a split (gap closer and hold timeout), a
       plain hold over held bytes at next, deferred packets, ``rij_kept``, ``rij_epoch`` and
       ``held_sent`` on kept jobs, ``held_lost`` on lost split and tail-hold copies, four
       lost-frame cases, and a split copy lost late, which still carries the mark but takes it
       with its ``FSTAT_LOST`` END and raises no ``held_lost``
   * - ``test-anc``
     - hit vectors against an independent H3 and Bloom implementation, tail, cut-through,
       no bubble between packets
   * - ``test-ver``
     - match events against a brute-force search, DR-6 and DR-7 cases, case folding, and
       cycles a packet for small packets over random flows, over flows in turn and on one
       flow
   * - ``test-rul``
     - rule matches against the reference rule evaluation, set commit at END, staging and
       write-back, compiled keep fields, a long flow kept to 3 entries, flows across the
       4 GiB wrap, pairs more than 2^31 apart below 4 GiB, a packet that crosses 2^32, and
       the keep-first overwrite below and past the wrap
   * - ``test-vdt``
     - verdict table, drop reasons, egress bytes and order, drop sequence, mirror requests
       and the release of mirrored frames, the verdicts of split passes carried to the
       frame's last pass, drops of copies of held bytes, and ``FSTAT_LOST`` ENDs among good
       frames and MAC errors of one flow, which are dropped and freed with a done pulse but
       counted in no VDT event
   * - ``test-hif``
     - ring writes, full ring, interrupt by count and by timer, mirror copies byte for byte
       with completions, no descriptor posted, host backpressure, descriptor errors,
       ``MIRROR_POST`` moved back with descriptors held, in flight or behind a low ``arready``
       and posted again, reset in mid-copy, alert records offered every cycle at no more
       than 2.69 cycles a record with 60-cycle write responses, and the ``irq`` pin every
       cycle against the cycles the interface gives, with an enable or status bit cleared in
       the cycle another rises
   * - ``test-hif-pin``
     - Yosys flattens mw_top and requires the ``irq`` port to be driven by the output of one
       reset flop, because a cycle-based simulation cannot show a glitch between edges
   * - ``test-csr``
     - every register, table-write pulses, counter reads in either half order across the
       32-bit carry, epoch swap, pending bit, drain interrupt, refused second swap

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
       dropped, mixed fail modes. A drain that finds all four drain entries taken starts later,
       so segments that follow its gap closer may be held where the model decides them at
       once. The test reads the holds on the mw_ver to mw_rul link and accepts such a hold
       only for a flow whose earlier held segment the model had already drained. It then adds
       the hold's counts to the model, checks ``TRO_HELD`` against the holds on the link, and
       checks egress order per flow separately for scanned frames and frames that scan
       nothing (``mix_late_holds``). Held frames that come back behind next as old data keep
       their order among themselves only, because their drain may start at a later END, but
       the design must hold no more segments than the model once traffic has ended.
       ``test-top-smoke``, ``-corner`` and ``-ring`` take the same rules. Verdicts and every
       other counter stay exact
   * - ``test-top-ring``
     - an alert ring of 16 records that software does not consume: records dropped and counted
   * - ``test-top-evict``
     - seven flows in each of 16 cache sets, so every packet misses and evicts, and the tail
       and the matched set survive the trip through DRAM
   * - ``test-top-dramerr``
     - the same traffic with error responses on 2% of DRAM bursts and the group failing
       closed: every frame leaves once or is dropped with a counted reason, flows keep order
   * - ``test-top-linerate``
     - no ingress backpressure at line rate for 64-byte, 64- to 73-byte, 1,518-byte and
       9,000-byte frames of 64 flows whose contexts hit, with the full string and rule set of
       ``test-top-fullset`` loaded on the table write bus as there, and every frame and counter
       against the model. Reports Mpps and stall cycles of each size with the rule set's name.
       Outside ``make test``, because the load takes about 627,000 cycles
   * - ``test-top-latency``
     - verdict latency of in-order packets of 16 flows whose contexts hit, at most 256 cycles,
       with the same rule set and load as ``test-top-linerate``. Reports the maximum with the
       rule set's name. Outside ``make test``
   * - ``test-top-linerate-norules``, ``-latency-norules``
     - the same two runs with no rule loaded, so no Bloom bit, string or rule is written and
       no candidate reaches mw_ver or mw_rul
   * - ``test-top-reset``
     - reset in mid-traffic, then an access on every port in the first cycle after reset
   * - ``test-top-false``
     - false candidates a cycle on random payload with 16,384 strings loaded
   * - ``test-top-chains``
     - strings across segment boundaries: a pattern over three segments with a 1-byte middle
       one, an anchor in the last byte followed by a 1-byte segment (4- and 16-byte anchors),
       1,024-byte strings across a jumbo boundary and across 37-byte segments, a chain saved
       by eviction and resumed after the fetch, five open chains in each fail mode and four,
       case twins across a boundary, and case-sensitive pairs of 4 to 7 bytes that differ
       only in case ("abcD" and "abcd", "Host:" and "host:") with a case-insensitive third,
       whole and split at the byte where they part
   * - ``test-top-stream``
     - 48 generated TCP and UDP flows against 400 strings and 800 rules with 30% positional
       rules, 40 rules sharing one content and header, and a case twin, with backpressure
   * - ``test-top-fullset``
     - 40 generated flows against the full 16,384 strings and 32,768 rules (generator seed 23),
       with positional rules, 135 rules sharing a content and case twins. The tables are
       loaded on the table write bus (see Table loads below). Outside ``make test``
   * - ``test-top-tableload``
     - the ``test-top-stream`` image, which writes all 14 tables, loaded into one model through
       AXI4-Lite and into a second one on the table write bus, then every word of every RAM
       wrapper compared. Reports the cycles and simulation rate of both loads
   * - ``test-top-shared135``
     - a content shared by 135 rules on one header rule: the cycles mw_rul holds the link for
       its event (index reads, group lines and full checks), alone and with one companion
       present, reported as ``rul_checks_135``
   * - ``test-top-swap``
     - two epoch swaps under line-rate traffic with strings across segments, a refused second
       request, the drain interrupt, a bank rewritten under traffic. The model evaluates
       each frame under the rule version of the epoch stamp that the link shows
   * - ``test-top-swapreset``
     - reset while a swap drains (``SWAP_PENDING`` read just before it), with every input
       offering a transfer during the reset and a write of ``CONTROL.SWAP`` among them, which
       must not be taken. ``EPOCH`` is read in the first cycle after the reset, then a swap
       with nothing in flight must drain at once, and bring-up and a swap under traffic follow
   * - ``test-top-wrap``
     - a flow whose context starts 300 bytes before the 4 GiB wrap of the stream offset. The
       flow is evicted after its SYN, and the test moves ``CX_BASE_SEQ`` back in its DRAM
       context before the next fetch (after checking that the eviction wrote next and base
       as the SYN set them). Distance and within pair occurrences across the wrap, within one
       packet and across packets, a string runs across the wrap at a segment boundary, and
       offset and depth rules that the low 32 bits would pass must not match after the wrap.
       An offset rule must still match after a pure ACK in the upper half of the offsets, in a
       packet that ends one byte short of 2^32
   * - ``test-top-wrapfix``
     - two flows of one cache set, evicted and moved in their DRAM contexts. The first
       carries "bravo2" at 100 and "charl3" at 150, then jumps to 2.5 GiB with "alpha1" and
       "delta4". "alpha1, then bravo2 distance 0" must not match, while "charl3, then delta4
       distance 0" and "alpha1, then bravo2 within 100" must, although each pair lies more
       than 2^31 bytes apart. The second starts 128 bytes before 2^32, and its first packet
       crosses it with a 40-byte string ("xrayyankee-over-...") from 2^32 - 24, which holds
       "yankee" from 2^32 - 20. Every check of that packet is past 4 GiB, so neither "xray...
       depth 200, then yankee" nor "yankee offset 5" may match, and "xray..., then zulu99"
       must match in the next packet
   * - ``test-top-setcap``
     - one flow in a fail-closed group with 1,000 occurrences of a content that keeps its
       last occurrence ("posit1", then "qfinal" within 8) and 40 strings of single-content
       rules, then "qfinal" in the next segment, which only the last "posit1" completes. No
       insert may find the set full (``RUL_SET_OVF`` = 0), so no frame is dropped
   * - ``test-top-dr7split``
     - five "/cgi-bin/..." strings behind one 8-byte anchor and requests split right after
       "/cgi-bin/", after "/cgi-bin", inside "/cgi-bin/ph", on a path that matches none and
       one byte a segment, half of them failing closed. One chain must carry all five, so
       ``VER_CHAIN_OVF`` stays 0 (DR-7)
   * - ``test-top-oneflow``
     - one TCP flow of 64-byte frames at line rate in three phases of 3,000 frames: no
       match, one alerting match in each frame, and a string left open across every boundary
       and completed in the next frame. The first two phases must show no ``s_axis_tready``
       stall. Each phase reports its Mpps and stall cycles
   * - ``test-top-swap-held``
     - three swaps while four flows hold segments. At each swap two of them have just closed
       their gaps, so their drains and the packets deferred behind them cross the swap, and
       two close theirs only after it, so their frames are held under one epoch and
       re-injected under the next. The swap must drain while frames are held. Every frame is
       checked on the mw_ver to mw_rul link and at egress under the rule version of its stamp,
       a held frame under the stamp of its re-injection (``swap_held_across``)
   * - ``test-top-ooo``
     - 48 flows whose segments are shuffled by up to three places, with duplicates, copies
       that overlap with other bytes, 3% MAC errors, random MAC idle cycles and egress
       backpressure, one rule group failing closed, checked against the model with held
       segments and on the mw_ver to mw_rul link. The good frames are written to a pcap, and
       the model's reassembly of it is compared with tshark's stream following
   * - ``test-top-held``
     - directed held-segment cases in one run: a gap closed by the missing segment, a second
       copy of a held segment with other bytes (while held and after re-injection), a MAC
       error on the gap closer (DR-16), the fifth held segment under fail open and fail
       closed, eviction of a flow with held segments and its return, a new flow of the set
       missing while a draining flow's segment is deferred (DR-19), and a flow parked on its
       handler while its set churns
   * - ``test-top-held-timeout``
     - hold timeouts under fail open and fail closed, with a short ``HOLD_TIMEOUT``, for
       cached flows and for flows evicted with their held segments (the FLUSH finds them in
       DRAM)
   * - ``test-top-held-park``
     - four flows close gaps over four jumbo frames each while 400 64-byte frames of the
       same flows arrive at line rate, more than the park buffer holds (DR-15)
   * - ``test-top-held-reset``
     - reset while four flows drain jumbo frames, then a register access and a frame from the
       first cycle after reset, and held segments after the new bring-up
   * - ``test-top-reset-paths``
     - resets at a hold move (a write to the held region on the DRAM port), at a re-injection
       read, at a re-injection read of a swap with frames held and packets deferred, and at a
       jumbo mirror copy being written to the host (``MIRROR_PROD`` read first after it). Every
       input offers a transfer during each reset (``s_axis``, the three AXI4-Lite request
       channels, ``m_axis`` ready, every ready and response of both AXI4 masters), and every
       ready and valid output must stay low. ``STATUS`` and ``EPOCH`` are read from the first
       cycle after each reset. After the held-segment resets held segments drain with deferred
       packets and are checked on the link, and after the mirror reset copies are checked byte
       for byte
   * - ``test-top-held-overlap``
     - copies with other bytes over held segments, in each fail mode: an in-order segment
       reaching into a held one (scanned up to the held start, a string across the boundary
       found from the held bytes), one covering a held segment and running past it (under fail
       open scanned only after the held bytes, under fail closed dropped and resent by the
       sender on both sides of the held copy), two held segments overlapping, a copy inside held bytes while held, a
       copy over the end of re-injected data, and a segment ending 64 KiB or more beyond next
   * - ``test-top-owed-overlap``
     - three flows hold four segments each, the last beyond a second gap, when a fifth segment
       takes fail open while four other flows drain 36 KB each, so the drain is owed and the
       last entry is cut to its bytes beyond next. Copies with other bytes then arrive at next
       running past the cut entry (dropped while the entry waits at next for a drain entry),
       at next ending with it, wholly inside it
       beyond next, and over owed bytes. Elsewhere the held copy must win (the copies inside it
       are retransmissions and their strings are not found), and once the four drains end a
       segment at next (a short copy of held bytes where the cut entry lies at next) starts each
       owed drain, with the following segment deferred behind it. The cut frame comes back
       scanned from next
   * - ``test-top-owed-drain``
     - drains wanted while four others run: a gap closer that covers a held segment and runs
       past it takes the fail mode (under fail open it is scanned after the held bytes, which
       become owed) and leaves another segment beyond next, two segments follow in order and leave at once, and after the four
       drains the flow's next segment starts the owed drain, which takes the owed segment alone
       (one ``TRO_DRAIN``) while the segment sent right behind it is deferred. A segment held
       while the drain was owed stays held through it. A later gap closer drains the other one
       and sends it round again, because it still lies beyond next, and the segment deferred
       behind that drain reaches it, which extends the drain with no second ``TRO_DRAIN``. Flows
       that owe a drain at their hold timeout, in each fail mode and with every entry owed,
       drain at the FLUSH, and ``TRO_HOLD_TIMEOUT`` counts only the two with an entry that is
       not owed. Egress order per flow follows the model's decisions
   * - ``test-top-timeout-two``
     - fail-open and fail-closed hold timeouts of flows with two, and with three plus one
       beyond a second gap, contiguous held copies and a string across their boundary. Only
       the first copy scanned and the one beyond the second gap carry ``ST_TRO_DISC``, the
       string is found, and the ordering counters must equal the model's (every copy out of
       order and fail open)
   * - ``test-top-timeout-flush``
     - a flow evicted with a held segment times out while the DRAM answers after 1,200
       cycles, so its FLUSH is slow, and four cached flows fall due two ticks later. The
       n-th ``TRO_HOLD_TIMEOUT`` count must come within one scan pass plus n 8,192-cycle
       FLUSH waits of its due time (``mw_tro.rst``, Hold timeout). The delays are printed
       (``timeout_flush_0`` to ``_4``)
   * - ``test-top-drain-rate``
     - a flow holds four 9,000-byte frames and drains them while 16 flows send 64-byte frames
       at line rate. The writes to the held region and the re-injection reads on the DRAM port
       give the move and re-injection rates, printed with the drain time and the ingress
       stalls, beside the spare half of ingress (32 bytes a cycle). Every frame is checked
       against the model. The pass mark is no ``s_axis_tready`` stall from the first
       re-injection read until the last held frame has left
   * - ``test-top-drain-stall``
     - 32 cached flows send 900 64-byte frames (a 6-byte payload) at line rate, one every
       2.69 cycles, and after the 101st the gap closer of a 33rd flow drains its four held
       9,000-byte frames. No set of the 64-slot cache holds more than three of the flows, so
       every context hits. The cycles with ``s_axis_tready`` low from the first of the 900
       frames until the MAC is idle are printed with the length of that phase and must not
       exceed 578, a regression bound. The cycle at which the last held frame leaves is
       printed too. The requirement itself, no stall, is the pass mark of
       ``test-top-drain-rate``. The four held frames must leave, and every frame is checked
       against the model
   * - ``test-top-drain-stall-small``
     - the ``test-top-drain-stall`` run on the build of ``test-top-relocate``
   * - ``test-top-held-evict``
     - flows evicted with held segments, in each fail mode: the gap closer and later frames
       arriving in one burst with misses of six other flows of the set, so the frames park on
       the flow's handler and its slot is wanted while it drains; a fifth held segment while
       the context is in DRAM; a new hold after the flow's return, then the gap closed
   * - ``test-top-held-pool``
     - 16,384 flows hold a segment each, so the held pool is full; a hold of one more flow
       takes fail open and fail closed; eight gaps are then closed four at a time, a new hold
       finds room, and the other 16,376 segments must still be held at the end. Outside
       ``make test`` because of its run time (32,800 frames, most of them misses, about
       360,000 cycles and five minutes)
   * - ``test-top-aging``
     - idle and close timeouts against the model's clock (a flow that returns after aging
       starts a new stream, which its alert offset shows), flows of the aged flow's bucket
       missing during the visits, and flows whose frames arrive as their idle time runs out
   * - ``test-top-aging-held``
     - a flow holding a segment in each fail mode outlives its idle time until its hold
       timeout and ages after it, a flow evicted to DRAM ages there, and an evicted flow whose
       frame misses two ticks before its idle time runs out keeps its stream, and an idle flow
       ages in a bucket that new flows miss on from tick 18 to 50. The new flows are sent while
       at most three frames are still to leave, because the misses of one bucket are served one
       after another (about 220 cycles each) and a faster stream keeps the bucket busy long
       after it stops. The directory must not hold the idle flow at tick 114
   * - ``test-top-aging-timeout``
     - four flows hold a segment past their idle time, one of each fail mode evicted with the
       segment by an aging visit and one of each cached at the timeout. After the timeout's
       FLUSH and re-injection each must leave the directory within two aging passes and return
       as a new flow
   * - ``test-top-flush-race``
     - 32 flows, half failing open and half closed, each holding a segment with three
       companions behind it in its cache set, so it is the least recently used way. When the
       FLUSH handler's directory read of a holder is seen after ``HOLD_TIMEOUT``, six new flows
       of its set are offered 100 to 220 cycles later (a different offset per pair), so that
       misses of the set are decided between the FLUSH and the holder's re-injected frame.
       Every packet is checked against the model and on the mw_ver to mw_rul link. The run
       fails when no such miss was decided in that window for any holder, and when one took
       a holder's slot there
   * - ``test-top-flush-stash``
     - eight flows whose buckets are the same pair fill both, four more go to the stash and
       hold a segment each, one of each fail mode cached and one pushed out of the cache by
       four flows of its set. The four hold-timeout FLUSHes must name stash flow indices, the
       two uncached flows must come back by a FILL before their FLUSH, and every packet is
       checked against the model
   * - ``test-top-churn``
     - 18 rounds of 64 new flows into 256 buckets, a round every 24 ticks and an idle timeout
       of 180 ticks, so about eight rounds are live (load one half). Three flows a round crowd
       four buckets and overflow to the stash, and four new flows of each one's cache set then
       push it out of the cache. ``AGING_RATE`` is 16, which the engine reaches, so a pass takes
       16 ticks. Every directory line is compared with its last contents every four cycles. A
       cleared way must belong to a flow idle for ``IDLE_TIMEOUT``, and a flow must be gone two
       passes after its idle time. A visit that frees a way in a bucket whose stash flows are
       all out of the cache must move one of them back, and never more than one. A relocated
       resident must go to the first free way of its other bucket, and only while the stash is
       full. Every way must record its flow's other bucket. After every round the valid ways
       must equal the flows the writes placed, no fingerprint twice. No table-full event
   * - ``test-top-relocate``
     - runs on a second Verilator build of mw_top with 64 slots and 4 stash entries
       (``top-small-build``, in ``build/top_small``), which costs as much as the shared one. Flows whose two buckets both lie in
       eight hot buckets of a 256-bucket table are opened one at a time until the stash is
       full, and after each the whole directory must equal a table model
       (``dv/model/table/mw_table_model.h``) way by way. Rounds of four new flows in every
       cache set push the hot flows out of the cache. Then three hot flows that find both
       buckets and the stash full must each relocate the resident the model picks, to the
       first free way of its other bucket, with its context copied there unchanged. The new
       flow's frames must carry the flow index of the way it took, and the moved flow's next
       frame its new flow index, on the mw_ver to mw_rul link, with its stream intact. Aging then clears the
       hot buckets, and each of the four stash flows must move back into the first way its
       visit cleared, with its context copied from its stash entry. Every frame is checked
       against the reference model. The run fails when no relocation or move-back happens
   * - ``test-top-defer-bound``
     - a flow holds a segment, DRAM reads are slowed to 4,000 cycles and 100 new flows in
       other cache sets take every handler that misses may take. The flow's gap filler then
       starts a drain whose ``DRAIN_MARK`` finds the flow's way without a handler, and 60 more
       in-order segments of the flow follow at line rate. Every frame must leave once and in order as the model decides it, with
       no assertion (``a_defer_room`` among them) and within the cycle watchdog
   * - ``test-top-defer-release``
     - five trials, each with four flows that start drains at once and send 30 more segments
       that park on their drain handlers, then 100 new flows behind 4,000-cycle DRAM reads
       that take every handler misses may take. Once the four re-injected frames have passed
       the mw_ver to mw_rul link, a fifth flow closes its gap 0, 40, 120, 300 or 700 cycles
       later, while egress takes a beat in two cycles, and sends 40 more segments. Every frame
       must leave once and in order as the model decides it, with no assertion. The
       testbench cannot see whether the fifth mark waited, and the checker ``a_mark_no_wait``
       fails if it does. A probe of the handler table (not kept) showed 57 to 60 of the 64
       handlers active around the fifth gap filler, so the held-back handlers served it
   * - ``test-top-gen-wrap``
     - a flow opens with a miss and stays cached, DRAM reads take 3,000 cycles, and 24 rounds
       of 64 new flows in 64 other cache sets take every handler once a round, so every
       handler generation wraps at round 16. In each round the cached flow sends five frames
       500 cycles apart while the misses wait for DRAM. Each must be a hit (``FLW_HIT`` rises
       by exactly five) and its verdict must come within 256 cycles of its last byte.
       Whether a stale way keeps a flow from aging is not checked at the top
   * - ``test-top-gen-wrap-drain``
     - the ``test-top-gen-wrap`` run with a flow that first holds a segment and drains it, so
       that its way names the drain handler when the rounds begin
   * - ``test-top-ooo-small``
     - the ``test-top-ooo`` run with 160 flows on the build of ``test-top-relocate``, whose 16
       cache sets make packets of one set meet in the lookup all the time while flows miss,
       evict and drain. Every frame and every packet on the mw_ver to mw_rul link is checked
       against the model. The tshark cross-check is left to ``test-top-ooo``
   * - ``test-top-replay-tail``
     - 80 trials, each a new flow whose SYN misses and whose 64-byte second frame parks on the
       handler. The third frame is offered 100 to 179 cycles after the handler's first
       directory read is taken, one offset a trial, so that its START reaches the lookup
       before, at and after the cycle that follows the replayed END (the Murphi stream model's
       rule 20 case in ``flow_protocol.rst``). Every frame must leave once and in order as the
       model decides it. The run fails unless some third frame reached the mw_ver to mw_rul
       link within 8 cycles of the replayed frame (31 of 80 do)
   * - ``test-top-defer-long``
     - three trials of the deferred-queue case of design review DR-31. New flows take every
       handler that misses may take behind 8,000-cycle DRAM reads. Then, with reads at 1,500
       cycles, four flows close their gaps so that their marks take the four handlers kept for
       marks. One of them has a single held segment and 160 in-order segments parked behind
       its mark, and the other three re-inject four jumbo segments each, so the short drain
       ends first while its handler still has the long list to release. A fifth flow's gap
       closer is sent 4, 6 or 8 cycles after the first data beat of the short drain's frame
       comes back from DRAM, one offset a trial, so that it reaches the lookup right behind the re-injected
       frame, and 300 more segments of that flow follow at line rate. Every frame must leave once and in order as the model decides
       it, with no assertion and within the cycle watchdog. The run fails as a setup fault
       unless some fifth gap closer was decided between the short drain's re-injected frame
       and its replayed list. The deferred queue's fill is not visible at the ports, so the
       run prints the rise of ``TRO_DEFER`` in its worst trial
   * - ``test-top-aging-rate``
     - 64-byte frames (60 bytes on ``s_axis``) at line rate over about 1,000 cached flows in
       a table of 512 buckets, first with aging off and then with ``AGING_RATE`` at 0xFFFF and
       idle timeouts that age nothing (DR-35). The buckets must hold two valid ways on
       average once the flows are open (the placement the run predicts gives exactly two, but
       the design spreads some to one and three), every frame must hit, and the aging engine
       must read DRAM. The target is no ``s_axis_tready`` stall in either run, and the run
       prints Mpps and stall cycles of both
   * - ``test-top-hs7``
     - the split resend of a coalesced retransmission over a held segment, on three flows of
       each group (group 1 fails closed, ``HOLD_TIMEOUT`` 0). Each flow has 20 bytes in
       order (next at N) and N+50 to N+99 held when the resend N to N+149 arrives, with
       12-byte strings X at N+10 and Z at N+110, followed by N+150 onward in order. Under
       fail closed the resend is sent three times, 600 cycles apart. On one flow of each
       group the resend's copy of N+50 to N+99 equals the held copy. On the second it
       differs, with a string W in the held copy and another (V) at the same place in the
       resend. The third flow also holds N+150 to N+199 and its resend N to N+249 carries a
       string Y between the two held runs. Every frame must leave, X, Z, W and Y must be
       reported and V must not, and every frame's scan, events and verdict, the split passes,
       the alert records and all counters the model predicts are compared with the model. The
       first-copy checks of ``test-top-hs6`` (below) run on every flow too
   * - ``test-top-split-verdict``
     - the verdict of a split resend's first pass, one resend at a time over N+50 to N+99
       held as in ``test-top-hs7``. A string at N+10 that blocks, on a flow of each group,
       must make its alert at pass 1 and leave the held copy, the resend's copy and the next
       segment dropped as blocked. One that drops by rule must drop the resend's copy by rule
       (``VDT_DROP_RULE``), because the copy carries the drop of pass 1 ahead of the drop
       sequence that pass 1 saved at N, and the held copy passes. A flow of a third header
       rule with a header-only alert must get one alert record per frame, and a resend N to
       N+249 over N+50 to N+99 and a run from N+200 to N+299 must come back after the run is
       held again, be held behind it (a tail hold) and come back last as old data. Three more
       resends carry a FIN or a RST, or follow a copy with a MAC error. Every frame, scan,
       alert and counter is compared with the model
   * - ``test-top-split-wait``
     - split resends whose drain cannot start, because four other flows drain when they
       arrive (checked on the link as in ``test-top-hs6``). A fail-open flow holds N+50 to
       N+99 under its resend N to N+149, and a fail-closed flow also holds N+200 to N+299
       under its resend N to N+249. Both resends take the wait rule, so the model must drop
       them unsplit. Once the drains have ended, each resend is sent again and is split, and
       the fail-closed frame's copy, which ends in its run, is held behind the run and comes
       back last as old data (the model must split the two frames once and twice). Every
       frame, scan, alert and counter is compared with the model
   * - ``test-top-heldcopy-beyond``
     - a copy of a held segment beyond next, with group 2 failing open and then closed. Next
       is N, and B (N+30 to N+89, with a string D at N+40 whose rule drops and alerts) is held
       when its copy arrives byte for byte, 300 cycles ahead of the gap closer N to N+29. The
       copy lies wholly in the held entry, so it must be dropped (``TRO_HELD_COPY`` and
       ``VDT_DROP_TCP`` count it). The drain then brings B back, D drops it by rule with its
       alert record, and N+90 onward pass. The flow's frames on ``m_axis`` are checked byte
       for byte and in order, no frame may carry D, and the counters and the alert record are
       checked directly as well as against the model
   * - ``test-top-heldcopy-owed``
     - the bytes of ``test-top-heldcopy-beyond`` on two flows whose gap closers and copies of
       B arrive while four other flows drain with 3,000-cycle DRAM reads, so that B waits at
       next. Each copy must be dropped. Once the drains have ended, the first flow's N+90 is
       held and its END drains B, and on the second flow the sender's next copy of B is
       dropped and its END starts the drain. D drops B by rule on both flows, with the checks
       of ``test-top-heldcopy-beyond``
   * - ``test-top-tail-hold``
     - a resend N to N+89 over N+30 to N+89 held, on a flow without D and on a flow with D
       in the held bytes. Pass 1 scans N to N+29 and holds the resend, which comes back after
       the held copy as old data. Without D, ``m_axis`` must carry the held copy and then the
       resend. With D, the held copy is dropped by rule and the resend, which covers the drop
       sequence that the held copy saved, is dropped with ``VDT_DROP_TCP``. Frames, counters
       and alert records are checked directly and against the model
   * - ``test-top-split-carry``
     - the verdicts of pass 1 of a split resend N to N+149 over N+50 to N+99 held, with the
       mirror ring posted. A string M with the alert and mirror actions in pass 1 makes its
       alert record there, and the frame must be forwarded and mirrored once at its copy
       (one completion with the frame's bytes, ``VDT_MIRROR`` and ``HIF_MIRROR`` 1). On a
       flow that saved the drop sequence N-60 with D before, D in pass 1 makes its alert
       record, and the copy must be dropped by rule and never reach ``m_axis``. Checked
       directly and against the model
   * - ``test-top-held-read-err``
     - held frames read back with DRAM errors. One header rule (TCP to port 1002, group 2, fail
       open), ``HOLD_TIMEOUT`` 0. Five flows each send N to N+19, N+50 to N+109 (held) and the
       gap closer N+20 to N+49, 3,000 cycles apart, while every read of the held region is
       answered with SLVERR and random data on each beat. Each held frame must be lost:
       ``TRO_HELD_ERR`` counts 5, no frame that was not sent at ``s_axis`` may leave ``m_axis``,
       and each drain must end. Once the DRAM answers normally, each sender's resend of N+50 to
       N+109 and its N+110 to N+149 must leave within 20,000 cycles, as must a sixth flow's
       held segment and next segment. A seventh flow sends one segment. Four flows then drain
       at once with 3,000-cycle reads, so every drain entry must be free, and nothing may stay
       held. Checked directly and against the model
   * - ``test-top-held-read-late``
     - held frames whose re-injection read has errors only behind the four header beats, so
       they reach mw_prs and end with ``FSTAT_LOST``. The header rule of
       ``test-top-held-read-err`` and a string with the alert action. Five flows each hold one
       frame with the string in beat 1, and the gap closer reads it back with SLVERR or DECERR
       on beats 4 to 140 of a 9,000-byte frame, on beat 8 of a 1,000-byte frame, on the last
       beat or beat 4 of a 600-byte frame, or on beat 3 of a 600-byte frame. Beat 3 is a
       header beat, and that frame must never cross the mw_ver to mw_rul link. Each frame must
       be lost with no alert record and no ``VDT_*`` count (``TRO_HELD_ERR`` 1, ``TRO_REINJ``
       0), and ``MEM_READ_ERR`` must count the read bursts that got the error. The sender's
       resend must then pass, scanned in order, and alert once. A split resend N to N+545
       over N+50 to N+99 held loses its copy on the last beat, the next copy of the resend
       must pass from N+100, and a swap requested afterwards must complete. After every case
       four drains at once must find every drain entry free. Checked directly and against the
       model, with ``VER_MATCH`` and the ``RUL_*`` event counters taken as lower bounds
   * - ``test-top-held-write-err``
     - an error B response (SLVERR, then DECERR) on the hold move of N+50 to N+109, with N+150
       to N+209 held too. The gap closer loses the first frame at its re-injection
       (``TRO_HELD_ERR`` and ``MEM_WRITE_ERR`` count 1) and holds the second again. The resend
       of the lost bytes and N+110 to N+149 must then bring every frame out once, in order.
       Checked directly and against the model
   * - ``test-top-split-copy-lost``
     - a split resend N to N+149 over N+50 to N+99 held, whose copy alone reads back with
       SLVERR, on two flows. The held copy passes and the copy is lost. The sender's next copy
       of the resend must pass from N+100, sent after the drain on one flow and deferred behind
       it on the other, where its START must not carry ``ST_TRO_COPY``. A swap requested
       afterwards must clear ``SWAP_PENDING`` within 20,000 cycles, and a frame after it must
       pass. Checked directly and against the model
   * - ``test-top-split-swap``
     - split resends and a tail hold whose drains come back after a rule swap. Bank A alerts
       on X, bank B on Y and on every packet by a header-only rule, and the swap is written
       once the resend's last beat has been taken, with re-injection reads answered after
       2,000 cycles. A split resend over N+50 to N+99 swaps from A to B (X in pass 1, Y in
       the copy) and back (Y in pass 1, X in the copy), a tail hold over N+30 to N+89 swaps
       from A to B, and a resend with Y across the held segment and the copy swaps from B to
       A. The held segment and the copy come back in pass 1's drain job, so they must carry
       pass 1's stamp without ``ST_EPOCH_CHG``, and every record and verdict of the flow must
       come from pass 1's bank. ``SWAP_PENDING`` must stay set until the resend has left
       ``m_axis``. Another flow's gap closer starts a plain drain just before the swap, and
       its held segment must come back under the new bank. A third flow keeps a segment held
       through the swap, which must drain without it. Checked directly and against the model
   * - ``test-top-hs6``, ``-hs8``, ``-hs9``
     - the held-segment cases of design review HS-6, HS-8 and HS-9, each built from the example in
       its row (HS-6 with four other flows draining). These runs check the requirements
       rather than the model's frame-by-frame decisions, which follow today's hold rules. The
       model keeps the first copy of every stream byte that arrived in a good frame. The scans
       of the case flow on the mw_ver to mw_rul link must follow each other in stream order
       and carry exactly the first copy's bytes. A scan may skip ahead only with
       ``ST_TRO_DISC`` and only where the byte at the old end had not been sent (a real gap),
       and no byte sent may be left unscanned at the end. The content events must be those
       found by a search of the scanned first-copy bytes. Every frame must leave once
       unchanged, and nothing may stay held. In ``test-top-hs6`` the fifth segment is sent
       twice more after the other drains have ended, as a sender resends what is not
       acknowledged, and those copies may be dropped when a drop counter counts each one. In
       ``test-top-hs8`` the segment over the held entry's start fails open and is scanned to
       its end, so its own copy of the entry's bytes stands in for the first copy there
   * - ``test-top-hs13``
     - a flow that holds a segment is evicted, and DRAM answers the reads of its hold-timeout
       FLUSH with errors. That ``FLW_NONE`` does not mean the flow is gone, so its held frame
       must come back at a later FLUSH and be scanned, which is checked against the first copy
       as in ``test-top-hs6``. A second flow is held and evicted the same way, and its
       directory way is then cleared in DRAM to stand for a flow that has left the table
       (HS-13). Its FLUSH comes back as ``FLW_NONE``, the scan may ask for it at most twice in
       40 ticks, and its held frame must leave or be counted by a drop counter
   * - ``test-top-timeout-next``
     - hold timeouts whose nearest held entry lies at next, reached with four other flows
       draining. The fail-open flow drains plainly, with no ``ST_TRO_DISC`` and no
       ``TRO_HOLD_TIMEOUT``, and a string across the entry is found. The fail-closed flow
       scans the two frames that reach next in turn and drops the third, and a second
       fail-closed flow drops its one held frame. ``TRO_HOLD_TIMEOUT`` and ``TRO_HELD_DROP``
       must rise as the model counts them, and every frame, link packet and ordering counter
       is checked against the model
   * - ``test-top-flush-drain``
     - a drain of one short and three jumbo held frames whose jumbo frames are held again,
       with a hold timeout of one 16-cycle tick written once the drain has started, so that
       the fresh index falls due during the drain. That FLUSH must change nothing, and the
       later timeout sends the three frames in sequence order under fail open, as the model
       decides them. The run fails as a setup fault unless a FLUSH of the flow crossed the
       link between the first and the last frame held again
   * - ``test-top-missrate``
     - 256-byte frames (252 bytes on ``s_axis``) at line rate over 1M flows placed in a
       table of 2^19 buckets, every frame a miss with eviction, DRAM at 400 ns and 70%
       efficiency; reports Mpps, stall cycles, handlers in use, DRAM bandwidth and where the
       misses spend their time. Outside ``make test`` because of its run time
   * - ``test-top-dr1``
     - 130 jumbo frames of new flows behind a DRAM stalled for 30,000 cycles fill the packet
       buffer, then a frame of a cached flow (DR-1)
   * - ``test-top-dr3``
     - 2,048 new flows into 1,024 buckets (load one half) with no table-full event (DR-3)
   * - ``test-top-dr5``
     - 8,192 cached flows, four in each set, each with one matched content, then a round of
       64-byte frames completing a two-content rule at line rate: no stall, latency at most
       256 cycles (DR-5)
   * - ``test-top-dr8``
     - twelve flows whose two candidate buckets are the same pair, interleaved with egress
       backpressure, order kept per flow (DR-8)
   * - ``test-top-dr10``
     - 64-byte frames each completing a content listed by 16 rules, reports Mpps (DR-10)
   * - ``test-top-mirror``
     - mirror actions with pass, rule drop, block, alert and parse drop, bad frames and frames
       without the action, buffers of 0 to 10,000 bytes so that some copies are cut, frames at
       the 32- and 256-byte edges up to 9,216 bytes, each copy byte for byte
   * - ``test-top-mirror-full``
     - a ring with two descriptors posted and six copies (four ``HIF_MIRROR_DROP``, two
       descriptors read), ten copies with 3,000-cycle reads and their descriptors read ahead
       (all ten made), ten copies with eight descriptors posted into 3,000-cycle reads (eight
       wait for their reads, two ``VDT_MIRROR_BUSY``, egress not held), a descriptor read
       answered with SLVERR, a ring base above 4 GiB with bits 4:0 set
   * - ``test-top-mirror-host``
     - host backpressure on AW, W and AR, 150-cycle responses, 3% write error responses,
       alert records on the same channel, jumbo frames, buffers near the top of the 64-bit
       address space
   * - ``test-top-mirror-irq``
     - the mirror interrupt pin cycle by cycle against the moderation rule, by count, by timer
       and with ``IRQ_COUNT`` 0
   * - ``test-top-mirror-reset``
     - resets while a jumbo copy is being written (twice), while copies wait for descriptor
       reads posted after every held descriptor was used, and while a completion waits for the
       response, ``MIRROR_PROD`` read in the first cycle after each, no access from the cut
       copy afterwards, copies from slot 0 again
   * - ``test-top-mirror-rate``
     - every 64- and 1,518-byte frame mirrored at line rate with contexts hit, no
       ``s_axis_tready`` stall and egress at the offered rate, copies the host cannot take
       dropped and counted
   * - ``test-top-mirror-latency``
     - host reads and writes answered after 400 cycles, 64- and 1,518-byte frames at line
       rate with contexts hit. With one flow in four mirrored, no ``s_axis_tready`` stall and
       every mirror verdict copied (no ``VDT_MIRROR_BUSY`` or ``HIF_MIRROR_DROP`` while
       descriptors are posted). With every frame mirrored, no stall, and the share copied is
       reported
   * - ``test-top-cover``
     - the cover points that no other test reaches, every frame checked against the model on
       the link, at egress, on the alert ring and in the counters. Case-sensitive and
       case-insensitive strings, a string of 1,024 bytes in one frame and across two, three
       strings that share the anchor "/cgi-bin", a rule of eight contents over two segments,
       rules of 0 contents on a TCP flow and on ICMP frames, a run of 1,000 bytes that start a
       candidate each, a segment cut at a held copy and one that overtakes a held copy, and
       six new flows on one bucket that miss at once. The test prints what the design did
       after ``cover:``
   * - ``test-top-fail-chain``
     - a fail-closed flow whose second segment (3 digits and 8 bytes 'k') leaves five
       candidates of a 30-byte string of 'k' open, one chain more than a flow keeps. It is
       dropped with ``VDT_DROP_FAIL`` and saves its first byte as the drop sequence, and its
       identical resend 500 cycles later is dropped with ``VDT_DROP_TCP``. Neither leaves on
       ``m_axis``, and every frame, link packet, alert and counter is checked against the model
   * - ``test-top-fail-set``
     - the same with a set overflow: a rule of content A (5 bytes) and content B at distance 2
       within 6 keeps every A, and a segment of 34 copies of A, each followed by a digit,
       overflows the 32-entry set at its 33rd insert
   * - ``test-top-ho-mask``
     - header-only rules on TCP to port 2000 in three runs: a drop on header rule 20 and a
       block on rule 21, both on rule 20, and the first with an alert bit. The first of two
       20-byte segments is dropped by rule and blocks the flow, the second is dropped as
       blocked, and the alert record's action byte is 0x6 (block and alert)
   * - ``test-top-dir-error``
     - the first segment of a new flow of a fail-open group, one of whose two directory line
       reads is answered SLVERR or DECERR (each on line A and on line B), from four power-up
       states. The packet has no flow state, so it is scanned whole from stream offset 0 with
       ``ST_TRO_DISC`` and passes, with its alert at offset 0, ``FLW_DRAM_ERR`` and
       ``MEM_READ_ERR`` at 1 and no assertion. The flow's next segment starts it as a new flow.
       Such a packet's START names slot 0, and mw_tro reads that slot's slice as it powered
       up, so the test takes the first four states from seed 84 on whose slice there has a live
       held entry under the scan (read through the RAM backdoor). It fails as a setup fault
       when no run's START names a slot like that

Held segments in the model
--------------------------

The model holds a good TCP segment whose first payload byte lies beyond the flow's next
sequence number while the flow has fewer than 4 and the pool fewer than 65,536 held segments.
Otherwise the segment takes its group's fail mode at once. After any frame of the flow is
decided, every held segment that starts at or before next is re-injected, lowest sequence
number first and the earlier arrival first between copies of one start, and is decided like
a MAC segment. A held frame gets its verdict, and leaves, at its re-injection, so the
testbench checks egress order per flow against the order of the model's decisions. When the
oldest held segment of a flow has waited ``HOLD_TIMEOUT`` ticks, all its held segments are
decided in sequence order, and those beyond next take the fail mode. Under fail open every
copy scanned at the timeout counts as out of order and fail open, and only the first one
scanned and any that lies beyond next again carry the discontinuity. Their re-injection counts
as a packet of the flow, so the flow's idle time starts again at the timeout. A flow without held
segments whose last good frame is ``IDLE_TIMEOUT`` ticks old (``CLOSE_TIMEOUT`` after a FIN
or RST) leaves the table, and its next frame starts a new flow. The tests keep every timed
event several ticks away from its timeout, because the hardware's aging visit and tick phase
are not known to the model. With held segments, the tests compare the frame, verdict, match
and alert counters but not the ordering and header counters, whose counts for held frames
the specification does not yet give. The tests of ``test_held_cases.cc`` compare the
ordering counters too, and ``TRO_HELD`` and ``TRO_REINJ`` against the holds and
re-injections the model makes, so a frame sent round once too often is caught.

At a hold timeout the model drains a flow whose held segments are all owed with no fail mode,
and under fail open also one whose nearest segment that is not owed lies at next. A segment
still beyond next then is held again and waits for a timeout of its own. Otherwise the timeout
takes the fail mode and counts as ``TRO_HOLD_TIMEOUT``, and under fail closed each re-injected
frame dropped at its decision counts as ``TRO_HELD_DROP``. The model's drains take no time, so
a FLUSH never meets a running drain of its flow. Its outcome is that of the FLUSH that the
design asks for again after its drain, which ``test-top-flush-drain`` compares.

With ``track_first_copy`` set, the model also keeps, for every TCP flow, the first copy of each
stream byte that arrived in a good frame, whether it was held, trimmed or scanned, with the
input index of its frame. This is what first copy wins must scan, and the held-segment fault
runs compare the design's scans with it.

The model has no limit on drains. A test that has made sure all four drain entries are taken
tells the model, which then owes the drain as ``mw_tro.rst`` describes: entries that next has
passed are marked owed and left out of later decisions, an entry that next lies inside is cut
to its bytes from next, and the flow's next good frame after the test lifts the mark (or its
hold timeout) starts the drain, owed frames first. With nothing else due the owed frames
drain alone and the other entries stay held.

A segment at or over next whose new bytes hold a held entry with new bytes after it is a
split resend (``mw_tro.rst``, Split resend). The model scans it up to the nearest held entry,
holds it as a new entry and returns that pass with ``held`` and ``split`` set. The drain that
follows sends the frame last, and its copy is split again or decided once. Every pass is also
listed by ``split_passes()``. A pass may alert, set the blocked bit and save the drop
sequence from its rule actions, but it counts no ``PRS_FRAME`` and no verdict, and the
header-only action is left to the last pass. A resend that cannot be held takes the fail
mode, or the wait rule when its nearest held entry lies at next. The testbench takes each pass's
alert record, holds a START with ``ST_TRO_SPLIT`` set like a ``TRO_HOLD``, and compares its
scan and events with the model's pass.

The model of every top-level test holds segments. In the pcap, content and rate tests a gap
left by a MAC error or a reordered pcap may never close, so when the model still holds
segments once traffic has settled, the test writes ``HOLD_TIMEOUT`` = 1 and ``TICK_DIV`` = 64
and gives the model the same timeout, and the held segments leave by their group's fail
mode on both sides.

Long flows in the model
-----------------------

The model counts stream offsets in 64 bits, so a flow past 4 GiB keeps its true offsets
there. The link and the alert record carry 32 bits, and the content tests compare them with
the model's offsets modulo 2^32, taking the value nearest to the model's. The checks follow
the specification's rules past 4 GiB. A check is past 4 GiB when its flow has wrapped or its
packet's scanned bytes reach 2^32, so a packet that ends exactly at 2^32 counts too. In such a
check every bound counted from the stream start fails, and distance and within of a later
content use the sign of the 32-bit difference. Every other check compares plain numbers, which
are exact for any two occurrences below the wrap. A keep-first entry is overwritten by an
occurrence 2^30 bytes or more after it only in a check past 4 GiB. The model keeps the wrapped
and high bits per flow and moves them only with a packet that scans bytes. A test can start a
flow that has scanned nothing at any stream offset (``Model::move_stream``), or move the next
byte of a flow forward and keep its set (``Model::jump_stream``), as ``test-top-wrap`` and
``test-top-wrapfix`` do after they move the base in DRAM.

The set keeps occurrences by each content's keep mode, header and limit, which the model
derives from the rule set itself and not from the compiler's tables. ``test-model`` checks
the modes of seven rule shapes, a content kept last over 1,000 occurrences, the example of
the specification across the wrap, and three long-flow cases: a flow that jumps to 2.5 GiB
with pairs more than 2^31 bytes apart in both orders, a packet across 2^32 whose first event
ends past it, and a keep-first entry that stays when its content recurs 1.5 GiB later.
``test-ref`` runs the same three cases on the unit reference functions and compares their
keep modes with a set that keeps every occurrence over 2,000 random flows of three packets
near the wrap, and both must give the same rule matches.

Invariants
----------

Every top-level test checks three invariants. Every frame leaves once or is dropped with a
counted reason, so the drop counters and the frames seen on ``m_axis`` add up to the frames
sent. Every flow is scanned in sequence order, which the model's stream offsets of the match
events show. Every reported match has its exact bytes at its stream offset in the model's
reassembled stream.

The content tests (``dv/top/test_content.cc``) and the held-segment, reordering and aging tests
(``dv/top/test_flow.cc``) check the last two event by event. A tap bound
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
and an epoch change. In the held-segment tests a re-injected START is matched to the held
frame with its sequence number, the earlier arrival first, and the scan and events of the
decision that passes or drops it are compared with the model's decision at re-injection. The
same tests compare egress, alert records and every modelled counter,
and check that the verdict counters add up to ``PRS_FRAME`` and to the frames sent.

Every top-level test ends with the counter identities of the interface (``dv/top/verdict_sum.h``).
It reads each counter over AXI4-Lite, one half after the other in alternating order and
sometimes with a ``STATUS`` read between. ``PRS_FRAME`` must equal the sum of ``VDT_PASS``, the
six ``VDT_DROP_*`` counters and the frames still held (``TRO_HELD`` less ``TRO_REINJ``). ``VDT_ALERT`` must equal ``HIF_ALERT + HIF_ALERT_DROP``,
and ``VDT_MIRROR`` must equal ``VDT_MIRROR_BUSY + HIF_MIRROR + HIF_MIRROR_DROP``. A test that
ends while frames are in flight gets one more reading 20,000 cycles later.

Mirror ring
-----------

The host model in ``dv/top/models.h`` answers descriptor reads from its memory image, one
beat per slot, and checks every host write against the ring protocol as it arrives. A read
must start at the next slot not yet read, and every slot it covers must be posted, so a read of
a slot not yet posted fails (``MIRROR_POST`` is taken from the AXI4-Lite port). A read must
not pass the ring end or a 4 KiB boundary. Descriptors read ahead wait in the model until a
copy uses them, in order. Every write is an alert record in the alert ring, a burst of
the oldest copy whose completion is not yet written, or that completion. A burst of a copy
goes to the buffer address plus 256 times its number, with eight full beats except in the
last burst, whose last beat strobes bytes from byte 0 only. A completion is one full beat over
the slot its descriptor came from, and its fields must agree with the descriptor and with the
bytes written. After a descriptor read error no data may be written. The model gives
backpressure on each channel, read and write latencies and error responses as each test sets
them.

The software side in ``dv/top/test_mirror.cc`` posts descriptors with junk in the ignored
bits, fills each buffer with a marker byte, and takes completions up to ``MIRROR_PROD``. Each
``MIRROR_PROD`` read must lie between the completion responses seen two cycles before the
read and those seen by its end. Each copy must equal the first bytes of a frame that the model
mirrors, in order per flow, with the marker left past the copy. At the end ``VDT_MIRROR``
must equal the model's count and ``HIF_MIRROR + HIF_MIRROR_DROP + VDT_MIRROR_BUSY``, and the
descriptor error, truncation and write error counters must equal what the host model gave and
saw. While ``IRQ_ENABLE`` holds the mirror bit alone, the host model checks the ``irq`` pin in
every cycle against the moderation rule. A clear within three cycles of a completion response
makes the count unknown, so the pin is not checked until the next clear.
Table loads
-----------

Every top-level test except ``test-top-fullset`` writes its tables through AXI4-Lite, as
software does. ``test-top-stream`` and ``test-top-tableload`` write entries of all 14 tables
that way (positional, shared-content and case-twin entries included), ``test-top-false``
writes the 1,152 Bloom words of a full 16,384-string set, and ``test-top-swap`` writes the
inactive bank under traffic.

The full set needs 208,029 entries and 1,070,085 register writes at 3 cycles each, which is
more than the full-size model simulates in the test's time. ``test-top-fullset`` therefore
drives mw_csr's table write bus from the harness (``dv/top/backdoor.cc``). The bus wires in
mw_top are made forceable by ``dv/top/mw_table_bus.vlt``, and each entry is put on the bus for
one cycle with the bus held for two more, the closest spacing mw_csr produces. The units
place the entries with their own write logic, so no address mapping lives in the testbench.
Assertions are off during such a load, because mw_csr's checker ties every ``tbl_valid``
pulse to a write response.

``test-top-tableload`` checks that this load leaves the RAMs exactly as AXI4-Lite does. It
reads every RAM wrapper through a simulation-only DPI-C port that the top-level build turns on
with ``MW_RAM_BACKDOOR`` (synthesis, lint and the unit builds never define it). Registers
outside the RAM wrappers are not compared.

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
     - passes
   * - An overlapping retransmission with different bytes (first copy wins)
     - ``test-tro``, ``test-top-corner``, ``test-model-reasm``
     - passes
   * - An overlapping retransmission with different bytes before and after a held copy
     - ``test-tro-hold``, ``test-top-held``, ``test-top-held-overlap``, ``test-top-ooo``
     - passes
   * - A copy of held bytes, or a resend that ends in them, sent before the held copy is
       decided
     - ``test-top-heldcopy-beyond``, ``test-top-heldcopy-owed``, ``test-top-tail-hold``
     - passes
   * - A mirror or drop verdict of pass 1 of a split resend
     - ``test-top-split-carry``
     - passes
   * - A held frame read back with a DRAM error response, or whose hold move got one
     - ``test-tro-hold``, ``test-tro-copy``, ``test-top-held-read-err``,
       ``test-top-held-read-late``, ``test-top-held-write-err``, ``test-top-split-copy-lost``
     - passes
   * - An anchor in the last byte followed by a 1-byte segment
     - ``test-top-corner``, ``test-top-chains``
     - passes where the anchor ends after the boundary; other strings need pending chains
       (``test-top-chains`` is a known failure)
   * - Eviction while a packet of that flow is parked
     - ``test-flw``, ``test-top-evict``, ``test-top-held``, ``test-top-held-evict``
     - passes
   * - A rule swap mid-flow
     - ``test-csr``, ``test-top-swap``, ``test-top-swap-held``, ``test-top-split-swap``
     - passes
   * - A dropped segment retransmitted (DR-14)
     - ``test-vdt``, ``test-top-corner``
     - passes
   * - Segment closing a gap ends with a MAC error (DR-16)
     - ``test-tro-hold``, ``test-top-held``
     - passes
   * - Positional content repeated (DR-17)
     - ``test-rul``, ``test-top-stream``
     - see ``known_issues.rst``
   * - Reset with flows in DRAM (DR-18)
     - ``test-flw``, ``test-top-reset``
     - passes
   * - Victim slot with a packet in flight (DR-19)
     - Murphi message model, ``test-flw``, ``test-tro-hold`` (one ``DRAIN_PASS`` per START,
       at its END), ``test-top-held``, ``test-top-held-evict``, ``formal-inflight``
     - passes
   * - A miss in the cache set between a hold-timeout FLUSH and its ``DRAIN_MARK`` (DR-19 for
       a FLUSH)
     - ``test-top-flush-race``, ``formal-inflight`` (both increment ports)
     - passes
   * - Hold-timeout FLUSH of a stash flow, cached and in DRAM
     - ``test-top-flush-stash``
     - passes
   * - Eviction of a flow with held segments and its return
     - ``test-top-held``, ``test-top-held-evict``, ``test-top-held-timeout``
     - passes in ``test-top-held`` and ``test-top-held-evict``
   * - Four flows drain jumbo frames while their 64-byte frames fill the park buffer (DR-15)
     - Murphi message model (``msg_wait_park``), ``test-top-held-park``
     - passes
   * - Hold overflow (fifth held segment, pool full, 64 KiB window) and hold timeout under
       fail open and fail closed
     - ``test-model``, ``test-tro-hold``, ``test-top-held``, ``test-top-held-overlap``,
       ``test-top-held-evict``, ``test-top-held-pool``, ``test-top-held-timeout``
     - passes in ``test-tro-hold``, ``test-top-held``, ``test-top-held-overlap``,
       ``test-top-held-evict``, ``test-top-held-timeout`` and ``test-top-held-pool`` (outside
       ``make test``), and in ``test-top-smoke``, where drains are owed while every drain
       entry is taken
   * - Reset in mid-drain and an access in the first cycle after it
     - ``test-top-held-reset``, ``test-top-reset-paths``
     - passes
   * - Aging of a flow holding segments, of a flow in DRAM, and of a flow with a frame in
       flight
     - ``test-top-aging``, ``test-top-aging-held``, ``test-top-aging-timeout``
     - passes
   * - Flows replaced oldest first at load one half, stash flows moved back (DR-3)
     - ``test-churn`` (C++ table run at 4M flows), ``test-top-churn``
     - passes

Cover points
------------

Each cover point below must be counted non-zero in at least one passing test. Most are
cover properties in ``dv/sva/mw_cover_chk.sv``. Those of ``mw_cover_chk`` are bound to mw_top
and count the records and event pulses between the units, so they count only in the
top-level tests. Those on the outputs of mw_prs, mw_flw, mw_tro and mw_hif
(``mw_cover_prs_chk`` and so on) count in the unit tests as well. A few are cover properties
of the unit checkers, and a few that only a signal inside a unit shows are in
``dv/cov/mw_cover_unit_chk.sv``. The parse shapes are counts that ``test-prs`` prints after
``cover:`` and checks itself, and the match and rule points are counts that ``test-top-cover``
prints from the design's content events and alert records, which it checks against the model.
``make coverage-report`` reads them all (``dv/cov/cover_points.tsv``) and ``coverage.rst``
gives the last figures. A point marked "not counted" has no counted event yet and fails the
report.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Group
     - Cover point
     - Counted by
   * - parse
     - VLAN tags 0, 1 and 2, IPv4 with and without options, IPv6 with 0 to 3 extension
       headers, TCP, UDP
     - ``test-prs`` counts of the frames it checks
   * - parse
     - each parse status
     - ``c_pstat_*``: STARTs from mw_prs with each ``ST_PSTAT``
   * - parse
     - each frame error
     - ``c_fstat_*``: ENDs from mw_prs with each bad ``EN_STATUS``
   * - flow
     - hit, miss of a known flow, new flow, table full
     - ``c_flow_hit``, ``c_flow_filled``, ``c_flow_new``, ``c_flow_full``: STARTs from mw_flw
       with ``ST_FLW_STAT`` of ``FLW_HIT``, ``FLW_FILLED``, ``FLW_NEW`` and ``FLW_FULL``
   * - flow
     - eviction with and without a static write-back
     - ``c_evict_static``, ``c_evict_no_static``: evictions from mw_vdt with and without
       ``ev_static_dirty``
   * - flow
     - a parked packet
     - ``c_flow_park``: ``FLW_PARK`` event
   * - flow
     - a hand-over
     - ``c_handover``: a miss handler gives back buckets that a handler of another flow waits
       for. There is one handler per flow, so this is how buckets pass between flows
   * - flow
     - a packet on the wait list, a wait list head left in place, a drain
     - ``c_wait_join``, ``c_retry_stay`` and ``c_drain`` of ``mw_flw_chk``
   * - ordering
     - in order, trimmed whole, gap with fail open and with fail closed
     - ``TRO_INORDER``, ``TRO_RETRANS``, ``TRO_FAIL_OPEN`` and ``TRO_FAIL_CLOSED`` events
   * - ordering
     - partial overlap
     - ``c_tro_overlap``: a TCP START from mw_tro to scan with ``ST_SCAN_OFF`` above 0
   * - ordering
     - SYN, FIN, RST
     - ``c_tcp_*``: TCP STARTs into mw_tro with the flag set
   * - ordering
     - a hold, a drain, a deferred packet
     - ``TRO_HELD``, ``TRO_DRAIN`` and ``TRO_DEFER`` events
   * - ordering
     - a held copy cut and one overtaken
     - ``c_held_cut``, ``c_held_overtaken``: a START decided in order or overlapping whose scan
       stops at a held copy, or whose scan covers a held copy whole
   * - ordering
     - hold overflow and hold timeout under each fail mode
     - ``c_hold_ovf_*``, ``c_hold_timeout_*``: hold overflow and hold timeout events of
       mw_tro, under the fail mode of the group of the last START it took
   * - ordering
     - a copy of held bytes dropped under each fail mode
     - ``c_held_copy_*``: a ``TRO_HELD_COPY`` event of mw_tro, under the fail mode of the group
       of the last START it took
   * - scan
     - each anchor class
     - ``c_anchor_class_*``: a lane beat from mw_anc with a hit bit of the class
   * - scan
     - a candidate from the tail
     - ``c_tail_candidate``: a hit in the first data beat after a tail beat of 1 or more
       bytes, whose window reaches back into the tail
   * - scan
     - a full candidate queue
     - ``c_queue_full``: a candidate offered to mw_ver's queue while its 64 entries are taken
   * - scan
     - a stall
     - ``ANC_STALL`` event
   * - match
     - case-sensitive and case-insensitive strings, a string of 1,024 bytes, shared prefixes
     - ``test-top-cover`` counts of content events on the mw_ver to mw_rul link by the kind
       of the content. Shared prefixes count events of a content whose folded anchor another
       content of its class shares
   * - rules
     - 0 and 8 contents, a header-only rule
     - ``test-top-cover`` counts of alert records: naming the rule of eight contents, with the
       header-only flag for the rule of 0 contents on a TCP flow, and with the header-only flag
       for a frame that is not a flow (ICMP), which sees header-only rules only
   * - rules
     - a set overflow
     - ``test-rul`` count of packets whose END from mw_rul flags a set overflow, each checked
       against the expected set. The keep modes leave the sets of the top-level runs in
       ``make test`` with room, and ``test-top-fullset`` (outside it) overflows 47 times
   * - rules
     - each verdict, alert
     - ``c_verdict_*``, ``c_alert``: ENDs from mw_rul with a rule and each verdict, and with
       ``EN_RUL_ALERT_VALID``
   * - egress
     - each drop reason
     - the six ``VDT_DROP_*`` events
   * - egress
     - backpressure on ``m_axis``
     - ``c_m_axis_stall``: ``m_axis_tvalid`` without ``m_axis_tready``
   * - host
     - a full alert ring
     - ``HIF_ALERT_DROP`` event
   * - host, mirror
     - an interrupt by count and one by timer, for each ring
     - ``c_*_irq_count``, ``c_*_irq_timer``: a rising ``IRQ_STATUS`` bit when the records
       written since the last clear reach ``IRQ_COUNT``, or else with the timer on
   * - mirror
     - a cut copy, a full mirror ring, eight copies outstanding, a descriptor read error, a
       write error response
     - ``HIF_MIRROR_TRUNC``, ``HIF_MIRROR_DROP``, ``VDT_MIRROR_BUSY``,
       ``HIF_MIRROR_DESC_ERR`` and ``HIF_WRITE_ERR`` events
   * - mirror
     - a copy of each mirrored verdict row (pass, rule drop, parse drop)
     - ``c_mirror_copy_*``: a mirror verdict event without ``VDT_MIRROR_BUSY``, with the
       row's verdict event
   * - mirror
     - a buffer of 0 bytes
     - ``c_mirror_buffer_empty``: a descriptor taken without error and with size 0
   * - mirror
     - a reset at each step of a copy: descriptor read in flight, descriptors held, cell
       reads, data bursts, completion waiting for its response
     - ``c_mirror_reset_*``: reset asserted with that step under way in the cycle before

Formal proofs
-------------

``make formal`` proves, on small instances of the RTL, the properties that simulation reaches
least often. ``formal.rst`` gives each property, its size, its assumptions and whether the
proof is bounded. The same properties run as the bound checkers ``dv/sva/mw_formal_*_chk.sv``
in the unit tests of their blocks and in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Target
     - What it proves
     - Proof
   * - ``formal-fifo``, ``formal-fifo_ram``
     - nothing lost, duplicated or reordered, no write when full
     - unbounded
   * - ``formal-arb``
     - one-hot grant, a waiting request sees at most N-1 grants to others
     - unbounded
   * - ``formal-inflight``
     - a slot is busy exactly while a START or FLUSH record of it is in flight (DR-19)
     - unbounded
   * - ``formal-pbf_walk``
     - a release returns its cells in link order, one a cycle, with no gap to the next
     - unbounded
   * - ``formal-pbf_free``, ``formal-pbf_free_cover``
     - no cell handed out twice or lost
     - bounded, 20 cycles
   * - ``formal-tro_drain``
     - one drain entry per slot, MARK and END alternate per slot, no message lost
     - unbounded
   * - ``formal-tro_alloc``
     - a held-flow index is never owned by two flows, and never lost
     - unbounded
   * - ``formal-flw_bucket``
     - one miss handler per bucket, so no flow has two context fetches in flight
     - unbounded, 2 handlers
   * - ``formal-flw_park``
     - every park list and the wait list replay their packets in arrival order
     - bounded, 15 cycles, 2 entries
