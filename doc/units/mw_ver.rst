mw_ver, exact verifier
======================

mw_ver checks every anchor hit of mw_anc against the exact strings and sends a content event
to mw_rul for every string found. Payload beats go into a 4 KiB payload ring, and the hit
vector of each beat becomes a set of candidate start offsets. Candidates enter a 64-entry
queue in start-offset order. Each one takes an anchor lookup (CRC-32C of the folded anchor
into the class's index memory) and then walks the prefix tree of its index entry in the
pattern memory, one fragment of up to 32 bytes per step, in one of two compare lanes.
Candidates retire from the head of the queue, so events leave in start-offset order, and a
packet's END leaves after its last candidate. A candidate still open at the end of a TCP
segment is saved as a pending chain of the flow's cache slot and re-enters the queue ahead of
the next segment's own candidates. Records are passed on unchanged apart from the unit's two
END flags and the chain slice of an EVICT.

The unit is built from ``mw_ver_ring`` (payload ring), ``mw_ver_extract`` (hit-vector FIFO
and candidate extraction, with the pick tree ``mw_ver_pick``), ``mw_ver_queue`` (candidate queue), ``mw_ver_root`` (anchor
lookup and index memories) and two ``mw_ver_lane`` (fragment compares, pattern memory and
qualifier table copies), with the record FIFO, the chain slice RAM, the resume sequencer and
the output register in ``mw_ver``.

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
     - record, 392
     - Records and payload lane beats from mw_anc (``PL_*`` fields)
   * - ``dn_*``
     - out
     - record, 46
     - Records and match lane beats to mw_rul (``MT_CONTENT``, ``MT_END_OFF``)
   * - ``tbl_*``
     - in
     - bus
     - Table writes: ``TBL_VER_INDEX``, ``TBL_VER_NODE``, ``TBL_VER_QUAL``
   * - ``init_done``
     - out
     - 1
     - High from the first cycle after reset
   * - ``evt[6:0]``
     - out
     - 7
     - Event pulses, see Events

Parameters are ``SLOTS`` (8,192, chain slice RAM), ``NODES`` (49,152, pattern memory) and
``QUALS`` (16,384, qualifier table).

Payload ring
------------

The ring keeps the bytes of every lane beat, tail beats included, in lines of 32 bytes at a
running byte position. A packet starts on a line boundary. At the packet's end (the beat with
``PL_LAST``, or the END if no beat had it) the last partial line is written and the packet is
sealed: from then on its length is known and every byte is readable. Bytes of a packet that is
not sealed are readable once their line is complete. The ring is stored three times, each copy
as an even-line and an odd-line bank of 64 x 256 bits, so that each of the two lanes and the
anchor lookup reads any 33 consecutive bytes in one cycle.

``up_ready`` is low when accepting a beat could overwrite a byte still wanted, that is when the
write position is more than 4,032 bytes ahead of the oldest candidate start, whether that
candidate is in the queue, in the slice in front of it or not yet extracted. The queue gives
the ring position of its head from a register that is loaded with the next head's position,
so the check is exact and the read of the queue's entries stays off the path to ``up_ready``.
An entry in the slice counts while the queue is empty. Without it, a resumed chain whose
packet's hold had already been released could pass unseen while the queue drained, and the
input ran past the limit. ``make test-ver`` runs seed 11 for this case. A beat without hits
wants no byte, so a long segment with no hit after its first beat runs at full rate. It is
also low when the hit-vector FIFO (128 beats), the record FIFO (32 records, with room kept for
3) or the packet count (14 packets between input and output) is full. The queue being full never stops
the input by itself. With the DR-6 case, 'A' x 100 loaded and a run of 1,000 'A' bytes, the
queue fills within two beats while the ring and the FIFO take the rest of the run, so the head
candidate's bytes always arrive. This relies on mw_anc sending 32 bytes in every data beat but
the last of a packet.

Candidate order
---------------

A hit at beat byte ``p`` in class ``c`` (window length L of 4, 8 or 16) is a candidate starting
at ``PL_OFF + p - L + 1``. Starts before the packet's first lane byte are dropped. The
extractor holds the starts of one beat as three 48-bit vectors and merges each following beat
with hits into them. A start is released once no later beat can add an earlier one, which is
known from the next beat's offset, from the input position while the FIFO is empty, or at once
when the next FIFO entry is the packet's end without hits. One candidate a cycle is released,
lowest start first and, at one start, class 4 before 8 before 16. The pick is a tree of pairs over the 192 start bits, eight levels deep. Picked entries pass
a register slice, behind the choice between them and resumed chains, on their way to the
queue. After a packet's last candidate a marker entry
takes a queue slot; its retirement lets the packet's END go.

The slice costs a cycle only where an entry would wait for its anchor lookup, so an entry that
reaches the queue while no older entry waits for one is looked up in the cycle it is written
(or, as a marker or resumed chain, passed over). Its lookup then starts in the same cycle as it
would have without the slice.

Anchor lookup
-------------

Candidates take the lookup in queue order once their first 16 bytes are in the ring (or the
packet is sealed). The L anchor bytes are folded (A to Z to a to z) and run through CRC-32C
(0x1EDC6F41, initial value all ones, most significant bit first, first byte most significant,
no reflection, no final XOR). CRC bits 14:0 address the class's index memory in the bank
given by ``ST_EPOCH[0]`` of the packet, and the entry counts when it is valid and its check
field equals CRC bits 30:15. The entry's root node starts the walk, otherwise the candidate is
done. The lookup is a five-stage pipeline taking one candidate a cycle.

Fragment compares
-----------------

Entries with an even queue index use lane 0 and odd ones lane 1. A lane takes the oldest
waiting entry whose next 33 bytes are in the ring (or whose packet is sealed), reads the node
and the ring window, and compares in its third stage:

* Glue: a root must be of kind whole or first with predecessor tag 0, any other node of kind
  middle or last with the tag equal to bits 7:0 of its parent's address. A node that fails the
  glue check ends the candidate like a mismatch.
* Bytes: a case-sensitive node compares raw bytes and also needs every earlier byte of the
  path to have matched raw; any other node compares folded bytes. Bytes past the end of a
  sealed packet are not compared.
* End: a node with the end flag gives an event (content ID, end offset = start + depth - 1)
  when all its bytes matched, after its qualifier if it has one. A case-sensitive select
  node (a case twin) gives its event only when the whole path matched raw.
* Next: the child whose first folded byte equals the byte after the fragment, if the node is
  of kind first or middle. For a wide node it is the select node at the first select address
  plus the raw byte's low k bits, and with k = 0 the select node follows even when the packet
  ends after the node. With k = 6 the two cases of a letter lead to different select nodes,
  which is how two case-sensitive strings that differ only in case part. A select node
  compares no byte, so its own next byte is the one its parent used. A root may be a select
  node of kind first, which parts strings at their first byte.

A node whose bytes run past the end of a sealed packet, or which has children while the packet
ends right after it, makes the candidate a cut candidate. The step reports the node and the
bytes of it that were compared (0 when all were), which become its pending chain. A step takes about six cycles from
issue to the entry's update, and a lane issues one step a cycle, so several candidates are in
flight in each lane. A full 32-byte node whose next node is its only child at the next address
starts a stream: the lane issues the next steps one a cycle at node + 1 and 32 bytes further
without waiting for results, and drops them once a result leaves the chain. A stream stops
when the bytes of the step after next are not yet in the ring, except for the queue's head
entry, which waits for them. A 1,024-byte string is therefore compared at about 32 bytes a
cycle.

An entry holds one event. A step that finds a second end while the entry's first event has
not left repeats later, so the events of one candidate leave in end order.

Qualifiers
----------

A node whose qualifier-valid bit is set emits its event only if the ``VER_QUAL`` entry's 1 to 3
bytes occur, with the entry's case flag, at a start from ``end + distance`` to ``end + distance
+ window - 1``, where ``end`` is the stream offset of the string's last byte. Only bytes of the
same packet (its tail included) count. The entry first runs a qualifier step, which reads the
qualifier entry, then the 33 ring bytes at the first start, and checks up to 34 - length starts;
a 3-byte qualifier over 32 starts takes a second step. The node step is then repeated and uses
the result. A qualifier step leaves its lane's next issue cycle empty, because its ring read is
one cycle late.

Pending chains
--------------

The chain slice RAM holds the 95-bit chain slice (count and 4 chains) of every cache slot.
FILL writes it and EVICT reads it into the record, so the slice follows the flow through
DRAM. The format and the rules for saving, resuming and dropping chains are given in the
specification. Here is how they are carried out.

At START the unit notes the packet's slot, whether it carries chains (``TRO_SCAN``, TCP, a
slot, ``ST_SCAN_LEN`` not 0), whether it drops the saved ones (``ST_TRO_DISC``,
``ST_EPOCH_CHG``, ``ST_NEWFLOW``), and which older packets in flight share its slot. At its
first lane beat it notes the ring position and stream offset of its first new byte.

A resume sequencer takes packets in order. A packet that carries chains waits until the
older packets of its slot have written their chains back and reads its slot's entry. It does
not wait for an older packet that cannot change the entry: one that carries no chains, or one
that read a count of 0 and was sealed without a candidate start, since that packet writes
back a count of 0 or nothing. A run of small segments of one flow without candidates
therefore resumes one segment after another without waiting for their markers. The read may
fall in the cycle of the last write-back it waits for. The RAM then returns the old entry, so
the sequencer takes the entry being written from a register instead. With no chain to resume
it is done at once. Otherwise it waits until the previous packet's marker
is in the queue and then allocates one entry a cycle per chain (or counts it as dropped).
In the cycle a packet is done, the sequencer already reads the slot entry of the packet after
it, so small segments of different flows resume one a cycle.
A resumed entry starts in WAIT at its saved node, with its start placed the number of
compared bytes before the segment's first new byte, so that offsets and ring positions work
as for any other entry. Its first step skips the glue check and the compared bytes, and a
chain with all bytes compared only picks the child by the segment's first byte. The
extractor allocates a packet's own entries only after the sequencer is done with the
packet. While a packet is not yet resumed, the ring keeps the 32 bytes before its segment.

As candidates retire, cut candidates of a carrying packet are collected, the first 4 as
chains and any further one as an overflow. The marker's retirement writes the collected
chains to the slot's entry when the END was good, one cycle later. An EVICT waits at the
input until no packet of its slot is in flight, and a FILL waits for a cycle in which no
chain write-back takes the RAM's write port. Only cut candidates of a packet that carries no
chains are reported as cut.

Output
------

A START leaves as soon as it reaches the head of the record FIFO. Events of a packet leave
after its START (in the same transfer as the START when possible), one per transfer, and the
END leaves in the cycle the packet's marker retires or later. A packet with one candidate
therefore takes two output cycles (START with the event, then END), and its candidate and
marker take two cycles in the extractor and at the head of the queue. The END carries
``EN_VER_CUT`` set when one of the candidates of a packet that carries no chains was cut,
and ``EN_VER_CHAIN_OVF`` set when the packet had more than 4 chains to save. Because scanning
is cut-through, a frame whose END turns out bad (a MAC error, for example) has already sent its
events, and they are counted in ``EVT_VER_MATCH``; mw_rul does not commit them. Events are in
order of start offset, then anchor class, then end offset. The model's order for one start
(end, then content ID) can differ when strings of different classes start at one offset, so
a comparison should sort events of equal start.

START, END and tokens are otherwise forwarded unchanged.

Tables
------

Entry formats, the layout of wide nodes and case twins and the compiler's rules are given in
the interface specification. The pattern memory and the qualifier table are written into
both lane copies at once, and the index memory of class c is one RAM of 2 x 32K entries with
the bank in the top address bit, so a packet reads the bank of bit 0 of its epoch stamp and
software writes the other one. The pattern memory is shared by both banks.

.. list-table:: RAMs
   :header-rows: 1
   :widths: 34 22 22 22

   * - RAM
     - Entries
     - Width
     - Copies
   * - Pattern memory (``u_nodes``)
     - 49,152
     - 504
     - 2 (one a lane)
   * - Qualifier table (``u_quals``)
     - 16,384
     - 44
     - 2 (one a lane)
   * - Index memory, per class
     - 65,536 (2 banks)
     - 33
     - 3 (one a class)
   * - Chain slice RAM (``u_chains``)
     - 8,192
     - 95
     - 1
   * - Payload ring
     - 128 lines
     - 256
     - 3 (two banks each)

Events
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Pulse
   * - ``evt[0]`` (``EVT_VER_MATCH``)
     - One per content event sent
   * - ``evt[1]`` (``EVT_VER_FALSE``)
     - One per candidate retired without an event and without a cut
   * - ``evt[2]`` (``EVT_VER_CHAIN_OVF``)
     - One per chain beyond the 4th of a segment
   * - ``evt[3]`` (``EVT_VER_CUT``)
     - One per cut candidate of a packet that carries no chains
   * - ``evt[4]`` (``EVT_VER_CHAIN_SAVE``)
     - One per chain saved
   * - ``evt[5]`` (``EVT_VER_CHAIN_RESUME``)
     - One per chain resumed
   * - ``evt[6]`` (``EVT_VER_CHAIN_DROP``)
     - One per saved chain dropped by a discontinuity or an epoch change

Limits and items not built
--------------------------

* A packet that carries chains waits, before its first queue entry, for the older packets
  of its slot that had a candidate or a saved chain to retire. Back-to-back small segments of
  one flow that hold candidates are therefore verified one at a time, and the input stalls
  once the 14 packets in flight are taken.
* The chain slice RAM holds no valid bit. After a reset its entries are undefined until a
  FILL or a new flow (``ST_NEWFLOW``) sets them, which is what mw_flw provides.
* A run of one repeated byte against a self-anchoring string creates one candidate per byte
  and is verified at a few bytes a cycle. The input then stalls, but no match is lost.
* A chain of fragments longer than 1,024 bytes is outside the specification. A walk deeper
  than 1,024 bytes ends the candidate. The depth counts from the start of the segment for a
  resumed chain.

Measured results
----------------

Figures from the unit test (``make test-ver``), with ``dn_ready`` always high and the input
offering a beat every cycle. Each throughput case sends 200 TCP packets whose START and END
each carry a beat. The last column is the design before the release at the end entry, the
END in its marker's cycle, the resume bypass and the skip of older packets without chains.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Case (seeds 1, 2 and 3)
     - Result
     - Before
   * - 6-byte packets over 16 random flows
     - 2.13, 2.18 and 2.40 cycles a packet
     - 2.52, 2.77 and 2.90
   * - The same with false hits
     - 2.83, 2.79 and 2.90
     - 3.35, 2.98 and 3.24
   * - 6-byte packets, each starting with a string of 4 to 6 bytes, the 16 flows in turn
     - 2.62, 2.73 and 2.69
     - 3.25, 3.25 and 3.32
   * - 6-byte packets without hits, one flow
     - 3.88, 3.02 and 3.90
     - 6.92, 6.88 and 7.18
   * - 6-byte packets, each starting with a string of 4 to 6 bytes, one flow
     - 16.11, 16.16 and 16.23
     - 17.07, 17.14 and 17.05
   * - 1,460-byte packets, 1 false hit per 1,000 windows (seed 1)
     - 9,400 beats in 9,417 cycles
     - 9,412 cycles
   * - The same with a string every 50 bytes and 3 false hits per 1,000 windows (seed 1)
     - 9,400 beats in 11,775 cycles
     - 11,825 cycles
   * - 1,024-byte string ending in the last beat, last beat to END (seed 1)
     - 18 cycles
     - 20 cycles

In the full-set run (seed 1) the 16,384 strings take 33,145 of the 49,152 nodes, and 877
strings were made again because their anchor's index entry held another anchor.

With the 16 flows in turn no packet finds an older one of its flow in flight, as with many
flows at the top, and a packet with one candidate can take two cycles. The case stays above
two because its false hits (30 per 1,000 windows) add candidates. With random flows most packets
have an older one of their flow in flight. One of them that had a candidate holds the next
for the whole walk of that candidate, so one flow with a string in every packet runs at about
16 cycles a packet. One flow without false hits still takes more than two cycles a packet. We
expect that the random bytes sometimes hold a true anchor, which has not been checked. The
flows of the random cases are drawn from the same random sequence as the earlier parts of the
test, so a change of the design's timing also changes the traffic, and the figure of one seed
moves by up to 0.2 cycles a packet either way. The
"before" figures of the last three cases come from the same cases run on the earlier design,
whose different timing gave them different random content.

Testbench
---------

``dv/unit/ver`` has its own table compiler (class choice, CRC index, prefix tree of fragments,
qualifiers) written from the table formats, and drives lane beats with a hit for every true
anchor plus random false hits. Expected events come from the brute-force search in
``dv/model/ref/mw_ref_search.h`` over each flow's stream since its last chain drop, keeping
matches that end in the new bytes and whose anchor ends in them too or whose start was a
saved chain, and from an independent qualifier check. The testbench finds the open
candidates at every segment end itself (a string of the anchor's tree, longer than the bytes
seen, that matches them with its own case rule), keeps the first 4 as the flow's chains and
expects the overflow and cut flags from them. Cases: DR-6 ('A' x 100 against 1,000 'A' and
'a' bytes), DR-7 (five "/cgi-bin/" strings whole, split after the prefix and as 1-byte
segments), case-sensitive and case-insensitive pairs, qualifiers at the edges of their
windows, start order across a beat boundary, corrupted predecessor tag and kind, both index
banks, strings across 3 segments with a 1-byte middle segment, an anchor in a segment's last
byte followed by a 1-byte segment, a 1,024-byte string across a jumbo boundary and over 1- to
120-byte segments, more than 4 open chains, eviction and FILL of the flow's slot between
segments (also an EVICT right behind the flow's packet), a discontinuity, an epoch change, a
bad END followed by other bytes at the same offset, UDP, random traffic with all of these and
backpressure on both sides, two resets in mid-traffic (one with the queue full) and a beat
offered in the first cycle after each reset. Case twins of 4 to 7 bytes and nodes of 9
and 230 children are loaded with the rest and sent whole and split after each of their
first 40 bytes. A full-set run (``+fullset``) makes 16,384 strings with the generator's
length mix (a third of 4 to 7 bytes, 30% binary, 75% case-sensitive), placing each as it is
made and making a refused one again, loads them and checks 40 packets of random traffic
over 4 flows. ``make test-ver`` runs seeds 1 to 3 and the full set with seed 1. The bound
checker ``dv/sva/mw_ver_chk.sv`` checks the output handshake, event framing, queue and ring
bounds, extraction order, the lanes' ring port, and the chain handshakes: an EVICT only after
its slot's write-backs, one chain RAM write a cycle, a resume read only after the older
packets of the slot, resumed entries after the previous marker and a packet's own entries
after its resume.
