Milkweed-DPI interface
======================

This document is what the block shows at its ports: signals, registers, table formats, the
layout of its DRAM regions and host rings, and the outcome wherever two requests can meet on
one address or resource. The reference model and the tests are written from it. The
behaviour behind it is described in ``spec.rst``.

Clock and reset
---------------

The block has one clock, ``clk``, at 400 MHz (2.5 ns), and one active-low reset, ``rst_n``.
``rst_n`` is asserted asynchronously and must be released synchronously to ``clk`` by the
integrator's reset synchronizer. There is no other clock domain, so a reset always resets the
whole block.

While ``rst_n`` is low every ready and valid output is low. After ``rst_n`` rises, the units
clear the state they rely on (free lists, valid bits, slot RAM valid flags). This takes at most
8,192 cycles. ``s_axis_tready`` then stays low until software has set the DRAM regions and
written ``FLOW_START``, and the flow table's bucket directory has been written to zero in DRAM
(the last B response seen). ``STATUS.INIT_DONE`` reads 1 from that point. An access may be offered
on the AXI4-Lite port from the first cycle after ``rst_n`` rises. Its ready signals rise one
cycle later, so that access is taken in the second cycle.

A reset in mid-traffic loses every frame inside the block and every on-chip flow context.
Frames that were partly received are not completed on ``m_axis``, and an egress frame cut by
the reset ends without ``tlast``. The DRAM contents stay, but the directory sweep after the
next ``FLOW_START`` invalidates every flow, so no flow from before the reset is found again.
Host ring producer indices restart at zero, so software must reset its consumer index too.

Tables, pools and Bloom filters keep their contents through a reset, and bank 0 is active
after it, so software that had swapped writes the rules it wants into bank 0 (or writes bank 1
and swaps) before ``FLOW_START``. The DRAM and host AXI slaves must be reset with the block.

Ports
-----

.. list-table:: Top-level ports of ``mw_top``
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asynchronous assertion, synchronous release
   * - ``s_axis_tdata``
     - in
     - 512
     - Frame bytes from the MAC. Byte 0 (bits 7:0) is the first byte on the wire
   * - ``s_axis_tkeep``
     - in
     - 64
     - Valid bytes. All ones except on the last beat, where bytes are contiguous from byte 0
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s_axis_tuser``
     - in
     - 1
     - MAC error, sampled on the last beat only
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - AXI4-Stream handshake
   * - ``m_axis_t*``
     - out
     - as above
     - Frames to the switch, unchanged, ``tuser`` always 0, ``tready`` from the switch
   * - ``m_axi_dram_*``
     - master
     - 512 data, 40 address, 8 ID
     - AXI4 to the DRAM controller. INCR bursts of 64-byte beats, ``AxSIZE`` = 6, all strobes set
   * - ``m_axi_host_*``
     - master
     - 256 data, 64 address, 4 ID
     - AXI4 to host memory. INCR bursts of 32-byte beats, ``AxSIZE`` = 5. Writes of alert
       records and mirror copies, and reads of one to eight mirror descriptors
   * - ``s_axil_*``
     - slave
     - 32 data, 16 address
     - AXI4-Lite control. ``AxPROT`` is not used
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. It is driven
       from a flop, so it changes only at a rising edge of ``clk``

Frames on ``s_axis`` carry no FCS. A frame may be 60 to 9,216 bytes long. Each frame is
forwarded on ``m_axis`` exactly once or dropped, and dropped frames are counted by reason.
``m_axis`` keeps the order of the frames of each flow. Frames of different flows may leave in
a different order than they arrived (a frame that waits for its flow context is passed by
frames of flows that hit).

The DRAM master drives ``AxBURST`` = INCR, ``AxCACHE`` and ``AxPROT`` as zero (not on the
ports), and never issues a burst that crosses a 4 KiB boundary. It accepts responses in any
order across IDs and in order within an ID. ``RRESP`` or ``BRESP`` of SLVERR or DECERR is
counted and passed to the unit that made the request.

Registers
---------

All registers are 32 bits wide at 32-bit aligned offsets. Writes with partial strobes update
only the strobed bytes. An access to an offset not listed reads 0 and is ignored on write, with
an OKAY response. Reset values are 0 unless stated.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D570001
   * - 0x0004
     - ``STATUS``
     - RO
     - bit 0 ``INIT_DONE``, bit 1 ``SWAP_PENDING``, bit 2 ``ACTIVE_BANK``
   * - 0x0008
     - ``CONTROL``
     - WO
     - bit 0 ``SWAP`` requests an epoch swap (see Rule versions below), bit 1
       ``COUNTER_CLEAR`` zeroes every counter. Both are pulses and read as 0
   * - 0x000C
     - ``EPOCH``
     - RO
     - bits 7:0 epoch stamped on new frames
   * - 0x0010
     - ``PARSE_ACTION``
     - RW
     - bit 0: 1 drops frames with a parse error or headers beyond 256 bytes after header-only
       rules, 0 forwards them by the header-only verdict
   * - 0x0014
     - ``FAIL_MODE``
     - RW
     - bit g: 1 is fail closed for rule group g, 0 is fail open
   * - 0x0018
     - ``HOLD_TIMEOUT``
     - RW
     - bits 15:0, ticks a flow's first held segment may wait before its fail mode is taken,
       0 for no timeout
   * - 0x001C
     - ``IDLE_TIMEOUT``
     - RW
     - bits 15:0, ticks without a packet before aging removes a flow
   * - 0x0020
     - ``CLOSE_TIMEOUT``
     - RW
     - bits 15:0, the same after FIN or RST
   * - 0x0024
     - ``AGING_RATE``
     - RW
     - bits 15:0, buckets the aging engine visits each tick, 0 stops it
   * - 0x0028
     - ``TICK_DIV``
     - RW
     - bits 15:0, clock cycles per tick, 0 stops the tick. Reset value 40,000 (100 us)
   * - 0x0040 to 0x0064
     - ``*_BASE_LO``, ``*_BASE_HI``
     - RW
     - 40-bit DRAM base of the directory (``DIR``), contexts (``CTX``), matched sets (``SET``),
       held frames (``HELD``) and the stash (``STASH``). ``LO`` holds bits 31:0, ``HI`` bits 39:32.
       ``HELD`` must be a multiple of 4 KiB, because mw_tro cuts its bursts at the 256-byte
       cells of a held slot
   * - 0x0068
     - ``BUCKETS_LOG2``
     - RW
     - bits 4:0, the directory has 2^n buckets of four ways, n from 9 to 21
   * - 0x006C
     - ``FLOW_START``
     - WO
     - writing 1 starts the directory sweep. ``STATUS.INIT_DONE`` rises when it ends
   * - 0x0080, 0x0084
     - ``ALERT_BASE_LO``, ``ALERT_BASE_HI``
     - RW
     - 64-bit host address of the alert ring, 64-byte aligned
   * - 0x0088
     - ``ALERT_SIZE_LOG2``
     - RW
     - bits 4:0, the ring has 2^n records, n from 4 to 15
   * - 0x008C
     - ``ALERT_PROD``
     - RO
     - bits 15:0, count of records written, modulo 2^16
   * - 0x0090
     - ``ALERT_CONS``
     - RW
     - bits 15:0, count of records software has consumed, modulo 2^16
   * - 0x0094
     - ``IRQ_COUNT``
     - RW
     - bits 15:0, records that raise the interrupt at once
   * - 0x0098
     - ``IRQ_TIMER``
     - RW
     - bits 15:0, units of 256 cycles after the first unsignalled record before the interrupt
       is raised anyway, 0 disables the timer
   * - 0x009C
     - ``IRQ_STATUS``
     - RW1C
     - bit 0 alert ring, bit 1 mirror ring, bit 2 swap drained
   * - 0x00A0
     - ``IRQ_ENABLE``
     - RW
     - bit 0 alert ring, bit 1 mirror ring, bit 2 swap drained
   * - 0x00C0, 0x00C4
     - ``MIRROR_BASE_LO``, ``MIRROR_BASE_HI``
     - RW
     - 64-bit host address of the mirror descriptor ring, 32-byte aligned
   * - 0x00C8
     - ``MIRROR_SIZE_LOG2``
     - RW
     - bits 4:0, the ring has 2^n descriptors, n from 4 to 15
   * - 0x00CC
     - ``MIRROR_PROD``
     - RO
     - bits 15:0, count of completions written, modulo 2^16
   * - 0x00D0
     - ``MIRROR_POST``
     - RW
     - bits 15:0, count of descriptors software has posted, modulo 2^16
   * - 0x0100
     - ``TBL_SELECT``
     - RW
     - bits 5:0 table identifier, bit 8 bank to write
   * - 0x0104
     - ``TBL_ADDR``
     - RW
     - bits 23:0 entry address
   * - 0x0108
     - ``TBL_COMMAND``
     - WO
     - writing 1 writes ``TBL_DATA`` to the selected entry
   * - 0x0140 to 0x017C
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - entry data, ``TBL_DATAi`` holds bits 32i+31 to 32i
   * - 0x1000 to 0x13FC
     - ``COUNTERn``
     - RO
     - 128 event counter slots of 64 bits, the low word at 0x1000 + 8n and the high word at
       0x1004 + 8n. Counters 0 to 103 are built and the rest read 0. See the counter pair
       rule below

Tables have no read-back. ``TBL_COMMAND`` completes in one cycle, before the write response.

Counters wrap at 2^64. Every counter counts one per event.

A 64-bit value reads atomically in either half order. A read of either word of counter n
samples all 64 bits and keeps the other word. The next read of that other word of the same
counter returns the kept word and ends the pair. Any other counter read, including the same
word again, starts a new pair from a new sample. Reads of registers that are not counters may
come between the two halves and do not end the pair. ``COUNTER_CLEAR`` does not touch a kept
word, so a pair read across a clear returns one consistent value from before the clear.

.. list-table:: Event counters
   :header-rows: 1
   :widths: 6 26 68

   * - n
     - Name
     - Counts
   * - 0
     - ``PRS_FRAME``
     - frames accepted on ``s_axis``
   * - 1
     - ``PRS_MAC_ERR``
     - frames with ``tuser`` set on the last beat
   * - 2
     - ``PRS_TRUNC``
     - frames shorter than their IP length says
   * - 3
     - ``PRS_OVERSIZE``
     - frames over 9,216 bytes
   * - 4
     - ``PRS_RUNT``
     - frames under 60 bytes
   * - 5
     - ``PRS_PARSE_ERR``
     - frames with a malformed header
   * - 6
     - ``PRS_HDR_LONG``
     - frames whose headers end beyond byte 256
   * - 7
     - ``PRS_NONFLOW``
     - frames that are not TCP or UDP flows (other protocols, IP fragments, non-IP)
   * - 8
     - ``HCL_HDR_OVF``
     - packets matching more than 16 header rules
   * - 9
     - ``HCL_HO_MATCH``
     - packets with a header-only action, counted at each classification
   * - 10 to 17
     - ``FLW_*``
     - hits, misses, new flows, table-full events, evictions, parked packets, DRAM errors,
       stash inserts
   * - 18 to 25
     - ``TRO_*``
     - in-order segments, retransmissions trimmed whole, partial overlaps (anomaly),
       out-of-order segments, fail-open events, fail-closed events, RST segments, and
       counter 25 is reserved (drops for the drop sequence are counted as ``VDT_DROP_TCP``)
   * - 26, 27
     - ``PBF_*``
     - cycles a reservation waited for cells, re-injected frames written
   * - 28, 29
     - ``ANC_*``
     - beats with an anchor hit, stall cycles
   * - 30 to 33
     - ``VER_*``
     - match events, false candidates, chains lost by a chain overflow, candidates cut by the
       end of a segment that carries no chains (UDP, or a flow without a cache slot)
   * - 34 to 37
     - ``RUL_*``
     - content events, rule checks (full checks only, group lines are counter 83), rule
       matches, set overflows
   * - 38 to 45
     - ``VDT_*``
     - passed frames, drops by rule, drops of blocked flows, drops of bad frames, drops for
       parse errors, drops by a fail mode or by mw_tro (other than copies of held bytes), alert
       records made, mirror requests made
   * - 46 to 49
     - ``HIF_*``
     - alert records written, alert records dropped (ring full), mirrored frames written,
       mirrored frames dropped
   * - 50 to 53
     - ``MEM_*``
     - DRAM reads, DRAM writes, read error responses, write error responses
   * - 54
     - ``VDT_DROP_TCP``
     - TCP segments dropped by the ordering rules: they cover a saved drop sequence, or mw_tro
       dropped them as a copy of held bytes (``TRO_HELD_COPY``)
   * - 55 to 62
     - ``TRO_*``
     - segments held (``TRO_HELD``), held-segment overflows that took the fail mode
       (``TRO_HOLD_OVF``), frames re-injected (``TRO_REINJ``), packets deferred behind a
       drain (``TRO_DEFER``), drains started (``TRO_DRAIN``), held frames lost because their
       hold move's write or their re-injection read got a DRAM error response
       (``TRO_HELD_ERR``, once a frame), hold timeouts that took the fail mode
       (``TRO_HOLD_TIMEOUT``), held frames dropped by a fail-closed timeout
       (``TRO_HELD_DROP``)
   * - 63
     - ``TRO_HELD_COPY``
     - copies of held bytes dropped because the held copy has not been decided yet
   * - 64 to 71
     -
     - reserved, read 0
   * - 72
     - ``VER_CHAIN_SAVE``
     - pending chains saved at a segment end (at most 4 a segment)
   * - 73
     - ``VER_CHAIN_RESUME``
     - pending chains resumed at the start of a segment
   * - 74
     - ``VER_CHAIN_DROP``
     - saved chains dropped by a discontinuity or an epoch change
   * - 75 to 79
     -
     - reserved, read 0
   * - 80 to 83
     - ``RUL_*``
     - checks of rules with modifiers, list entries read after the first, shared index
       reads, group lines checked
   * - 84 to 87
     -
     - reserved, read 0
   * - 88
     - ``CSR_SWAP``
     - swaps taken
   * - 89
     - ``CSR_SWAP_REFUSED``
     - ``CONTROL.SWAP`` writes refused because a swap was still draining
   * - 90
     - ``HIF_MIRROR_DESC_ERR``
     - mirror copies whose descriptor read was answered with an error
   * - 91
     - ``HIF_MIRROR_TRUNC``
     - mirror copies cut to the size of their buffer
   * - 92
     - ``HIF_WRITE_ERR``
     - host write responses with an error, both rings
   * - 93
     - ``VDT_MIRROR_BUSY``
     - mirror verdicts whose copy was dropped because eight copies were outstanding
   * - 94 to 127
     -
     - reserved, read 0

Every frame is counted by exactly one of ``VDT_PASS`` and the six ``VDT_DROP_*`` counters, so
their sum equals ``PRS_FRAME`` once the block is idle. A held frame is the exception: mw_vdt
does not count it when it is held (``TRO_HELD`` does), and counts its re-injected copy like
any other frame, so ``TRO_HELD`` minus ``TRO_REINJ`` minus ``TRO_HELD_ERR`` frames are still
held, apart from the held frames of a flow that was lost while it held them, which are
discarded uncounted. A held frame lost to a DRAM error is never forwarded, no byte of it
leaves ``m_axis``, and no ``VDT_*`` counter counts it. A frame of a
fail-closed hold timeout is re-injected too and dropped with ``VDT_DROP_FAIL``, and
``TRO_HELD_DROP`` counts these among the re-injected frames. A re-injected frame goes through
mw_hcl and mw_tro again, so ``HCL_HDR_OVF``, ``HCL_HO_MATCH`` and the ``TRO_*`` ordering
counters count it at its hold and again at its re-injection (``TRO_OOO`` at the hold, and
usually ``TRO_INORDER`` at the re-injection), while ``PRS_FRAME`` counts it once.
A TCP segment whose new bytes run into a held segment of the flow is scanned up to the held
segment and held itself, and comes back after it (mw_tro unit document, section Split
resend). mw_vdt counts no verdict for it then, but writes its alert record (``VDT_ALERT``),
keeps its block verdict and drop sequence for the flow, and carries its mirror and drop
verdicts to the re-injected copy, which gets the counted verdict. ``TRO_HELD`` counts it at the
hold and ``TRO_REINJ`` at the re-injection like any held segment. When its drain cannot start
at once it is dropped (``VDT_DROP_FAIL``, ``TRO_HOLD_OVF``) under either mode, and when the
flow's four held entries are taken it is scanned whole. A segment whose new bytes all lie in
held segments is dropped (``TRO_HELD_COPY``, ``VDT_DROP_TCP``), because the held copy will bring
them. A segment beyond next that overlaps the start of a held segment takes the rule group's
fail mode like a fifth held segment. A segment that cannot be held while the flow's held
segments start at the next sequence number is dropped under either mode and counted by
``TRO_HOLD_OVF``, because the flow then only waits for a drain. The scan and rule counters (28
to 37) also count events of frames that are later dropped as bad frames, because scanning
runs while a frame arrives.

Once the block is idle, the rings also satisfy ``VDT_ALERT`` = ``HIF_ALERT`` +
``HIF_ALERT_DROP`` and ``VDT_MIRROR`` = ``VDT_MIRROR_BUSY`` + ``HIF_MIRROR`` +
``HIF_MIRROR_DROP``.

Rule versions
-------------

``EPOCH`` is the epoch stamped on new frames, 0 after reset, and ``STATUS.ACTIVE_BANK`` is its
bit 0. A frame is stamped when its first beat leaves the cell reservation of mw_prs, which
follows the ingress FIFO, so a frame still waiting in the FIFO at the swap takes the new epoch.
Every banked table lookup for it uses the bank given by bit 0 of its stamp. A frame held in
DRAM is stamped again when it is re-injected, so its verdict comes from the epoch current at
its re-injection. A frame scanned in two passes is the exception: pass 1 of a split resend
or tail hold is decided under the frame's stamp, and every frame of the drain job that its
END starts or extends (the held frames ahead of it and its copy) is re-injected under that
stamp, as is the job of a copy split or held again. So every pass of the frame uses one bank.

A write of 1 to ``CONTROL.SWAP`` is taken when ``STATUS.SWAP_PENDING`` is 0. ``EPOCH`` then
increments (modulo 256) and ``SWAP_PENDING`` is set, both before the write response. Frames
whose first beat leaves the cell reservation from the cycle after the write is applied take
the new epoch.
``SWAP_PENDING`` clears once every frame stamped with the old epoch has left the block
(forwarded, dropped, lost to a DRAM error, or moved to the held region, except a frame whose
first pass has been decided, which leaves with its copy), and ``IRQ_STATUS`` bit 2 is set in the same
cycle. A mirrored frame has left once it is forwarded or dropped and mw_hif has read its copy
from the packet buffer or dropped the copy, so a slow descriptor read delays the drain. With no frame in flight, ``SWAP_PENDING`` reads 0 again from the third cycle after the
write is applied.

A swap requested while ``SWAP_PENDING`` is set is refused: the epoch does not change and
``CSR_SWAP_REFUSED`` counts it. Software must therefore wait for ``SWAP_PENDING`` to clear (or
for the interrupt) before it writes the bank that has just become inactive and swaps again.
A reset ends a swap in progress, and ``EPOCH`` is 0 again.

Tables
------

Tables are written through ``TBL_SELECT``, ``TBL_ADDR``, ``TBL_DATA`` and ``TBL_COMMAND``.
Banked tables have two banks, and a packet reads the bank given by bit 0 of its epoch stamp.
Pools are shared by both epochs. Software writes new rules into the bank that is not active,
then swaps (see Rule versions above).

.. list-table:: Tables
   :header-rows: 1
   :widths: 8 18 10 26 38

   * - ID
     - Name
     - Kind
     - Address
     - Entry
   * - 0x01
     - ``HCL_BOUND``
     - banked
     - group[3:0], field[1:0], index[8:0]
     - bits 127:0 boundary value
   * - 0x02
     - ``HCL_VECTOR``
     - banked
     - group[3:0], field[1:0], interval[9:0]
     - bits 255:0 rules of the group that accept the interval
   * - 0x03
     - ``HCL_STRIDE``
     - banked
     - group[3:0], stride[1:0], nibble[3:0]
     - bits 255:0 rules of the group that accept the nibble
   * - 0x04
     - ``HCL_ACTION``
     - banked
     - action[1:0], word[2:0]
     - bits 511:0 header rules 512w to 512w+511 that carry the action
   * - 0x05
     - ``HCL_GROUP``
     - banked
     - header ID[11:0]
     - bits 3:0 rule group
   * - 0x10
     - ``ANC_BLOOM``
     - unbanked
     - class[1:0], hash[1:0], word[6:0]
     - bits 511:0, partition bits 512w to 512w+511
   * - 0x18
     - ``VER_INDEX``
     - banked
     - class[1:0], index[14:0]
     - valid (0), check (16:1), root node (32:17)
   * - 0x19
     - ``VER_NODE``
     - pool
     - node[15:0], below 49,152
     - see below
   * - 0x1A
     - ``VER_QUAL``
     - pool
     - qualifier[13:0]
     - see below
   * - 0x20
     - ``RUL_CONTENT``
     - banked
     - content ID[13:0]
     - list (15:0), rules in the first list entry (20:16), shared (21), keep mode (23:22),
       header valid (24), header ID (36:25), limit valid (37), limit (54:38)
   * - 0x21
     - ``RUL_LIST``
     - pool
     - list[15:0]
     - 16 rule IDs of 15 bits, rule i at bits 15i+14 to 15i, next valid (240), next list
       (256:241), rules in the next entry (261:257)
   * - 0x22
     - ``RUL_RULE``
     - banked
     - rule ID[14:0]
     - action (3:0), header ID (15:4), content count (19:16), contents 14 bits each from bit
       20, modifier valid (132), modifier block (148:133)
   * - 0x23
     - ``RUL_MOD``
     - pool
     - block[12:0], content[2:0]
     - see below
   * - 0x24
     - ``RUL_SHARED``
     - banked
     - bucket[12:0]
     - four ways of 40 bits, way k at bit 40k: valid (0), content ID (14:1), header ID
       (26:15), group line (39:27)
   * - 0x25
     - ``RUL_GROUP``
     - pool
     - group line[12:0]
     - see below

Header classifier tables
~~~~~~~~~~~~~~~~~~~~~~~~

Header rules 0 to 4,095 are split into 16 groups of 256, and rule r is bit r mod 256 of its
group's vectors. For each group and each wide field (0 source address, 1 destination address,
2 source port, 3 destination port) the field's value space is cut into at most 513 elementary
intervals by 512 boundaries. Boundary i is the first value of interval i + 1, and boundaries
must be written in increasing order. Unused boundaries at the end are written with the
largest value (all ones). The interval of a value is the number of boundaries at or below it,
so an all-ones address lands in interval 512. Addresses are compared as 128-bit numbers in IPv4-mapped form, and
ports as 16-bit numbers in the low bits. The vector of an interval has bit j set when rule j
of the group accepts every value of that interval.

Protocol and TCP flags use 4-bit strides: stride 0 is the protocol's low nibble, stride 1 its
high nibble, stride 2 the flags' low nibble and stride 3 the flags' high nibble. The flag
strides only take part in the vector with flags. A packet matches rule r when every one of the
six (or, with flags, eight) vectors has bit r set. Packets that are not TCP use flags 0.
A frame without a fixed IP header of its ethertype's version matches no header rule.

Action masks are 4,096-bit vectors per action: 0 drop, 1 block flow, 2 alert, 3 mirror.
Header-only rules are the header rules whose bits are set in any action mask. A packet takes
each action that any of its matching header-only rules has, and block flow wins over drop, so
a rule set in both masks, or one drop rule and one block rule on the same packet, blocks the
flow.

Bloom filter tables
~~~~~~~~~~~~~~~~~~~

Each anchor class c (0 for 4 bytes, 1 for 8, 2 for 16) has three partitions of 65,536 bits,
one for each hash k (0 to 2). An anchor is entered by setting its index bit in all three
partitions of its class. The index is an H3 hash of the anchor bytes after folding A to Z to
lower case. It is the XOR of the 16-bit constants Q[c][k][j][b] over every set bit b of anchor
byte j (0 is the first byte). The constants are the localparam
``ANC_H3_Q`` in ``mw_anc_h3.vh``, where Q[c][k][j][b] is entry ((c x 3 + k) x 16 + j) x 8 + b,
at bits 16e + 15 to 16e for entry e. Entries for bytes beyond a class's window are not used.
Index i is bit i mod 512 of ``ANC_BLOOM`` word i / 512 (rounded down) of that class and hash.

For example, the class-0 anchor "GET " has the indices 43,197, 62,427 and 5,065 for hashes 0
to 2, so bit 189 of word 84, bit 475 of word 121 and bit 457 of word 9 are set in the
respective partitions. A write replaces a whole word, so software keeps its own image of the
filters.

Verifier tables
~~~~~~~~~~~~~~~

A string's anchor is its first 4, 8 or 16 bytes after folding A to Z to lower case. The
index of an anchor in its class is CRC-32C (polynomial 0x1EDC6F41, initial value all ones,
most significant bit first, no reflection, no final XOR) over the folded anchor bytes, first
byte most significant. Bits 14:0 of the CRC select the ``VER_INDEX`` entry and bits 30:15
must equal its check field.

A ``VER_NODE`` entry is one node of the prefix tree of the strings behind one index entry.

.. list-table:: ``VER_NODE`` entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - bytes
     - 255:0
     - fragment, byte k at bits 8k+7 to 8k, stored folded unless case-sensitive
   * - length
     - 261:256
     - fragment length, 1 to 32
   * - kind
     - 263:262
     - 0 whole, 1 first, 2 middle, 3 last
   * - predecessor
     - 271:264
     - bits 7:0 of the parent node's address, 0 for a root
   * - case
     - 272
     - 1 compares raw bytes, 0 compares folded bytes
   * - end
     - 273
     - a string ends with this node's last byte
   * - content
     - 287:274
     - content ID of that string
   * - children
     - 291:288
     - number of children, 0 to 8, unused in a wide node
   * - child i
     - 292 + 24i
     - first folded byte (7:0) and node address (23:8) of child i. In a wide node, bits
       315:300 hold the address of its first select node
   * - qualifier valid
     - 484
     - the string that ends here needs a qualifier
   * - qualifier
     - 498:485
     - ``VER_QUAL`` entry
   * - select
     - 499
     - select node: length 0, no bytes compared
   * - wide
     - 500
     - the children are in select nodes
   * - wide bits
     - 503:501
     - k, 0 to 6: the child of next raw byte b is in select node first + (b mod 2^k)

Children of one node differ in their first folded byte, so a candidate follows one path. A
node lists up to 8 children. A node with more children is a wide node: its children are
spread over 2^k consecutive select nodes by the low k bits of their first folded byte, with
k chosen so that no select node gets more than 8 (k = 5 is always enough). A step on a wide
node leads to one select node, which picks the child by the same byte in one more step. A
select node has kind middle, length 0 and the wide node's address as predecessor tag, and
its children take the select node's address as theirs.

A case-insensitive node compares folded bytes but stores the raw bytes of a case-sensitive
string through it, because a case-sensitive node checks that every byte of its path matched
raw. Two case-sensitive strings through one node must therefore agree in case there. A walk
whose bytes stop matching raw goes on through case-insensitive nodes with its raw-match bit
clear, and is saved, cut and counted like any other. When a
case-sensitive string ends on a case-insensitive node (its case twin, "password" and
"PASSWORD" for example), the node is wide with k = 0 and its one select node is marked
case-sensitive and ends the twin. A case-sensitive select node gives its event only when the
path matched raw, and it never ends the walk. It carries the node's children, or is wide
itself.

Two case-sensitive strings that differ only in case ("Host:" and "host:") part at the first
byte where their raw bytes differ. The node before that byte is wide with k = 6, because the
select uses the raw byte and bit 5 is the case bit of a letter, so 'H' (0x48) and 'h' (0x68)
lead to select nodes 8 and 40. Each select node holds the children for its own raw bytes,
and a case-insensitive string through that byte is placed under both cases of a letter,
its nodes written twice. When the strings part at their first byte, the root is a select
node of kind first with no bytes, and it is wide with k = 6. With k up to 5, as used for
more than 8 children, the raw and the folded byte pick the same select node. The rule
compiler refuses a string only when the pattern memory is full or when its index entry
holds another anchor.

A ``VER_QUAL`` entry holds 1 to 3 bytes (23:0), their count (25:24), a case flag (26), a
distance (37:27) and the number of allowed start positions, 1 to 32 (43:38). The first allowed
start is the stream offset of the anchored string's last byte plus the distance, so distance 1
is the byte right after the string.

Rule tables
~~~~~~~~~~~

A rule's action has the verdict in bits 1:0 (0 pass, 1 drop, 2 block flow, 3 reserved and
treated as pass), alert in bit 2 and mirror in bit 3. The content entry of an unshared content
points at the first entry of its rule list and gives the number of rules in it (0 to 16, more
taken as 16). Each list entry gives the address and rule count of the next one, so a list can
be of any length. The rules of a content must be listed once each.

The other fields of the content entry decide which occurrences the flow's matched set keeps,
by the rules of the specification's Set capacity section.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Keep mode
     - Insert
   * - 0 (first)
     - an entry when the content has none. Past 4 GiB an event 2^30 bytes or more after the
       first entry writes its end offset over it.
   * - 1 (every)
     - an entry for every occurrence
   * - 2 (last)
     - the end offset is written over the content's first entry, or an entry when it has none
   * - 3 (none)
     - no entry

With header valid set an event takes no entry unless the header ID is in the flow's header
list. With limit valid set an event takes no entry when its end offset is above the limit
(unsigned) or it is past 4 GiB. The encoding keeps the meaning of a table written before the
keep fields existed, where bit 22 marked a positional content and bits 23 to 54 were zero. A
positional content then keeps every occurrence and any other content its first.

A rule with modifier valid set has eight ``RUL_MOD`` entries, one per content, at block x 8 +
content index. The conditions are those of the Rules section of the specification.

.. list-table:: ``RUL_MOD`` entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - offset
     - 15:0
     - lowest start offset, unsigned
   * - depth
     - 31:16
     - the content lies in the depth bytes from offset, unsigned
   * - distance
     - 47:32
     - the start lies at least this many bytes after the previous content's end, unsigned
   * - within
     - 63:48
     - the content ends within this many bytes after the previous content's end, unsigned
   * - flags
     - 67:64
     - offset (64), depth (65), distance (66), within (67), each given when set
   * - length
     - 78:68
     - the content's length in bytes, 1 to 1,024

Entries of unused contents are written with flags 0.

A shared content has no list. For every header ID h of a rule that names it, way k of bucket
(content ID + 3 h) mod 8,192 of ``RUL_SHARED`` holds the content ID, h and the first group
line of those rules. Software must place at most four pairs in a bucket and keep the other
ways invalid.

.. list-table:: ``RUL_GROUP`` entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - list
     - 15:0
     - ``RUL_LIST`` entry with the line's rules, its next fields unused
   * - rules
     - 20:16
     - rules in the line, 1 to 16
   * - companions
     - 24:21
     - dictionary entries in use, 0 to 15
   * - next valid
     - 25
     - another line follows
   * - next
     - 38:26
     - next group line
   * - dictionary
     - 248:39
     - companion j (content ID) at bits 39 + 14j
   * - masks
     - 488:249
     - rule i needs companion j when bit 249 + 15i + j is set

A rule's mask must name every content of the rule other than the shared one.

DRAM regions
------------

All regions are set by their base registers and must not overlap. B is 2^``BUCKETS_LOG2``.

.. list-table:: DRAM regions
   :header-rows: 1
   :widths: 16 20 64

   * - Region
     - Size
     - Entry
   * - Directory
     - B x 64 bytes
     - bucket b at base + 64b
   * - Contexts
     - 4B x 128 bytes
     - flow index f = 4b + way at base + 128f
   * - Matched sets
     - 4B x 256 bytes
     - flow f at base + 256f, four lines of eight entries
   * - Held frames
     - 65,536 x 9,216 bytes
     - held slot h at base + 9,216h
   * - Stash
     - 256 x 128 bytes
     - stash entry s at base + 128s

A directory line holds four ways of 44 bits (way w at bits 44w+43 to 44w): valid (0),
fingerprint (32:1) and cache set (43:33), and an overflow mark at bit 176, set when a flow of
this bucket went to the stash. The line also holds the other bucket of way w in bits 177 + 22w
upward (22 bits), and in bit 265 + w a mark that way w records it. The other-bucket field of a
way without the mark has no meaning, and bits 511:269 are zero.

A context is 128 bytes, the static beat at the lower address and the volatile beat after it,
laid out as ``mw_ctx.vh`` gives. Bits 509 (wrapped) and 510 (high) of the static beat are
mw_rul's stream-offset bits of the specification's Stream offsets past 4 GiB section. A
context written by software for a flow whose stream offsets have already wrapped must set
bit 509. A matched-set line holds eight entries of 46 bits (content ID
in bits 13:0 and end offset in bits 45:14), entry e at bits 46e+45 to 46e.

The flow hashes are CRC-32C (hash1) and CRC-32 with polynomial 0x04C11DB7 (hash2), both with
initial value all ones, most significant bit first, over the 304-bit value made of seven zero
bits and the key. The key, from its most significant bit, is the IPv6 flag, protocol (8),
destination port (16), source port (16), destination address (128) and source address (128).
IPv4 addresses are written as ::ffff:a.b.c.d. A flow's candidate buckets are hash1 mod B and
hash2 mod B, its fingerprint is hash1 XOR (hash2 rotated by 16 bits), and its cache set is the
top 11 bits of hash1.

Host rings
----------

The alert ring holds 2^``ALERT_SIZE_LOG2`` records of 64 bytes. Record k (counting from 0
since reset) is written at base + 64 (k mod size), and ``ALERT_PROD`` is then advanced past it
after the write response, whether the response is OKAY or an error. Software reads records up
to ``ALERT_PROD`` and writes ``ALERT_CONS``. The ring is full when the records given a slot,
including those whose write is still in flight, minus ``ALERT_CONS`` (modulo 2^16) reach the
size. A new record is then dropped and counted, so the block never waits for the host. Software
sets the ring's base and size before ``FLOW_START``. Bits 5:0 of the base are ignored, and a
size above 2^15 is taken as 2^15.

.. list-table:: Alert record (little-endian)
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0 to 15
     - source address
     - IPv4-mapped for IPv4, byte 0 is the first address byte on the wire
   * - 16 to 31
     - destination address
     -
   * - 32, 33
     - source port
     -
   * - 34, 35
     - destination port
     -
   * - 36
     - protocol
     -
   * - 37
     - flags
     - bit 0 IPv6, bit 1 header-only rule, bit 2 parse error or headers beyond 256 bytes
   * - 38, 39
     - packet length
     - frame length in bytes
   * - 40 to 43
     - rule
     - rule ID, or header rule ID when the header-only flag is set
   * - 44
     - action
     - the packet's combined action: the higher of the content and header-only verdicts in
       bits 1:0 (0 pass, 1 drop, 2 block flow), alert in bit 2 and mirror in bit 3, each set
       when a matched content or header-only rule has it
   * - 48 to 51
     - stream offset
     - stream offset of the packet's first scanned byte, 0 when nothing was scanned
   * - 56 to 63
     - timestamp
     - clock cycles since reset when the verdict was made

The interrupt for a ring is raised (``IRQ_STATUS`` bit set) two cycles after the write
response that brings the records written since the bit was last cleared to ``IRQ_COUNT`` (0 is
taken as 1), or 256 x ``IRQ_TIMER`` + 2 cycles after the response of the first of them.
Clearing the bit restarts both. A write of 1 to bit 0 or 1 acts in the cycle after the write
is applied, and a response in that cycle counts toward the next interrupt. Software therefore
reads ``ALERT_PROD`` after it clears the bit.

``IRQ_STATUS`` bit 2 clears when the write is applied, and stays set when the swap drains in
that cycle. A write of ``IRQ_COUNT`` or ``IRQ_TIMER`` that a waiting ring already meets sets
the ring's bit in the second cycle after the write is applied.

Mirror ring
~~~~~~~~~~~

A frame whose verdict carries the mirror flag (pass, rule drop or parse drop with a matched
mirror action) is copied to the host. The copy is the AXI4-Stream frame exactly as received,
``tkeep`` bytes only, and one frame goes into one buffer. Software owns the buffers. It writes
descriptor k at ``MIRROR_BASE`` + 32 (k mod size) and then advances ``MIRROR_POST`` past it.
Each copy takes the next posted descriptor, writes the frame into its buffer and then writes
the completion over the same descriptor slot. ``MIRROR_PROD`` is advanced after the write
response of the completion, whether it is OKAY or an error, so software may read a buffer and
its completion once ``MIRROR_PROD`` has passed the slot. The descriptor may then be posted
again. Software must keep ``MIRROR_POST`` - ``MIRROR_PROD`` (modulo 2^16) at most the ring
size and must not change a slot that is posted and not yet completed. Bits 4:0 of the base are
ignored, and a size above 2^15 is taken as 2^15.

Descriptors are read ahead of the copies and held on chip, so a copy does not wait for the
host's read latency. The block keeps two indices, ``fetched`` (the next slot to read) and
``taken`` (the descriptors given to copies). It reads up to a limit, which is ``MIRROR_POST``
when ``MIRROR_POST - taken`` (modulo 2^16) is 1 to the ring size and ``taken`` otherwise, so
the limit is the larger of the two. Descriptors left to read number ``limit - fetched``
(modulo 2^16), taken as none when that exceeds the ring size. At most 64 descriptors are held
on chip or in flight (``fetched`` minus the descriptors that copies have already started
with). The rules for the reads are:

- Descriptors are read in slot order, each once for every time it is posted, with ID 0, so
  the data return in order.
- One read covers n consecutive slots (``ARLEN`` = n - 1), where n is the smallest of the
  descriptors left to read, 8, the slots left to the end of the ring and the slots left
  to the next 4 KiB boundary. The read is issued as soon as the on-chip space has room for all
  n. A read is therefore issued in the cycles after a ``MIRROR_POST`` write, without waiting
  for a mirror verdict.
- Each R beat is one descriptor (bytes 0 to 31 of the slot). ``RRESP`` of SLVERR or DECERR
  marks that descriptor alone as a read error.

For example, with a ring of 16 slots at a 4 KiB boundary and software posting slots 0 to 11,
the block reads slots 0 to 7 in one burst and 8 to 11 in a second. When software then posts
slots 12 to 15 and 0 to 3 (``MIRROR_POST`` = 20), it reads 12 to 15 and then 0 to 3, because a
burst stops at the end of the ring.

A write that advances ``MIRROR_POST`` changes only what is read next, and the descriptors
already read go to the next copies in order. Software normally only advances it. A write that
moves it back withdraws the slots from the new value on, and the block then discards every
descriptor at or past the new limit, held on chip or in flight. The R beats of the discarded
slots are taken and dropped, ``fetched`` is set back to the limit, and no new read is issued
until the dropped beats are all in, so slots posted again are read again. Copies taken before
the write keep their descriptors, because the limit is never below ``taken``. A copy that was
taken ahead of its read still has its descriptor read and completes. While
``MIRROR_POST - taken`` is 0 or exceeds the ring size every copy is dropped.

For example, with a ring of 16 slots, slots 0 to 7 read ahead and copies made from slots 0 and
1, software moves ``MIRROR_POST`` from 8 to 4, writes new descriptors into slots 4 to 7 and
moves it to 8 again. Slots 4 to 7 are discarded at the first write and read again after the
second, and the next copies use the new descriptors.

A read is judged, and ``fetched`` advanced, when its AR is first presented, and the AR is
then held until it is taken as AXI requires. A ``MIRROR_POST`` moved back while the AR waits
therefore discards its later beats as above. Because a descriptor may be read at any time
after it is posted, software writes it before it advances ``MIRROR_POST``, and a change to a
posted slot that has not completed may or may not be seen. ``MIRROR_BASE`` and
``MIRROR_SIZE_LOG2`` may change only while ``MIRROR_PROD`` equals ``MIRROR_POST`` and no copy
is outstanding, and a change at any other time leaves the slots read and written undefined.

A reset forgets the descriptors held on chip and the reads in flight. ``MIRROR_POST``,
``fetched`` and ``taken`` all restart at zero, so software posts its buffers again from slot
0. An R beat that arrives with no read in flight is ignored. The host must not answer a read
issued before the reset after it (the host port is reset with the block).

A copy is dropped, and counted, in two cases, so the block never waits for the host. When the
verdict is made while eight copies are outstanding in mw_vdt, ``VDT_MIRROR_BUSY`` counts it and
no request reaches mw_hif. When mw_hif takes a request while ``MIRROR_POST - taken`` is 0 or
exceeds the ring size, ``HIF_MIRROR_DROP`` counts it and no descriptor is used. A copy
is never dropped while a posted descriptor is available to it, even one not yet read. It then
waits for the read. The frame's own verdict and egress are the same in both cases.
``VDT_MIRROR`` counts every mirror verdict, and ``HIF_MIRROR`` counts completions written. A
copy is outstanding in mw_vdt from its verdict until its frame has been forwarded or dropped,
mw_hif has finished reading the frame or has dropped the copy, and every older copy has
stopped being outstanding.

.. list-table:: Mirror descriptor, written by software (little-endian)
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - buffer address
     - host address of the buffer, 256-byte aligned (bits 7:0 are ignored)
   * - 8, 9
     - buffer size
     - bytes the buffer can take, 0 to 65,535. A frame longer than this is cut
   * - 10 to 31
     -
     - ignored

.. list-table:: Mirror completion, written by the block over the descriptor
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - buffer address
     - as read from the descriptor, with bits 7:0 zero
   * - 8, 9
     - buffer size
     - as read from the descriptor
   * - 10 to 15
     -
     - zero
   * - 16, 17
     - frame length
     - bytes of the frame
   * - 18, 19
     - bytes copied
     - the smaller of the frame length and the buffer size, 0 after a descriptor error
   * - 20
     - flags
     - bit 0 complete (always 1), bit 1 truncated, bit 2 descriptor read error
   * - 21 to 31
     -
     - zero

The copy is written as one burst per 256 bytes of the frame, in frame order, at the buffer
address plus 256 times the burst number. Every strobe is set except in the last beat of the
copy, which sets only the bytes of the frame (from byte 0), so the buffer past the copy is not
written. A descriptor read answered with an error still takes the descriptor: nothing is copied,
the completion has flag bit 2 set, and its address and size fields are undefined.
``HIF_MIRROR_DESC_ERR`` counts one for each such copy when the copy starts, so an errored
descriptor that is discarded or never given to a copy is not counted. A buffer size
of 0 also copies nothing, and its completion has the truncated flag set. An error
response to a write of the copy is counted in ``HIF_WRITE_ERR`` and does not change the
completion. Copies complete in verdict order, and every host write uses one ID, so the data of
a copy is in host memory when the completion's response is seen.

The mirror interrupt (``IRQ_STATUS`` bit 1) follows the alert ring's rule above with
completions in place of records. It has its own count and timer and shares ``IRQ_COUNT`` and
``IRQ_TIMER`` with the alert ring.

Where requests meet
-------------------

.. list-table:: Outcome of requests that meet on one resource
   :header-rows: 1
   :widths: 24 76

   * - Resource
     - Outcome
   * - Same cache slot
     - FILL, packets and EVICT of a slot pass every unit in stream order. A packet never
       sees another flow's slice, because the FILL of a new flow reaches every unit after the
       EVICT of the old one and before the new flow's first packet.
   * - Same flow, two packets
     - Packets of one flow leave in arrival order. The second packet's START sees the first
       packet's committed state (each unit forwards its own last write).
   * - Same bucket
     - One miss handler owns a bucket at a time, and a miss owns both candidate buckets.
       A second lookup of the bucket parks until the first ends. The outcome order is arrival
       order.
   * - Same DRAM line
     - A read of a 64-byte line that a write in flight covers waits for that write's B
       response, so a read always returns the newest write. Two writes to one line complete
       in issue order only if they carry one ID. The block never issues them with different
       IDs.
   * - Same packet buffer cell
     - A cell is on the free list or in exactly one frame. A freed frame's cells are reused
       only after the free completes.
   * - Same ring entry
     - The block writes an alert entry only while the ring is not full, so it never
       overwrites an entry software has not consumed. It reads a mirror descriptor only up to
       the larger of ``MIRROR_POST`` and ``taken``, and writes a buffer and its slot only for a
       copy that took the descriptor while it was posted.
   * - ``MIRROR_POST`` write and descriptors read
     - A write that moves ``MIRROR_POST`` back discards the descriptors held or in flight at
       or past the larger of the new value and ``taken``, and they are read again once
       posted again. A read already presented is judged by the value before the write.
   * - Host write channel
     - Alert records and mirror bursts take turns a whole burst at a time, alternating when
       both wait. A mirror copy therefore never delays an alert record by more than one burst
       of eight beats.
   * - Table write during traffic
     - A write to the bank not in use takes effect at the swap. Writes to a bank in use are
       allowed and are not refused. They are seen by lookups after the write's cycle, and a
       packet may see old, new or a mix of old and new entries. The old bank stays in use
       until ``SWAP_PENDING`` clears. Pool entries follow the same rule. Bloom bits may be set
       at any time (a superset is safe) and must be cleared only after the swap drains.
   * - Swap request and swap in progress
     - A ``CONTROL.SWAP`` write while ``SWAP_PENDING`` is set is refused and counted. When
       the write is applied in the cycle in which the previous swap drains, ``SWAP_PENDING`` is
       still set in that cycle and the write is refused.
   * - Register write during traffic
     - Timeouts, fail modes and the parse action take effect for packets whose START passes
       the unit after the write. Base registers and ``BUCKETS_LOG2`` must not change after
       ``FLOW_START``.
   * - Counter read and event
     - An event in the cycle of the low-word read is in the returned value or in the next one,
       never lost.
