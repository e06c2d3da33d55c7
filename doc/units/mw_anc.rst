mw_anc, anchor scanner
======================

mw_anc reads the payload of every scanned packet from mw_pbf, puts the flow's 15-byte tail in
front of it, and looks up every 4-, 8- and 16-byte window in a Bloom filter of its length
class. It hands the raw bytes and a hit vector to mw_ver in beats of up to 32 bytes, one beat
a cycle, and passes every record through unchanged apart from the tail slice of an EVICT.
Scanning starts while the frame is still arriving (cut-through), and the unit stalls only
when ``dn_ready`` is low.

The unit has four blocks in a row: the cell fetcher (``mw_anc_fetch``), the realignment
(``mw_anc_align``), the sequencer with the tail slice RAM (``mw_anc_seq``), and the hash and
Bloom stage with the output FIFO (``mw_anc_bloom``). Records wait in a 16-entry queue
(``mw_fifo_ram``) next to the fetcher and meet their beats again in the sequencer.
The Bloom stage instantiates one ``mw_anc_hash`` per class and window position (the three H3
hashes of a window) and one ``mw_anc_probe`` per partition and replica (the 64-Kbit RAM and
the bit select). Every instance of a class or of the probe is the same module, so
hierarchical synthesis maps each of them once, given that the slang front end's instance
caching is on as ``make synth`` sets it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``up_*``
     - in
     - record
     - Records from mw_tro, valid/ready
   * - ``dn_valid``, ``dn_ready``
     - out, in
     - 1, 1
     - One beat to mw_ver: a record, a lane beat, or both
   * - ``dn_ctl_valid``, ``dn_type`` .. ``dn_data``
     - out
     - record
     - Record part of the beat
   * - ``dn_lane_valid``, ``dn_lane``
     - out
     - 1, 392
     - Payload lane part of the beat (``PL_*`` fields of ``mw_stream.vh``)
   * - ``pbf_req_*``, ``pbf_rsp_*``
     - out/in
     - 1, 12, 2048
     - Cell reads on the scanner client of mw_pbf
   * - ``pbf_cur_handle``, ``pbf_cur_bytes``, ``pbf_cur_active``
     - in
     - 12, 14, 1
     - Progress of the frame being written, for cut-through
   * - ``tbl_*``
     - in
     - bus
     - Table writes, ``TBL_ANC_BLOOM`` only
   * - ``init_done``
     - out
     - 1
     - High one cycle after reset
   * - ``evt[1:0]``
     - out
     - 2
     - Event pulses, see below

Parameters are ``SLOTS`` (8,192), ``REPLICAS`` (32), ``REC_DEPTH`` (16, the record queue) and
``CELL_DEPTH`` (4, cells held or in flight).

Output stream
-------------

A START with ``ST_TRO_ACT = TRO_SCAN`` whose ``ST_FLW_STAT`` is not ``FLW_NONE`` is scanned.
Every other record passes alone, with no lane beat. A scanned packet leaves as follows:

1. The START, with the tail beat in the same transfer. The tail beat has ``PL_TAIL = 1``, the
   tail bytes (oldest first, 0 to 15 of them), ``PL_OFF = ST_STREAM_OFF`` minus the tail count,
   and no hits.
2. Data beats of the raw (unfolded) payload. Every data beat but the last carries exactly 32
   bytes, ``PL_OFF`` is the stream offset of byte 0, and hit bit ``32 * c + p`` says that the
   window of class ``c`` ending at byte ``p`` of the beat passed the filter. Windows reach back
   into earlier beats and into the tail.
3. The last data beat has ``PL_LAST = 1``. It carries the END in the same transfer when the
   END is already queued, and otherwise the END follows alone.

A scanned packet always has at least one data beat. When no byte is scanned (``ST_SCAN_LEN =
0``, or a frame that ends before ``ST_PAY_OFF + ST_SCAN_OFF``) that beat has a count of 0.
A 64-byte frame therefore crosses in two transfers, and back-to-back packets follow each
other with no idle cycle when ``dn_ready`` is high. Tokens take one transfer each and do not
stop the fetcher or the realignment.

Scan range and cut-through
--------------------------

The scanned bytes are frame bytes ``ST_PAY_OFF + ST_SCAN_OFF`` up to ``ST_SCAN_LEN`` bytes
further, cut at the frame's real length. The fetcher walks the frame's cells from the handle
and reads cell ``i`` only when the bytes it needs from it are in the cell RAM. While
``pbf_cur_active`` is high and ``pbf_cur_handle`` is the packet's handle, ``pbf_cur_bytes``
tells how far that is. A cell that is not the packet's last is read once it is whole and the
frame is known to go on, because only then is its link valid. The frame length is taken from
the END record waiting at the input, or from ``pbf_cur_bytes`` once mw_pbf has dropped
``pbf_cur_active`` with the packet's handle still up, whichever comes first. A truncated frame
therefore never leaves the fetcher waiting for bytes that will not come.

Cells before the first scanned byte are read for their link only (a trimmed retransmission
can start deep in the frame). Each read costs the mw_pbf read latency, so such a packet
starts later, and one cell read per packet is in flight at a time. Reads of different packets
overlap.

The realignment cuts cells into 32-byte chunks and shifts each beat by the scan start modulo
32, so a beat takes bytes from two neighbouring chunks. A packet's first two chunks are taken
together when they are in the same cell, and the realignment then spends one cycle per beat.
Only a packet whose first chunk ends a cell costs one cycle more. The output spends one
transfer more than the beats (the START), so the realignment and the fetcher, which can
start a new packet every cycle, run ahead of the output and fill the queue in front of the
sequencer.

Tail slice
----------

The tail slice RAM has one entry per slot: a 4-bit count and 15 bytes, byte 0 the oldest,
stored in ``CX_TAIL_CNT`` and ``CX_TAIL`` of the context. FILL writes it, EVICT reads it
into the record. A scanned packet starts from the slot's tail, or from no tail when
``ST_TRO_DISC`` or ``ST_NEWFLOW`` is set or the packet has no slot (``ST_FLW_STAT`` other than
``FLW_HIT``, ``FLW_FILLED`` or ``FLW_NEW``). ``ST_EPOCH_CHG`` keeps the tail. At an END with
``FSTAT_GOOD``, the slot's tail becomes the last 15 bytes of the tail followed by the scanned
bytes, so a packet shorter than 15 bytes keeps older tail bytes. Any other END leaves the
slot as it was.

All accesses to the tail RAM happen in the sequencer in stream order. The read for a record
is issued as it enters the sequencer's register, and the newest write (slot and value) is
kept and forwarded to a read of the same slot, so back-to-back packets of one flow need no
gap. There is no reset sweep of the RAM because every slot gets a FILL before its first
packet.

Bloom filters and hashing
-------------------------

Bytes are folded (A to Z become a to z) for hashing only. For class ``c`` (windows of 4, 8
and 16 bytes) and hash ``k`` (0 to 2), the index of a window is the XOR, over window byte
``j`` (0 is the first byte) and bit ``b``, of bit ``b`` of the byte times the 16-bit constant
``Q[c][k][j][b]``. The constants are in ``rtl/anc/mw_anc_h3.vh``, written by
``scripts/gen_h3.py`` from a fixed seed. ``ANC_H3_Q`` holds entry ``((c * 3 + k) * 16 + j) * 8
+ b``. ``ANC_H3_COL`` holds the same constants as 128-bit columns, one per index bit, which
the RTL uses.

A window hits when bit ``index`` is set in all three partitions of its class. A window that
starts before the first byte of the tail does not hit. Each partition is 65,536 bits in
``mw_ram_1r1w`` of 128 words of 512 bits, stored ``REPLICAS`` times, so 32 replicas give 32
lookups a cycle per partition (288 RAMs, 18 Mbit). With fewer replicas a beat takes ``32 /
REPLICAS`` cycles, and ``REPLICAS`` must be a power of two.

.. list-table:: ``TBL_ANC_BLOOM`` entry
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``addr[10:9]``
     - Class, 0 to 2
   * - ``addr[8:7]``
     - Hash, 0 to 2
   * - ``addr[6:0]``
     - Word of the partition
   * - ``data[511:0]``
     - Bit ``i`` is partition bit ``512 * word + i``

A write updates every replica one cycle after ``tbl_valid``. Other addresses (class or hash 3,
or ``addr[23:11]`` not zero) are ignored, and ``tbl_bank`` is not used because the filters
have no bank. A lookup in the same cycle as a write to its word may see the old word. The
filters are not cleared at reset.

Pipeline and backpressure
-------------------------

The sequencer hands one item a cycle to the hash stage. The hash stage registers the item
and computes the 288 indices, the replicas are read in the next cycle, and the bits are
combined into the output FIFO (4 entries). The sequencer issues an item only when the FIFO has
room for every item in flight, so nothing inside the pipeline stalls, and ``dn_ready`` low
only fills the FIFO and then the queues behind it. The record queue lets the input run up to
16 records ahead of the output. ``up_ready`` is low in reset and in the first cycle after it.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Pulse
   * - ``evt[0]`` (``EVT_ANC_CANDIDATE``)
     - One per lane beat sent with at least one hit bit, one cycle after the transfer
   * - ``evt[1]`` (``EVT_ANC_STALL``)
     - One per cycle in which a beat waits with ``dn_ready`` low

Verification
------------

The unit test (``make test-anc``, ``dv/unit/anc``) drives the unit at ``SLOTS = 64`` and full
replication against a C++ model of the cell RAM. Frames are written at random rates, with
progress published by the byte or in whole cells as mw_pbf does, with stale bytes in unwritten cells and links that are
valid only once a cell is written and the frame goes on. Reads return after 1 to 6 cycles in
order. Bloom images are built from random anchors and random extra bits with the H3 constants
in ``ANC_H3_Q``, and every hit bit of every beat is checked against the reference functions
of ``dv/model/ref/mw_ref_bloom.h`` (``hit_vector`` over the tail and the scanned bytes), which
also give the table words. The testbench's own H3 evaluation cross-checks the reference on
every fourth beat. The test also checks every record, the tail
beat, each byte once and in order with its offset, the tail slices seen in EVICT records and
the event pulses. Truncated frames, bad END status, discontinuities, new flows, packets with no
slot, empty scans, starts past the first cell, tokens between packets, backpressure and two
resets in mid-traffic are in the random runs. In the first cycle after each reset a FILL and a
Bloom write are offered, and the changed Bloom word is checked through later hits.
``make test-anc-phased`` runs the random part with 4 replicas (8 lookup cycles a beat).

.. list-table:: Measured in the unit test (pbf read latency 2 or 3 cycles)
   :header-rows: 1
   :widths: 60 40

   * - Run
     - Result
   * - 120 packets of 1 to 120 bytes with tokens between them, frames in place
     - 444 transfers, no idle cycle after the first data beat
   * - 12 packets of 1,400 to 1,460 bytes
     - 548 transfers, no idle cycle
   * - Lone packets of 6 to 8,942 bytes written at 32 bytes a cycle in whole cells, last
       byte in the cell RAM to last beat out
     - 13.6 cycles mean, 16 at most

The transfer counts equal one per START and tail, one per data beat (with the END on the
last) and one per token, which is the most the output can carry.

Limits
------

Scanning follows the packet buffer's cut-through rule: the START of a packet must reach the
unit after mw_pbf has taken the frame's first beat. The read latency of mw_pbf must stay below
about 7 cycles for a long packet to be scanned at 32 bytes a cycle, because the next cell's
index comes with the previous cell. A frame's END is needed before the next packet's fetch
starts, which the packet-serial stream gives anyway.
