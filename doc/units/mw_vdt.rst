mw_vdt, verdict and egress
==========================

mw_vdt is the last unit of the stream. It decides every packet when its END arrives, sends
passed frames out on ``m_axis`` in stream order and returns the cells of every frame to
mw_pbf. At START it reads the flow's blocked bit and drop sequence from its slot RAM, and at
END it combines the frame status, mw_tro's decision, the rule result from mw_rul, the
header-only result from mw_hcl and the parse status into one verdict with one counted
reason (see Verdicts in the specification). An alerting packet makes one 64-byte record for
mw_hif. EVICT records end here: mw_vdt adds its slice and returns the whole context to
mw_flw.

The unit has three blocks: the decision pipeline with the slot RAM, the alert queue and the
context port (``mw_vdt``), egress (``mw_vdt_egress``), and the mirror requests with the free
port (``mw_vdt_mirror``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``up_*``
     - in
     - record
     - Records from mw_rul
   * - ``pbf_req_*``, ``pbf_rsp_*``
     - out, in
     - 12, 2048 + 12
     - Egress reads of mw_pbf, a whole cell and the next cell's index per request
   * - ``free_*``
     - out
     - 12, 6
     - Release of a frame: handle and cell count from its END
   * - ``m_axis_t*``
     - out
     - 512
     - Passed frames, ``tkeep`` all ones except on the last beat, ``tuser`` 0
   * - ``ev_*``
     - out
     - 1024
     - Evicted context with slot, flow index and ``ev_static_dirty``
   * - ``al_*``
     - out
     - 512
     - Alert records
   * - ``mir_valid``, ``mir_ready``, ``mir_handle``, ``mir_len``
     - out, in, out, out
     - 1, 1, 12, 14
     - Mirror requests to mw_hif, the frame's first cell and its length
   * - ``mir_done``
     - in
     - 1
     - One pulse per request, in request order, once mw_hif no longer needs the cells
   * - ``parse_action``
     - in
     - 1
     - 1 drops packets with a parse error or a long header
   * - ``fail_mode``
     - in
     - 16
     - 1 in bit g drops the packets of rule group g on a set or chain overflow
   * - ``time_now``
     - in
     - 64
     - Timestamp of alert records
   * - ``done_valid``, ``done_epoch``
     - out
     - 1, 8
     - One pulse per released frame, with its ``ST_EPOCH``
   * - ``held_done_valid``, ``held_done_epoch``
     - out
     - 1, 8
     - One pulse per good END of a held packet, with its ``ST_EPOCH``
   * - ``held_left_valid``
     - out
     - 1
     - With ``held_done_valid`` when the held packet is not kept (neither ``ST_TRO_SPLIT`` nor
       ``ST_TRO_COPY``), so its frame leaves the epoch count of mw_csr
   * - ``init_done``
     - out
     - 1
     - High from the second cycle after reset (no sweep, as in mw_tro)
   * - ``evt``
     - out
     - 10
     - Event pulses, see below

``SLOTS`` (default 8,192) sets the number of cache slots.

Slice
-----

The slot RAM (``SLOTS`` x 38 bits) holds ``CX_BLOCKED``, ``CX_DROP_SEQ_VALID``,
``CX_DROP_SEQ`` (32 bits) and four bits that are not part of the context: a dirty bit and the
three carry bits of a split resend (see Held frames and split resends). FILL loads the first
three from the record and clears the other four. EVICT reads the first three into the record
at their context positions, sends the context on ``ev_*`` with ``ev_static_dirty`` = dirty, and
clears the slot, so the carry never leaves the unit. Only packets with ``FLW_HIT``,
``FLW_FILLED`` or ``FLW_NEW`` use a slot.

The dirty bit is set at the END of any packet that carried ``ST_NEWFLOW`` or
``ST_EPOCH_CHG``, whatever its status, because the key or the header list of the static beat
may have changed by then. It is a safe approximation: the static beat is written back after
every such flow even where mw_rul left its header list unchanged. Since mw_tro sets
``ST_EPOCH_CHG`` in decision order, a flow whose packets change epoch around a drain can get
a write-back more than mw_flw's own epoch comparison would ask, which is harmless.

Verdict
-------

The rule verdict is bits 1:0 of ``EN_RUL_ACT`` when ``EN_RUL_VALID`` is set. mw_rul keeps the
highest verdict of the matched content rules there, so the two bits are a code, and code 3
counts as pass. The header-only action ``ST_HO_ACT`` (when ``ST_HO_VALID`` is set) is not a
code but the OR of the action masks of every matching header rule, so its drop bit (0) and
block bit (1) can both be set. We take the header-only verdict as block when bit 1 is set,
else drop when bit 0 is set, else pass. The combined verdict is the higher of the two (block
over drop over pass), and the combined action is that verdict in bits 1:0 with the alert and
mirror bits of both ORed in. For example, header rule 20 in the drop mask and header rule 21
in the block-flow mask on one packet give ``ST_HO_ACT`` = 3, which blocks the flow.

At a good END the slice changes as follows:

* a combined verdict of block sets the blocked bit, whatever the drop reason;
* a TCP packet that was scanned (``TRO_SCAN`` with ``ST_SCAN_LEN`` > 0) and is dropped by
  rule (``VDT_DROP_RULE``) or for a set or chain overflow under fail closed
  (``VDT_DROP_FAIL``) saves its first new sequence number, ``TCP_SEQ + SYN + ST_SCAN_OFF``,
  unless a drop sequence is already saved. The SYN term makes the number right for a SYN that
  carries data.

mw_tro has already moved the flow's next past a scanned segment at its good END, before
either of these verdicts is known. Without the saved number, the sender's retransmission would
be trimmed as old data and pass unscanned. The other drops save nothing. mw_tro's own drops
(``TRO_DROP``) are never scanned and leave next alone, a bad END commits nothing in mw_tro, a
blocked flow drops every later packet anyway, a packet with a parse error carries no slot, and
a segment that covers the drop sequence finds one saved.

mw_tro's drops count ``VDT_DROP_FAIL``, except a copy of held bytes (``ST_TRO_REASON`` =
``TRO_RSN_HELD_COPY``), which counts ``VDT_DROP_TCP`` as a drop by the TCP ordering rules. It
takes the place of ``VDT_DROP_FAIL`` in the order of the verdict table, so a blocked flow still
counts ``VDT_DROP_BLOCKED`` first. Like any drop ahead of the rule verdict, it makes no alert
and no mirror copy.

A packet covers the saved drop sequence D when it is TCP, has L > 0 payload bytes, and
``(D - TCP_SEQ - SYN) mod 2^32 < L``. The drop sequence is never cleared while the flow is
cached, so the flow's later retransmissions of that byte are all dropped.

The alert record is made when the packet ends in ``VDT_PASS``, ``VDT_DROP_RULE`` or
``VDT_DROP_PARSE`` and ``EN_RUL_ALERT_VALID`` is set or the header-only action has the alert
bit. A content rule is named first
(``EN_RUL_ALERT_RULE``), otherwise the header rule (``ST_HO_RULE``) with the header-only flag.
Addresses are in wire byte order (the first address byte on the wire at record byte 0), the
packet length is ``EN_FRAME_LEN``, the action byte is the combined action, the stream offset
is ``ST_STREAM_OFF`` and the timestamp is ``time_now`` in the cycle of the decision.

Held frames and split resends
-----------------------------

A START with ``TRO_HOLD``, or with ``ST_TRO_SPLIT`` (a split pass, see Split resend in the
mw_tro unit document), leaves its frame to mw_tro at a good END. The frame goes to neither
queue, no ``VDT_PASS`` or ``VDT_DROP_*`` is counted, no mirror copy is asked for, and
``held_done`` pulses. A bad END drops the frame as usual.

``held_left_valid`` pulses with ``held_done`` only for a packet that is simply held, whose
frame leaves the epoch count of mw_csr until it comes back. A split pass or a copy split or
held again is kept. mw_tro re-injects it with the stamp of its first pass, so the frame stays
in flight under that epoch until the ``done`` of its last pass (or until mw_tro reports it
lost). For example, a split
resend stamped 4 pulses ``held_done`` alone at its pass 1, and its copy, still stamped 4, pulses
``done_valid`` with epoch 4 when its cells are freed.

A split pass was scanned, so its good END makes the alert record and the slice changes above
from the verdict that it would have had. The rest of that verdict needs the frame, which
leaves only after its last pass, so the split pass writes it into three carry bits of its
slot:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Carry bit
     - Set by a kept split pass whose verdict would have been
   * - mirror
     - ``VDT_PASS``, ``VDT_DROP_RULE`` or ``VDT_DROP_PARSE``, with the mirror bit in its action
   * - rule drop
     - ``VDT_DROP_RULE``
   * - fail drop
     - ``VDT_DROP_FAIL``, a set or chain overflow under fail closed

The header-only action is left out of every split pass, because the frame's last pass is
matched by mw_hcl again and takes it then, so a header-only alert is made once.

The frame comes back with ``ST_TRO_COPY`` set. A copy that is split again ORs its own verdict
into the carry and is kept, and a copy held again with ``TRO_HOLD`` leaves the carry alone.
The END of a copy that is neither is the frame's last pass. It takes the carry into its
verdict and clears it, and a bad END clears it too. In the verdict table, a carried fail drop
counts ``VDT_DROP_FAIL`` with the frame's own fail drops, and a carried rule drop counts
``VDT_DROP_RULE`` just ahead of the drop-sequence row, because the copy usually covers the
drop sequence that its own pass 1 saved. A carried mirror is ORed into the mirror bit of the
frame's action, so a pass, rule drop or parse drop asks for one copy and counts ``VDT_MIRROR``
once, even when both passes matched a mirror rule. The alert record of the last pass keeps
its own action byte. A re-injected held segment, which has no ``ST_TRO_COPY``, neither takes
nor clears the carry.

For example, take next at N, N+50 to N+99 held, and the resend N to N+149 with a drop rule
matching in N+10 to N+21. Pass 1 scans N to N+49, writes the rule's alert record, sets the
carried rule drop and, when the flow has no drop sequence yet, saves N. The drain sends N+50
to N+99, which is forwarded, and then the copy, scanned for N+100 to N+149. The copy counts
``VDT_DROP_RULE`` from the carry, whether it covers N or the flow had saved an earlier drop
sequence that it does not cover. With a mirror rule in place of the drop rule, the copy is
forwarded and mirrored.

The carry is cleared by the slot's FILL and EVICT. mw_flw never picks the way of a draining
flow as a victim (see Draining flows in the mw_flw unit document), so the carry of a split
frame stays in place until its last pass. A first split pass (without ``ST_TRO_COPY``) writes
the carry afresh instead of ORing, so bits left by a copy that never came back (a held frame
lost to a DRAM error response) are overwritten by the flow's next split pass and never reach
another frame. The carry bits share the slice's RAM word, so the
forwarding of the slot RAM (see Pipeline and queues) covers them for back-to-back packets of
one slot.

Pipeline and queues
-------------------

Three stages move together: stage 0 reads the slot RAM, stage 1 takes its data, and stage 2
keeps the START's fields in registers and decides at END. The slot RAM is the common
``mw_slot_ram``, which forwards every write to the slot read from the cycle of the read on, so
a write by stage 2 in the cycle of the read or later reaches stage 1. The decision pushes the frame into one of two queues
and the alert record into a third:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Queue
     - Entries
     - Content
   * - pass
     - 8
     - handle, cells, frame length, epoch of frames to send
   * - drop
     - 4
     - handle, cells, epoch of frames to release at once
   * - alert
     - 4
     - alert records waiting for ``al_ready``

The stream stops (``up_ready`` low) while stage 2 holds an END and any of the three queues is
full, or holds an EVICT while the previous context has not left on ``ev_*``. mw_hif is
expected to take alert records at once, so the alert queue fills only in a burst.

Egress
------

Egress takes frames from the pass queue in order. It requests the first cell (the handle) at
once, and each later cell as soon as the response to the previous one gives its index. The
first cell of the next frame is requested in the cycle after the last cell of the current
frame. A request is made only when the three-cell buffer has room for its response, because
mw_pbf cannot hold a response back. Beats leave the buffer at one per cycle while ``tready``
is high. A cell of a frame that is not the last holds 256 bytes (four beats). The last beat of
a frame keeps ``EN_FRAME_LEN mod 64`` bytes (64 when that is 0) from byte 0.

When the last beat of a frame has been loaded into the output register, the frame's cells
have all been read, and its release goes to a two-entry queue. The free port takes that queue
first and the drop queue otherwise, and a choice offered and not taken is held until taken.
The release then passes ``mw_vdt_mirror`` on its way to the free port of mw_pbf.

From an END taken by stage 0 to the first beat on ``m_axis`` takes 8 cycles when egress is
idle and the first cell is granted at once. With a cell granted every time, egress sends one
beat every cycle (measured 1.000 beats a cycle over 1,518-byte frames in ``test-vdt``).

Mirror requests and the free port
---------------------------------

A packet whose verdict row allows it (pass, rule drop or parse drop) and whose combined action
has the mirror bit asks for a copy. ``mw_vdt_mirror`` has eight tags. If the tag at its tail is
free, the packet takes it, its handle and length enter the eight-entry request queue towards
mw_hif, and its pass or drop queue entry carries the mirror bit and the tag. If all eight tags
are in use, the copy is dropped and ``VDT_MIRROR_BUSY`` counts it, so the verdict stream never
waits for the host. The frame itself is decided and sent as usual.

Every release from egress passes through ``mw_vdt_mirror``. A release without the mirror bit
goes on to the free port of mw_pbf. A release with it is parked under its tag at once, so
egress is not held. mw_hif pulses ``mir_done`` once per request, in request order, when it has
read the frame's last cell, which marks the next tag finished. The parked frame of the oldest
tag is freed once it is both parked and finished, and it takes the free port ahead of the
frames that pass straight through. A choice offered and not taken is held until taken.
``done_valid`` pulses in the cycle after each free with the frame's epoch, for mw_csr's swap
drain. ``held_done_valid`` and ``held_done_epoch`` report a held packet's END, which frees no
cells, and ``held_left_valid`` marks those whose frame is not kept.

Mirrored frames keep their cells longer, up to the host's descriptor read latency plus the
copy, and at most four frames (144 cells) are held this way. The cell RAM budget of mw_pbf is
four single-port banks against 0.4 writes and 0.75 reads a cycle at 64-byte frames, or 1.5
reads with every frame mirrored. That leaves more than half the bank cycles free, so the mirror
client slows egress only through the round-robin wait of at most three cycles per cell that
any client may see, never through the host.

Events
------

Every decided packet counts exactly one of bits 0 to 5 and 8, in the cycle after its END
leaves stage 2.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Counter
     - Counts
   * - 0
     - ``VDT_PASS``
     - frames passed
   * - 1
     - ``VDT_DROP_RULE``
     - drops by rule or header-only verdict
   * - 2
     - ``VDT_DROP_BLOCKED``
     - drops of blocked flows
   * - 3
     - ``VDT_DROP_FRAME``
     - drops for END status other than ``FSTAT_LOST``
   * - 4
     - ``VDT_DROP_PARSE``
     - drops for a parse error or long header with ``parse_action``
   * - 5
     - ``VDT_DROP_FAIL``
     - drops by mw_tro other than of held copies, and drops for a set or chain overflow under
       fail closed
   * - 6
     - ``VDT_ALERT``
     - alert records made
   * - 7
     - ``VDT_MIRROR``
     - good packets whose combined action has the mirror bit
   * - 8
     - ``VDT_DROP_TCP``
     - drops of segments covering the saved drop sequence, and mw_tro's drops of copies of
       held bytes
   * - 9
     - ``VDT_MIRROR_BUSY``
     - mirror verdicts whose copy was dropped with all eight tags in use

Test
----

``make test-vdt`` builds real frames (Ethernet, IPv4 or IPv6, TCP or UDP, and frames that
are not flows), fills the START fields from the reference parser in ``dv/model/ref``, and
checks each packet against the verdict table implemented in the testbench with the reference
``verdict_max``. A C++ model of mw_pbf holds the frames in linked cells, grants requests at
random and answers two cycles later. The testbench checks that every frame is sent once with
its bytes intact or released once with one counted reason, that cells are requested in order
and only for passed frames, the alert records byte for byte, the evicted contexts and the
done pulses. Phases add backpressure on ``m_axis``, the free port, the alert port and the
context port, lost grants, frames up to 9,216 bytes, a reset with frames in flight and a
record offered in the first cycle after reset, and a phase of 1,518-byte frames that measures
the egress rate. The testbench also acts as mw_hif: it takes mirror requests with random
backpressure and answers each with ``mir_done`` after a random copy time. It checks that the
requests come in END order with the frame's handle and length, that no mirrored frame is
freed before its ``mir_done``, and that the verdicts without a request equal the
``VDT_MIRROR_BUSY`` count. A last phase repeats the egress-rate phase with every frame
mirrored and each copy ending 1 to 41 cycles after its request. Egress keeps 1.000 beats a
cycle, and 67 of 338 copies are dropped busy, because the ENDs come faster than line rate
there and a tag stays in use until its frame has left. A second build at 8,192 slots runs one random phase. The checker
``mw_vdt_chk`` holds the handshakes, the ``tkeep`` rules, one reason per decision, the cell
credit, the done pulses, ``held_left_valid`` only with ``held_done_valid``, the mirror request
hold and that a parked frame is freed only when its copy has finished.

Two directed phases give packets and evictions whose verdicts, alert action bytes and slices
are written out by hand. ``fail-closed-resend`` drops segments for a chain or set overflow
under fail closed (a plain one, one that overlaps old bytes, a SYN with data) and checks that
each resend is dropped as ``VDT_DROP_TCP``. Beside them, fail open, a drop by mw_tro, a UDP
datagram and a flow with an earlier drop sequence save nothing. ``header-only-mask`` gives
header-only actions with both drop and block set, alone and with content rule results, and a
content rule of code 3. ``split-carry`` follows split resends through their passes and checks
each frame's counted reason, mirror request and alert records: a mirror matched in pass 1
only or in both passes (one copy), a drop in pass 1 with and without an earlier drop sequence
(``VDT_DROP_RULE``), a fail-closed overflow in pass 1, a copy split twice, a copy held again, a
copy with a bad END, held segments re-injected between pass 1 and the copy, and a FILL or an
EVICT between them, which clear the carry. It also drops a sender's copy of held bytes
(``VDT_DROP_TCP``, no alert or mirror from its header-only action) beside another drop by mw_tro
(``VDT_DROP_FAIL``). The random phases split 8% of the scanned TCP segments, mark one packet
of a cached flow in five as a copy, and give ``TRO_RSN_HELD_COPY`` to some of mw_tro's drops.
The testbench keeps the carry of each slot in its verdict table, so kept frames, carried
verdicts and their clearing by FILL and EVICT are also checked under backpressure and across
a reset. Every ``held_done_valid`` pulse is also checked against ``held_left_valid``, which
must be set exactly for a good END of a plain hold (``TRO_HOLD`` without ``ST_TRO_SPLIT`` or
``ST_TRO_COPY``). ``held-left`` walks plain holds, split passes, copies held or split again,
and a bad END of each, which pulses neither, and ``held-random`` holds 15% of the cached TCP
segments under backpressure and a reset. Both builds run the directed phases, and
``+phase=NAME`` on the testbench's command line runs one phase alone.
