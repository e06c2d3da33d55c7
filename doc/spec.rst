Milkweed-DPI specification
==========================

Milkweed-DPI inspects every frame between a 100GbE MAC and the switch side of a SoC. Each
frame is written once into a 1 MiB on-chip packet buffer and waits there for its verdict.
A small descriptor of the frame travels through one in-order chain of units, and each unit
keeps its own slice of the flow's state. Flow state for up to 4M flows lives in DRAM and is
cached on chip for 8,192 flows. The block runs on one 400 MHz clock with one reset.

This document describes the design as built and supersedes the architecture plan where they
differ. ``interface.rst`` gives everything seen at the ports and registers, and the unit
pages below give each unit's own detail.

.. code-block:: text

                 +-------------------------- re-injected held frames (DRAM) <---------+
                 v                                                                     |
   s_axis -> mw_prs -> mw_hcl -> mw_flw -> mw_tro -> mw_anc -> mw_ver -> mw_rul -> mw_vdt -> m_axis
                 |                  | ^        |        |                  |        |  |
                 | frame beats      | | ctx    | hold   | scan             | sets   |  | egress
                 v                  | | back   v        v                  |        |  v
               mw_pbf (4,096 cells of 256 B) <-------------------------------------+  mw_hif -> m_axi_host
                                    v                                      v
                               mw_mem (m_axi_dram) <------------------------+
   s_axil -> mw_csr -> table writes, epoch, configuration, 64-bit event counters

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Unit
     - Job
     - Main state
   * - mw_prs
     - Ingress FIFO, mux of MAC and re-injected frames, header parse, flow key and hashes,
       cell reservation, frame write to mw_pbf, START and END records
     - none per flow
   * - mw_hcl
     - 4,096 header rules in 16 groups, interval search per field, header list of a packet,
       header-only actions
     - boundary and vector tables, two banks
   * - mw_flw
     - Context cache of 8,192 slots, 64 miss handlers, park buffer, DRAM flow table with two
       candidate buckets and a stash, eviction and write-back
     - tags and keys, LRU, park buffer, handlers
   * - mw_mem
     - DRAM AXI4 master shared by mw_flw, mw_tro and mw_rul
     - outstanding-write table, read credits
   * - mw_tro
     - TCP sequence tracking, trimming, ordering decision, held segments and their moves to
       DRAM, drains with a deferred queue, re-injection, hold timeout, fail modes
     - TCP slice, held-flow table, deferred queue
   * - mw_pbf
     - Cell RAM in four single-port banks, free list, reservations, four read clients
     - cell RAM, link RAM, free list
   * - mw_anc
     - 32 payload bytes a cycle, folding, Bloom filters for 4-, 8- and 16-byte anchors
     - tail slice, Bloom replicas
   * - mw_ver
     - Candidate queue, payload ring, index and pattern memories, exact compare
     - chain slice, tables
   * - mw_rul
     - Content-to-rule lists, rule checks, matched-content sets
     - header list, one set per slot, rule tables
   * - mw_vdt
     - Verdict per packet, egress in stream order, drops, alerts, evicted contexts
     - blocked bit and drop sequence per slot
   * - mw_hif
     - Alert and mirror rings in host memory, interrupt moderation
     - ring indices
   * - mw_csr
     - AXI4-Lite registers, table writes, epoch, event counters
     - registers, counters

Every RAM sits behind ``mw_ram_1rw`` or ``mw_ram_1r1w`` so that a flow can map it to macros.
Shared blocks (FIFOs, skid buffers, the CRC, arbiters, a priority encoder, the slot RAM
with write forwarding ``mw_slot_ram``) are in
``rtl/common``.

The record stream
-----------------

From mw_prs to mw_vdt the units pass records over one valid/ready link each. A record has a
type, a cache slot, a flow index, a tag and 1,024 bits of data.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Record
     - Made by
     - Meaning
   * - START
     - mw_prs
     - The frame's descriptor: handle, key, hashes, parsed fields, epoch stamp. Later units
       add their results (header list, lookup status, ordering decision, scan range).
   * - END
     - mw_prs
     - The frame has fully arrived: length and status. mw_ver and mw_rul add their results.
   * - FILL
     - mw_flw
     - A context for slot S. Each unit writes its slice into its slot RAM.
   * - EVICT
     - mw_flw
     - Slot S leaves the cache. Each unit adds its slice to the record. mw_vdt returns the
       whole context to mw_flw, which writes it to DRAM.
   * - FLUSH
     - mw_flw
     - The answer to mw_tro's hold-timeout request for the flow in slot S. A flow outside the
       table is answered with slot 0 and lookup status ``FLW_NONE``, which every unit ignores.

The stream is packet-serial. After a START comes nothing but that packet's side-lane beats
until its END, and tokens travel only between packets. Because FILL and EVICT travel in the
stream, an EVICT reaches every unit after the last packet of the old flow and a FILL before
the first packet of the new one. A slot can therefore be reused as soon as its EVICT has
been sent, with no reference counts.

Each unit reads its slice at START or at a token and writes it back at END or at the token.
It forwards its own newest write to a following record of the same slot, so back-to-back
packets of one flow see each other's updates with no bubble. A unit commits a packet's
changes only at an END with good status, so a bad frame leaves no trace in flow state.

The links from mw_anc to mw_ver and from mw_ver to mw_rul carry a side lane next to the
record: payload beats on the first and content events on the second. One transfer can hold a
record and a lane beat. With a START the lane beat follows it, and with an END the lane beat
comes first. This lets a 64-byte frame cross each link in two cycles, which the line-rate
budget needs (a frame arrives every 2.69 cycles), where separate START, data and END
transfers would take three.

A frame is scanned cut-through, while it is still arriving, because the latency target
leaves no time to scan a jumbo frame after its last byte. mw_pbf publishes how many bytes of
the frame being written are already in the cell RAM, and mw_anc reads no further.

Because scanning is cut-through, a frame that ends with an error may already have sent its
content events. They are counted (``VER_MATCH``, ``RUL_EVENT``, ``RUL_CHECK``), and mw_rul
discards their inserts at the bad END.

Packets that are not TCP or UDP flows (other protocols, IP fragments, non-IP frames, parse
errors) carry no slot. They take the same stream, see header-only rules only, and are not
scanned. A frame without a fixed IP header of its ethertype's version (a non-IP ethertype, a
third VLAN tag, a frame under 14 bytes or cut before the end of that header, a wrong version)
matches no header rule.

Flow context
------------

A flow is one direction of a TCP or UDP 5-tuple, with IPv4 addresses in IPv4-mapped IPv6
form. Its context is 128 bytes in two 64-byte beats. The static beat holds the key, valid
bit, epoch, rule group, header list and mw_rul's two stream offset bits. The volatile beat holds what changes with every
packet: tick, TCP state and sequence numbers, anomaly, blocked bit and drop sequence, held
entries, the tail, pending chains and the matched-set count. A write-back moves the volatile
beat alone unless the static beat changed. ``rtl/include/mw_ctx.vh`` gives every field.

.. list-table::
   :header-rows: 1
   :widths: 14 66 20

   * - Owner
     - Fields
     - Bits
   * - mw_flw
     - key, valid, epoch, tick
     - 322
   * - mw_rul
     - rule group, header list (16 IDs of 12 bits), list flags, set count, wrapped and high
     - 211
   * - mw_tro
     - TCP state, next and base sequence, anomaly, held-flow index, hold tick, 4 held entries
     - 223
   * - mw_vdt
     - blocked, drop sequence
     - 34
   * - mw_anc
     - tail count and 15 tail bytes
     - 124
   * - mw_ver
     - chain count and 4 chains of node, bytes compared and raw-match bit
     - 95

Flow table in DRAM
------------------

The flow table has B buckets of four ways, B = 2^n with n from 9 to 21, so 2K to 8M ways hold
1K to 4M flows at a load of at most one half. The flow index is bucket times four plus way.
Each flow has two candidate buckets from two independent hashes, and a new flow is inserted
into the emptier one. With two choices, a load of one half leaves only a few flows at 4M
without a way, and those go to an on-chip stash of 256 flows with contexts in a DRAM stash
region. A flow that finds no way and no stash entry is a table-full event, and its packet
takes the rule group's fail mode.

A miss reads both directory lines in parallel, then the context of each way whose
fingerprint matches until the full key matches. The cache set is stored in the directory so a
cached flow can also be found from its flow index. The message protocol of misses, parking,
hand-over, eviction and write-back is in ``flow_protocol.rst``, which also reports the Murphi
runs that checked it.

After ``FLOW_START`` mw_flw writes zero to the whole configured directory and only then opens
ingress. Without this, flows from before a reset would be found again in DRAM with stale
held-segment indices, and random power-up contents would make buckets look full.

Flows leave the table by aging. Each change of the tick allows ``AGING_RATE`` bucket visits,
and the aging engine walks the directory one bucket per visit, with up to eight visits in
flight. A bucket that a miss or FLUSH holds is skipped until the next pass. A visit costs at
least one directory read, so the engine visits at most about one bucket every 23 cycles at a
400 ns read latency (about 1,700 a tick at the reset ``TICK_DIV``), and a larger
``AGING_RATE`` gives no more. A flow is idle when its last packet is ``IDLE_TIMEOUT`` ticks old, or
``CLOSE_TIMEOUT`` ticks after a FIN or RST. A cached flow is aged by the tick in its slot
information and leaves the cache by an EVICT whose context is dropped instead of written
back. A flow that is not cached is aged by the tick and TCP state of its DRAM state beat, and
never while it has held segments. The visit then writes the bucket's line without the idle
flows. The last packet counts from its good END, and a miss counts as a packet, so a flow
whose first packet after a miss is bad is not aged at once. A FLUSH is not a packet. mw_flw sees the
held segments of a cached flow only in the context that mw_vdt returns for its EVICT. When
that context shows held segments, it is written back as for any eviction and the flow keeps
its way, so a flow is aged only after the hold timeout has dealt with its segments. Stash flows are not visited. A visit that frees a
way moves one stash flow of that bucket back into it. Only a flow that is not cached and has
no held segment and no matched-set line may move, because its flow index changes with the
move, so the visit tries the stash flows of the bucket in entry order until one can move.
One move-back runs at a time, and a visit waits for it. Its
context is copied to the new index before the line is written. Ticks are 16 bits wide, so a flow idle for 65,536 ticks
or more would look young again. A visit every ``2^n / AGING_RATE`` ticks keeps far below
that.

When both candidate buckets of a new flow are full and the stash is full too, the miss
handler tries one-step relocation: it moves one resident of either bucket to that resident's
other bucket, and the new flow takes the freed way. Each way of a directory line records its
flow's other bucket, so no hash has to be computed again. A relocated flow changes its flow
index, so a resident may move only when it is not cached, holds no segments, has no
matched-set line and no pending write-back, and its context is copied to the new index.
One relocation runs at a time in mw_flw, and a miss that needs one while another runs waits
for it.

The handler tries the residents of line A, then of line B, in way order. A resident whose
other bucket is one of the new flow's buckets, or whose way records no other bucket, is
passed over. For the others the handler takes the other bucket as a third bucket, but only
when no other handler holds or waits for it, and it never waits for it, so no cycle of waits
can form. It reads that bucket's line, and if it has a free way, checks the resident as a
move-back does. It then copies the context, writes the other bucket's line with the resident
and, after that write's B response, gives the third bucket back and writes the first line
with the new flow in the resident's old way. The resident is thus in both lines for a while,
never in neither. Lookups of the moving flow wait throughout, because its candidate buckets
are exactly the two lines that the move changes and the handler holds the first of them
until its FILL. When no resident can move, the outcome is table full. The C++ table run with
relocation (``make churn-relocate``) has no table-full event at 4M flows where move-back alone
has some (``make test-churn``). That run moves the first resident whose other bucket has a
free way and does not model the conditions that keep a resident in place, and no run of the
design at that size has been made.

TCP ordering
------------

mw_tro compares each segment with the flow's next sequence number. An in-order segment is
scanned and advances it. Bytes before it are trimmed (first copy wins), a segment that lies
wholly before it is forwarded unscanned, and a partial overlap sets the flow's anomaly flag.
The first segment of a flow sets the next sequence (after a SYN, its sequence plus one). A
zero-length segment is never out of order.
UDP datagrams are scanned one at a time, with no tail, chain or set carried between them.

A segment beyond the next sequence number is held when first + L - next, modulo 2^32, is
below 65,536, where first is its first sequence number and L its length. Its
START is marked ``TRO_HOLD`` in ``ST_TRO_ACT``, so mw_anc does not scan it and mw_vdt neither
gives it a verdict nor sends it out. At its good END, mw_tro copies the frame from mw_pbf to a
DRAM held slot and frees its cells. A flow with held segments owns one of 16,384 held-flow
indices, and its four held slots are that index times four plus 0 to 3, so the held region has
65,536 slots of 9,216 bytes. The four held entries (low 16 bits of the stream offset and the
payload length) are fields of the TCP slice and travel in the context when the flow is
evicted. A segment that lies wholly inside held bytes is not held again (see below).

When next reaches a held entry at the good END of a packet, a drain starts. mw_tro marks the
flow as draining in mw_flw (``DRAIN_MARK``), clears the held entries and re-injects every held
frame of the flow, in sequence order, through mw_prs. The re-injected frames are parsed and
looked up again and are decided like any other segment, so a frame still beyond next is held
again. MAC packets of the flow that reach mw_tro during the drain wait in mw_tro's deferred
queue with their cells left in mw_pbf. After the last re-injected frame, the deferred packets
are decided in order, and when none is left the drain ends (``DRAIN_END``). A bad END starts
nothing, and the held segments stay held until the sender's retransmission closes the gap.
A held frame whose DRAM data comes back with an error response is lost. It is not
re-injected, the drain goes on without it and ends as usual, and next stays at the frame's
first byte, so the sender's resend of it is scanned in order. Held frames behind it come back
beyond next and are held again.

First copy wins between held and new bytes, a byte of a held segment is never scanned
from another frame, and no frame that carries a byte of a held segment leaves before the held
copy has its verdict. A copy whose new bytes all lie in held segments is dropped
(``TRO_HELD_COPY``, ``VDT_DROP_TCP``), because the held copy brings those bytes. A segment at
next that runs into held segments is scanned up to them and then held itself, behind them,
and the drain that its END starts sends the held copies first, scanned in order, and the
frame last. For example, with next at 1,100 and 1,200 to 1,299 held, a segment 1,100 to 1,249
is scanned for its first 100 bytes, next becomes 1,200, the held segment is scanned whole, and
the segment follows it behind next, unscanned, with its verdict. A segment with new bytes on
both sides of a held segment (a coalesced resend) is scanned in two passes. Its new bytes up
to the held segment are scanned at once, and the frame is held for its bytes beyond, so it
comes back after the held copy and is scanned from there. The frame's verdict takes every
pass into account: mw_vdt carries a mirror or drop verdict of an earlier pass to the last
one, which forwards or drops the frame once. Every pass is decided under the rule version of
the first (Rule versions). Such a frame is held only when the drain can
start at its END. When all four drain entries are busy, it is dropped for the sender to resend,
under either fail mode. When the flow's four held entries are taken, the frame wins over the
held segments instead: it is scanned whole, in order, and the held copies it covers come back
as old data. A segment beyond next that overlaps the start of a held segment is not held. One
that starts inside a held segment is held for its bytes beyond it, so held segments never
overlap.

A fifth held segment of a flow, a hold that finds no free held-flow index, or a segment for
which first + L - next, modulo 2^32, is 65,536 or more takes the rule group's fail mode.
Fail open skips the gap and
scans the segment to its end as a discontinuity, so mw_anc, mw_ver and mw_rul drop their
carried stream state, and the flow's held frames are re-injected behind it as old data (a held
frame that reaches past the segment is scanned from there). Fail closed drops the
segment with a counted reason, and the held segments stay until the gap closes. Because held
slots are taken four per flow, the pool is full at 16,384 flows with held segments, which may
be fewer than 65,536 held segments.

A flow's first held segment may wait ``HOLD_TIMEOUT`` ticks. mw_tro scans its table of held
flows one entry a cycle in the background and asks mw_flw for a FLUSH of a flow that has
waited longer, whether or not the flow is cached. At the FLUSH the flow takes its fail mode.
Fail open moves next to the nearest held segment and re-injects all held frames, and the
first one scanned is marked as a discontinuity. Fail closed leaves next where it was and
re-injects the held frames too. None of them is held again, so each one beyond next takes the
fail mode as it comes back: under fail open it is scanned as a discontinuity, and under fail
closed it is dropped with the fail-closed count in mw_vdt, and the sender's retransmission
closes the gap.

When a rule drops or blocks a TCP segment that carried new bytes, or fail closed drops it for a
set or chain overflow, mw_vdt saves the segment's first new sequence number in the flow context
(unless one is saved) and drops every later segment of the flow that covers that byte. mw_tro
has already moved next past the segment by then, so without this the sender's retransmission
would be trimmed as old data, scanned for nothing and passed with the dropped content in it.

Content matching
----------------

mw_anc takes the payload from mw_pbf at 32 bytes a cycle, starting at the scan offset that
mw_tro gives, and puts the flow's last 15 stream bytes (the tail) in front of it. Bytes are
folded to lower case. At each of the 32 byte positions it forms the 4-, 8- and 16-byte
windows ending there and looks each up in its class's Bloom filter: k = 3 partitions of
64 Kbit with one H3 hash each, replicated so that all 96 lookups finish in one cycle. The
beat, its stream offset and its 96-bit hit vector go to mw_ver.

The anchor of a string is its first 4, 8 or 16 bytes. The rule compiler may anchor a string
of 16 bytes or more in any class and must balance the classes. At about 5,500 anchors per
class a lookup has a false-positive rate of about 5 x 10^-4, about 0.05 false candidates a
cycle against the target of 0.08. A rule set in which more than about 56% of the strings are
4 to 7 bytes long cannot be balanced and exceeds the target. That is a limit of this
specification. The H3 constants are the table in ``rtl/anc/mw_anc_h3.vh``, which a generator
makes from a fixed seed. Software uses the same table to set Bloom bits.

mw_ver keeps the segment and its tail in a 4 KiB payload ring and turns hits into candidates
in a 64-entry queue. It keeps accepting beats while the queue is full and stops only when a
new beat would overwrite bytes that its oldest candidate still needs. A string of 'A' x 100
against a run of 'A' bytes shows why: a queue full of candidates waits for bytes 96 to 99,
which only new beats deliver.

For a candidate mw_ver computes the CRC of the folded anchor, reads the class's index memory
and follows the entry into the pattern memory. The strings behind one index entry form a
prefix tree of fragments of up to 32 bytes. A node lists up to 8 children by their first
folded byte, so after any number of compared bytes a candidate has one live path. A node
with more children (up to 256, HTTP header names behind "user" for example) spreads them
over select nodes, and a case-sensitive string with the same folded bytes as a
case-insensitive one (a case twin) ends in a select node behind it. Two case-sensitive
strings that differ only in case part at a wide node that selects by the raw byte. Each
costs one more step of the walk, so every lane still reads one node a cycle.

The pattern memory is a pool of 49,152 nodes of 504 bits with a 16-bit node address, shared
by both epochs. The seed-1 set of the rule-set generator (16,384 strings,
``dv/gen/ruleset.py --seed 1 --contents 16384 --rules 32768``) needs 35,136 nodes, which
leaves 29% of the pool free for the strings of the next rule version during an update. Strings
that share a prefix ("/cgi-bin/phf" and "/cgi-bin/wrap") share the nodes of that prefix.
The glue logic checks each node's kind and predecessor tag before it extends a chain, as the
hash-memory thesis does. Two fragment compares run each cycle, from two copies of the
pattern memory. Candidates retire in queue order, so content events leave in start-offset
order, and events with one start offset leave by anchor class (4, 8, 16) and then by end
offset. Each event carries the content ID and the stream offset of the string's last byte.

A candidate exists only where an anchor window ends in the segment's new bytes, and windows
may reach back into the tail. A string whose anchor ends after a segment boundary is
therefore found through the tail, and a string whose anchor ends before the boundary through
a pending chain. Each occurrence is found exactly one way, and a string that lies wholly in
the tail is not reported again. Qualifier strings of 1 to 3 bytes, bound to an anchored
string and searched in the same segment, are described in the mw_ver page.

Pending chains
~~~~~~~~~~~~~~

A candidate that has compared every byte of its segment while its walk goes on becomes a
pending chain of the flow. This happens when the current node runs past the segment's last
byte, or when the node ends exactly there and has children. A chain holds three fields:

* the node address (16 bits), the node being compared or, when all of its bytes matched,
  the node whose child the next byte selects;
* the bytes of that node already compared (5 bits), 1 to 31, or 0 when all of them matched;
* the raw-match bit (chain bit 21), set when every byte of the path so far matched with its
  case, which a case-sensitive node further on needs.

Chains are kept in the context's chain slice, a count and up to 4 chains (chain bit 22 is
zero). They are saved in start-offset order, then anchor class order, which is the order in
which candidates retire, and the first 4 are kept. A 5th and later chain of one segment is a
chain overflow: it is counted as ``VER_CHAIN_OVF`` and sets ``EN_VER_CHAIN_OVF`` on the END,
and mw_vdt applies the rule group's fail mode. Fail closed drops the segment
(``VDT_DROP_FAIL``) and saves its first new sequence number as the flow's drop sequence, so the
sender's retransmission, which covers that byte, is dropped too (``VDT_DROP_TCP``).
Fail open passes it, keeps the first 4 chains and loses the rest.

A segment carries chains when mw_tro scans it (``TRO_SCAN``), it is TCP, its flow has a
cache slot and it has new bytes. Its saved chains resume at its first new byte, ahead of any
candidate of its own, so events stay in start-offset order. A resumed chain compares the
rest of its node and then walks on as any candidate does, and it may be saved again if the
segment ends first. A 1,024-byte string can thus cross any number of segments, 1-byte
segments included. The end offset of an event found through a chain is the stream offset of
the string's last byte, as for any other event. The chains are written back at the segment's
END when its status is good. A bad END leaves the chains as they were, so the retransmission
of the segment resumes them again. A segment that carries no chains (a zero-length segment, a
segment that is not scanned) leaves them alone, and a UDP datagram has none.

The saved chains are dropped, and counted as ``VER_CHAIN_DROP``, at a segment whose START has
``ST_TRO_DISC`` (fail open over a sequence gap) or ``ST_EPOCH_CHG`` (the flow's stored epoch
differs from the packet's). A new flow (``ST_NEWFLOW``) starts with none. The segment then
saves its own open candidates as usual.

Rules
-----

A rule is an action, one header rule and zero to eight contents, all required. mw_hcl gives
each packet its header list, the first 16 matching header rules (lowest ID first) of the
vector without TCP flags, and its header-only result, from the vector with flags ANDed with
one mask per action. A flow takes its header list and rule group from its first packet and
again after an epoch change.

mw_rul takes one content event a cycle. The event reads the content's rule list, and every
rule in it costs one check a cycle. A check confirms the rule's header ID against the flow's
header list and looks up the rule's other contents in the flow's matched-content set. The
set holds up to 32 entries of content ID and end offset per cache slot on chip, so a check
never waits for DRAM. The set keeps only the occurrences that can still decide a check, as
described under Set capacity below. A 33rd entry is a set overflow. The packet's inserts are
committed at a good END. At EVICT mw_rul writes the set's changed lines
to DRAM, and after a miss the set's occupied lines arrive with the context in mw_rul's
staging buffer.

A discontinuity (fail open, or every UDP datagram) starts the packet with an empty set, and a
set overflow takes the group's fail mode: fail closed drops the packet (``VDT_DROP_FAIL``) and,
for a TCP segment, saves the drop sequence as a chain overflow does, and fail open keeps the
first 32 entries.

A content's rule list is a chain of list entries of up to 16 rules each, so a content named
by any number of rules is checked against all of them at one check a cycle. A content named by
many rules with different header rules is better marked shared, as described below.

Positional modifiers
~~~~~~~~~~~~~~~~~~~~

Each content of a rule may carry modifiers. Content i (counted from 0 in the order of the rule
entry) may have an offset o and a depth d, measured from the stream start, and a distance x
and a within w, measured from the occurrence chosen for content i - 1 of the same rule. Stream
offsets count from 0. For an occurrence of a content of L bytes that ends at stream offset E,
the start offset is S = E - L + 1. For content i - 1 we write P for the end offset of its
chosen occurrence, and for content 0 we take P = -1, so its distance and within count from
the stream start. Each modifier is present or absent on its own, and every bound is
inclusive:

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Modifier
     - Condition
     - Absent
   * - offset o
     - S >= o
     - no bound, and depth counts from 0
   * - depth d
     - E + 1 <= o + d (o = 0 without offset)
     - no bound
   * - distance x (unsigned)
     - S >= P + 1 + x
     - no bound
   * - within w
     - E - P <= w
     - no bound

So depth d keeps the content inside the d bytes that start at offset o, and within w keeps it
inside the w bytes that follow the previous content's occurrence. Within alone sets no lower
bound, so the content may then also start before the previous one ends. A content with a
distance or a within is relative.

A check of a rule with modifiers passes when the rule's header ID is in the flow's header list
and one occurrence can be chosen for each content so that every condition holds. The
occurrences are the set's entries of that content after the event's insert, and the event
itself when it is that content. Every combination is tried. One occurrence may serve two
contents of a rule that name the same string. A rule without modifiers needs only the presence
of its contents, as before. Which occurrences of a content the set holds is decided by its
keep mode (see Set capacity), and an occurrence that the set does not hold counts only in its
own event's checks.

Take "abcd" at start offsets 0 and 500 and "wxyz" at 506 (end offsets 3, 503 and 509), with
the "wxyz" event checking these rules:

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Rule
     - Result
   * - "abcd" offset 0 depth 20, then "wxyz"
     - matches with "abcd" at 0 (0 >= 0 and 3 + 1 <= 0 + 20)
   * - "abcd", then "wxyz" within 10
     - matches with "abcd" at 500 (509 - 503 <= 10), not with the one at 0 (509 - 3 > 10)
   * - "abcd", then "wxyz" distance 2 within 6
     - matches (506 >= 503 + 1 + 2 and 509 - 503 <= 6)
   * - "abcd", then "wxyz" distance 3 within 10
     - does not match (506 < 507 with "abcd" at 500, and 509 - 3 > 10 with "abcd" at 0)

A check of a rule with modifiers holds the check pipeline for the rule's content count plus
two extra cycles, so it costs that many checks of time. Rules with modifiers should be a small
share of the rules checked per packet.

Stream offsets past 4 GiB
~~~~~~~~~~~~~~~~~~~~~~~~~

Stream offsets and end offsets are 32 bits, so a flow that carries more than 4 GiB sees them
wrap. We keep two bits per flow with mw_rul's slice, saved in the context's static beat:
wrapped (the stream has passed 2^32) and high (bit 31 of the stream offset after the last
committed packet). A START with ``ST_NEWFLOW`` clears both. Only a packet with a slot and
``ST_SCAN_LEN`` above 0 updates them, because a packet that scans nothing carries stream
offset 0. At its START, wrapped is set when high is set and bit 31 of ``ST_STREAM_OFF`` is
clear. At its good END, with N = ``ST_STREAM_OFF`` + ``ST_SCAN_LEN`` as a 33-bit sum, wrapped
is set when bit 32 of N is set, and high takes bit 31 of N. Every other START keeps the bits,
and a bad END changes neither. Because high is checked at every START, a wrap is found even
when the packet that crossed it ended bad. A packet without a slot uses both bits as 0, and
its scan range still counts below.

A packet is past 4 GiB when the flow's wrapped bit is set after its START, or when its scan
range crosses 2^32 (N is above 2^32, so a packet that ends exactly at 2^32 does not cross). Every event and check of such a packet is past
4 GiB, also an event that ends before the wrap, because the set may already hold an entry of
the same packet that ended after it. Until then every end offset in the set is a true offset
below 2^32, and the modifiers are the plain conditions of the table above, exact at any
distance. For example, with "abcd", then "wxyz" distance 0 on a flow of 3 GiB, "wxyz" at
end offset 103 and "abcd" at 0xA0000003 do not match, and "wxyz" at 0x90000003 after "abcd"
at 39 does.

In a check past 4 GiB every test against the stream start fails for every occurrence:
offset, depth, and the distance and within of content 0. A true offset past 4 GiB would
still pass an offset test, but we cannot tell an old occurrence from a wrapped one by its 32
bits, so we never let an absolute test pass there.

Distance and within of content i >= 1 in a check past 4 GiB compare end offsets in serial
arithmetic. We say a is at or after b when bit 31 of (a - b) mod 2^32 is 0. Distance x holds
when E - L - x is at or after P, and within w holds when P + w is at or after E, with every
sum taken mod 2^32. These agree with the table above when the tested difference of the true
offsets, (E - L - x) - P or (P + w) - E, lies in [-2^31, 2^31). Two occurrences less than
2^31 - 2^17 bytes apart always qualify. For example, with "abcd" at E = 0x00000005 (it
wrapped inside its packet) and the previous content at P = 0xFFFFFFF0, distance 2 holds
(0x00000005 - 4 - 2 - P = 0x0000000F, bit 31 clear) and so does within 32 (P + 32 - E =
0x0000000B).

Set capacity
~~~~~~~~~~~~

A long flow repeats its common strings many times, and keeping every occurrence would fill the
32 entries. We keep only occurrences that can still decide a check. A rule uses the set when
it has two or more contents or has modifiers, because only such a rule can pass through an
occurrence other than its event's own. The compiler gives every content three properties from
the rules that use the set and name it:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Property
     - Value
   * - keep mode
     - none when no such rule names the content. Otherwise first, last or every, from the
       pull of each position of the content in each such rule (below).
   * - header
     - the header ID of these rules, when they all have the same one
   * - limit
     - the largest end offset that any position of the content accepts. A position with a
       depth d accepts up to o + d - 1 (o = 0 without offset), content 0 with a within w up to
       w - 1, and with both the smaller of the two, taken as 0 when negative. The limit is
       given only when every position of the content in these rules has such a bound.

A position pulls late when a later occurrence there serves every check that an earlier one
serves, and early in the opposite case. The content's own offset and distance, and a within
of the next content of the rule, pull late. The content's own depth and within, and a
distance of the next content, pull early. A position of a rule without modifiers, or with
none of these, is neutral. The keep mode is first when no position pulls late, last when no
position pulls early, and every when both occur. Since one content's occurrences arrive in
end-offset order, keep first holds the earliest occurrence and keep last the latest, which
serve every check that a dropped one could.

An event's insert follows its content's properties in this order:

1. Keep none, or a header that is not in the flow's header list: no entry.
2. A limit, and the event is past 4 GiB or ends after the limit: no entry.
3. Keep first: an entry only when the content has none. When the event is past 4 GiB and ends
   2^30 bytes or more after the content's first entry (bit 31 or 30 of the difference mod
   2^32 is set), its end offset is written over that entry instead, because serial compares
   cannot reach an entry 2^31 bytes back. Before that the first entry stays.
4. Keep last: when the content has an entry, its first entry takes the new end offset, and
   the count stays. Otherwise an entry is appended.
5. Keep every: an entry is appended.

Only an append that finds 32 entries is a set overflow. An event that takes no entry or
overwrites one never overflows. In a packet that is not past 4 GiB every check result is the
one that keeping every occurrence would give, as long as neither set overflows. Past 4 GiB
this also needs every tested difference to lie in the serial range above and no keep-first
entry to have been overwritten. An overwrite loses the checks that only the old occurrence
served, such as a next content that starts within its distance after the new one. Note also
that an entry 2^32 bytes and a little older looks young to the age test, so the overwrite does
not bound the age of every entry. For example, take the rule "abcd",
then "wxyz" within 20, on a flow that carries "abcd" 1,000 times before one "wxyz" and 40
other strings named only by single-content rules. "abcd" keeps last and the other 40 keep
none, so the set holds two entries when "wxyz" arrives and the rule passes with the last
"abcd". A content whose positions pull both ways ("abcd", then "wxyz" distance 2 within 6
makes "abcd" keep every) still takes an entry for every occurrence below its limit. The keep
mode is taken over the rules of every header, so a content that pulls late under one header
and early under another keeps every occurrence even in a flow that lists only one of them.

Shared-content groups
~~~~~~~~~~~~~~~~~~~~~

A content named by many rules (a common string such as "GET ") would cost one check per rule
at every event. The compiler marks shared every content named by more than 16 rules and splits
its rules by header rule, as the rule-processing paper does. It keeps the plain list for a
content whose pairs do not fit the shared index or the group pool. For a shared content the event reads, for each header ID h
in the flow's header list (in list order, one a cycle), the shared index of the packet's bank
at bucket (content ID + 3 h) mod 8,192. A bucket holds four ways of content ID, header ID and
group line. A way that holds (content, h) names the first group line of the rules that carry
the content and header rule h. At most one way matches, and no match means that no rule of
that header rule names the content.

A group line holds up to 16 rules (a rule list entry and a count), a dictionary of up to 15
companion contents, and per rule a 15-bit mask of the companions it needs. A companion is a
content of the rule other than the shared content. The group check looks up each dictionary
content in the set after the event's insert and in the event itself, and selects the rules
whose companions are all present. Only those take a full check, in list order, one a cycle. A
group line may name a next line, so (content, h) with more than 16 rules uses a chain.

The full check decides, so the matches are those of the plain list. The number of full checks
of a shared event is exactly the number of rules that name the content, whose header ID is in
the flow's header list and whose other contents are all in the set. The event spends one cycle
per distinct header ID of the flow's list on index reads, two cycles per group line and one
per full check, plus a few cycles of latency between them. A content shared by 135 rules on one
header rule costs one index read, at least 9 group lines and the full checks of the rules whose
companions are present (``test-rul`` measures 6 checks and 10 lines with three companions
present). Spread over many header rules it costs at most 16 index reads and the lines of the
listed header rules.

Rule versions in mw_rul
~~~~~~~~~~~~~~~~~~~~~~~

The content table, the shared index and the rule table have two banks, selected by bit 0 of
the epoch stamp in the packet's START. Rule lists, group lines and modifier entries are pools
that both epochs share. A START with ``ST_EPOCH_CHG`` takes the new header list and starts
with an empty set.

Verdicts
--------

mw_vdt decides each packet when its END arrives and sends packets out in stream order.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Condition, first that applies
     - Verdict
     - Counter
   * - END status not good (MAC error, truncated, oversize, runt)
     - drop
     - ``VDT_DROP_FRAME``
   * - END status lost (a held frame with a DRAM read error after its header)
     - drop
     - none, mw_tro counts it in ``TRO_HELD_ERR``
   * - Flow blocked
     - drop
     - ``VDT_DROP_BLOCKED``
   * - mw_tro drop other than a copy of held bytes, or a set or chain overflow under fail
       closed, in this pass or carried from a split pass
     - drop
     - ``VDT_DROP_FAIL``
   * - mw_tro drop of a copy of held bytes
     - drop
     - ``VDT_DROP_TCP``
   * - Rule drop carried from a split pass
     - drop
     - ``VDT_DROP_RULE``
   * - Segment covers the flow's saved drop sequence
     - drop
     - ``VDT_DROP_TCP``
   * - Rule or header-only verdict block flow or drop
     - drop, and block sets the blocked bit
     - ``VDT_DROP_RULE``
   * - Parse error or long header with ``PARSE_ACTION`` = 1
     - drop
     - ``VDT_DROP_PARSE``
   * - Otherwise
     - pass
     - ``VDT_PASS``

The rule verdict is the highest verdict of the matched content rules, a rule's code 3 counting
as pass. The header-only verdict comes from the OR of the action masks over the matching
header rules: block flow when its block-flow bit is set, otherwise drop when its drop bit is
set. A packet whose header rules drop and block it therefore blocks the flow. The higher of the
two verdicts applies (block over drop over pass).

A split pass (mw_tro unit document, Split resend) is scanned but not sent out. mw_vdt makes
its alert record, block bit and drop sequence at once, and carries its mirror, rule-drop and
fail-drop verdicts to the frame's last pass, which forwards or drops the frame once.

Alert and mirror are added to the verdicts of the rows counted by ``VDT_DROP_RULE``,
``VDT_DROP_PARSE`` and ``VDT_PASS`` only. A frame dropped as a
bad frame, for a blocked flow, by a fail mode, as a copy of held bytes or for the drop sequence makes no alert, although
its payload may have been scanned. A packet makes one alert record when any matched rule or
header-only rule carries the alert flag. The record names the lowest matched content rule with
the alert flag, and a header-only rule (with the record's header-only flag set) only when no
content rule alerts. mw_hif drops and counts records when its ring is full, so the host never
stalls the data path.

A packet with the mirror flag on one of the same rows is copied to the host's mirror
ring as received. mw_vdt keeps the frame's cells until mw_hif has read them, and the frame
leaves or is dropped as its verdict says without waiting for the copy. A copy is dropped and
counted when eight copies are outstanding or when software has posted no buffer, and a frame
longer than its buffer is cut. The formats are in the interface document.

A segment that covers the saved drop sequence is processed by mw_tro, mw_anc, mw_ver and
mw_rul like any other segment, and mw_vdt drops it. A sender retransmits from its first
unacknowledged byte, which is at or before the saved sequence number, so every retransmission
of the dropped data covers it. Every content event runs the checks of its rule list, even
when its content is already in the set, so a drop rule drops every packet in which one of its
contents occurs once the others are present.

Rule versions
-------------

Software writes new rules into the banks not in use and then requests an epoch swap. mw_prs
stamps each frame with the epoch current when its first beat leaves the cell reservation
behind the ingress FIFO, so a frame still waiting in the FIFO at the swap takes the new epoch.
Every unit selects its bank from bit 0 of that stamp. ``STATUS.SWAP_PENDING`` stays set until
the last frame of the old
epoch has left. Pools (pattern nodes, rule lists, modifiers) are shared by both epochs, and
software writes new entries into free space and frees old ones after the swap drains. Bloom
filters have no bank. Software first sets the bits of new anchors, swaps, and clears stale
bits after the drain. A flow whose stored epoch differs from its packet's drops its chains
and set and takes a new header list, so a chain never continues into nodes of another rule
version.

The stored epoch that counts here is the stamp of the flow's last packet decided by mw_tro
with a good END, and mw_tro sets ``ST_EPOCH_CHG`` in the START it passes on. It compares in
decision order, because packets deferred behind a drain pass mw_flw before the re-injected
frames that are decided ahead of them. A re-injected frame compares like any other packet,
with the stamp it carries from mw_prs (taken at re-injection, or kept from its first pass, below). The first packet of a new flow (``ST_NEWFLOW``) and a
packet without a slot never carry the flag. A flagged packet that carries no chains leaves
the saved chains in place, so mw_tro also flags the next packet of the flow that carries
chains. mw_flw keeps its own stored epoch in the static
beat, written at every good END in lookup order, and still compares it at the lookup, but
mw_tro overwrites the bit, so the units behind (mw_anc, mw_ver, mw_rul, mw_vdt) see only the
decision-order flag. Example: a flow holds 213 (epoch 0), and its gap closer 263 and a
follower 264 (epoch 0) arrive just before a swap, so 264 is deferred. 213 comes back stamped
epoch 1 and the decision order is 263, 213, 264. 213 carries ``ST_EPOCH_CHG`` (0 to 1), so
does 264 (1 to 0), and a packet of epoch 1 after 264 carries it again.

mw_csr keeps a count of frames in flight for each of the two epochs that can be live at once.
mw_prs raises ``stamp`` for every first beat it takes, MAC or re-injected, unless the frame
belongs to a kept job (below), and mw_vdt reports ``done`` with the stamp when a frame's cells are
freed and ``held_left`` when the END of a simply held frame passes it. A simply held frame is
stamped again at re-injection, so the drain never waits for a hold timeout, and a re-injected
segment sees the same epoch as the packets of its flow that arrive with it. A second swap is
refused while one drains, so bit 0 of the stamp always tells the two live epochs apart. The
register rules are in the interface document.

A frame scanned in two passes (a split resend or tail hold, mw_tro unit document) is one
packet and sees one rule version. Its first pass is decided under its arrival stamp, and the
drain job that this pass's END starts or extends (a kept job) re-injects every one of its
frames under that stamp: the held frames ranked ahead of the frame, and the frame's copy,
which is last. mw_tro hands the stamp to mw_prs with each frame of the job, and mw_prs takes
it in place of the current epoch and raises no ``stamp``. A copy that is split or held again
starts a kept job of its own in the same way. So every pass of the frame, and the held frames
between its passes, are decided under one version, and the flow sees no epoch change inside
the job. Every other drain stamps its frames again at re-injection.

The frame itself stays in flight under its epoch from its first pass until its copy leaves:
mw_vdt reports no ``held_left`` for a kept pass, and mw_tro reports the copy's loss when a
DRAM error takes it (``held_lost``). The other frames of a kept job were counted out at their
own holds, so mw_tro counts each one in again (``held_sent``) when mw_prs takes its first
beat, ahead of the copy. A swap therefore drains only after the copy, which its own drain
brings back at once. For example, with N+50 to N+99 held, the resend N to N+149 arrives under
epoch 0 and a swap follows before the drain reads come back. N+50 and the copy both come back
under epoch 0 and are decided with bank A, and ``SWAP_PENDING`` clears once the copy has
left. A frame held before the swap and re-injected by a gap closer after it is decided with
bank B.

Budgets
-------

At 400 MHz, 100 Gb/s is 31.25 bytes a cycle. A wire frame of F bytes arrives every
(F + 20) / 31.25 cycles, and the AXI4-Stream frame has F - 4 bytes.

.. list-table:: Line rate with cache hits
   :header-rows: 1

   * - Wire frame
     - Interval (cycles)
     - TCP/IPv4 payload
     - mw_anc cycles
   * - 64 B
     - 2.69
     - 6 B
     - 1
   * - 256 B
     - 8.83
     - 198 B
     - 7
   * - 1,518 B
     - 49.2
     - 1,460 B
     - 46
   * - 9,000 B
     - 288.6
     - 8,942 B
     - 280

mw_prs, mw_hcl, mw_flw, mw_tro, mw_rul and mw_vdt take a new packet every 2 cycles, and mw_anc
scans 32 bytes a cycle with no bubble between packets. At 64 bytes the cell RAM sees 0.4
writes and 0.75 reads a cycle against four single-port banks. mw_rul does one rule check a
cycle, so line rate at 64 bytes holds while packets need fewer than 2.69 checks each on
average. A stream in which every small packet completes a content listed by 16 rules runs at
about a sixth of line rate. That is a limit of this specification.

A miss at 256-byte frames moves two directory lines, a 128-byte context and a 64-byte
write-back, 320 bytes in all. At 45.3 Mpps all missing that is 14.5 GB/s of the 17.9 GB/s
that the DRAM model gives. The write-back carries the static beat only when it changed, so
``test-top-missrate`` measures 4.8 beats (306 bytes) a miss.

At 45.3 Mpps a miss arrives every 8.83 cycles, and by Little's law every resource that a miss
holds for T cycles needs T / 8.83 units. The table gives the holding times that
``test-top-missrate`` measures on the current design (41.1 Mpps) against what the design
provides.

.. list-table:: Misses at 256-byte frames
   :header-rows: 1
   :widths: 22 38 18 22

   * - Resource
     - Held per miss
     - Needed at 45.3 Mpps
     - Provided
   * - Miss handler
     - 448 cycles from allocation to free, of which 329 in the directory and context
       reads and 105 from the context to the release, most of it queued behind mw_anc
     - 51
     - 64
   * - mw_flw DRAM read credit
     - 4 beats for a read round trip of about 165 cycles
     - 75 beats
     - 256 beats
   * - Park entry
     - about 840 cycles from admission to replay
     - 95
     - 256
   * - Write-back table entry
     - about 100 cycles from EVICT to B response
     - 12
     - 64
   * - DRAM data
     - 3.9 read and 0.9 write beats
     - 0.54 beats a cycle
     - 0.70 beats a cycle
   * - mw_anc sequencer items
     - 9.7 (the START, 6.9 payload beats with the END on the last, the FILL, and the EVICT
       of the 86% of misses whose victim was valid)
     - 1.10 items a cycle
     - 1 item a cycle

The two DRAM reads of a miss cannot overlap, because the context address comes from the
directory line. mw_anc is the only resource short of the target. Its sequencer hands one item
a cycle to the hash stage, and a FILL or an EVICT takes an item of its own although it carries
no payload, so a stream in which every 256-byte frame misses needs about 10 cycles a frame.
In the run the sequencer emits an item in 77,429 of 77,824 cycles.

Verdict latency, from the last ingress beat to the first egress beat or the drop, is budgeted
at about 130 cycles for an in-order packet whose context hits, against the target of 256.

Errors and limits
-----------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Action
   * - MAC error, truncated frame, oversize (over 9,216 bytes), runt (under 60 bytes)
     - dropped, counted, no change to the flow's TCP, tail, chain, set or verdict state. The
       flow lookup happens at START, before the status is known, so a bad first frame of a new
       flow still inserts the flow into the table and counts ``FLW_NEW``. The flow's next
       frame then starts it as a first segment.
   * - Parse error or headers beyond 256 bytes
     - header-only rules only, then pass or drop by ``PARSE_ACTION``. A frame without a fixed
       IP header of its ethertype's version matches no header rule
   * - Table full, out-of-order segment, set overflow, chain overflow
     - the rule group's fail mode, counted. A scanned TCP segment that fail closed drops for an
       overflow saves the flow's drop sequence
   * - Retransmission
     - trimmed, counted, partial overlap sets the anomaly flag
   * - Alert ring full
     - record dropped, counted
   * - DRAM error response on a context read
     - counted, the context is treated as lost and the packet takes its group's fail mode
   * - DRAM error response on a held frame (its hold move's write or its re-injection read)
     - counted, the frame is lost and never forwarded (``TRO_HELD_ERR``). Its drain goes on as
       if it had been decided, and the flow carries on from the frame's first byte, so the
       sender's resend is scanned in order
   * - A full pattern memory, two anchors on one index entry
     - refused by the rule compiler (limit of this specification)
   * - A modifier value above 65,535, more than 4,096 rules with modifiers, more than four
       (content, header rule) pairs in one shared index bucket, more than 8,192 group lines
     - refused by the rule compiler for modifiers, a plain list for sharing (limits of this
       specification)

Departures from the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - Side lanes on the mw_anc to mw_ver and mw_ver to mw_rul links
     - START, a data beat and END as separate transfers take 3 cycles, more than the 2.69
       cycles between 64-byte frames.
   * - Prefix-tree children listed in the node instead of a sibling chain
     - Following sibling links is a loop that searches a RAM. One read of the node now selects
       the child.
   * - Drop sequence in mw_vdt's slice
     - A dropped segment's retransmission must be dropped too.
   * - Every occurrence kept for positional contents
     - One offset per content misses rules whose positions need another occurrence.
   * - Keep modes, header and limit per content
     - Keeping every occurrence of a common positional content overflows the set of a long flow.
   * - Serial compare of relative modifiers, absolute modifiers off past 4 GiB
     - 32-bit end offsets wrap in a flow longer than 4 GiB.
   * - Plain compares until the flow passes 4 GiB, and a packet that crosses 2^32 counted as past
     - Serial compares alone get pairs 2^31 apart wrong in flows of 2 to 4 GiB, and a wrapped
       entry of the crossing packet would be read as a plain number.
   * - Directory sweep after ``FLOW_START``
     - DRAM keeps stale flows across a reset.
   * - Chained rule lists instead of a 16-rule limit per content
     - A content named by many rules on one header rule gains nothing from sharing, and a
       list of any length still runs at one check a cycle.
   * - Group lines of 16 rules and 15 companions instead of one group per header rule
     - A 512-bit table entry cannot hold the masks of 135 rules, so a group is a chain of
       lines, each checked in one read.
   * - Every held frame of a flow is re-injected when a drain starts, not only the contiguous
       ones, and frames still beyond next are held again
     - No sort of the held entries into a contiguous chain is needed at the drain start, and
       a held-flow index is never shared between a drain and new holds.
   * - A segment with new bytes on both sides of a held copy is scanned in two passes, the
       frame held in between
     - A one-pass scan cannot scan the new bytes on both sides of a held copy, and splicing
       the held copy into the frame would need a second read path.
   * - The held frames of a hold timeout are re-injected under either fail mode and never
       held again, and under fail closed they are dropped as they come back
     - Each then gets its verdict and its count in mw_vdt like every other packet, no second
       way of dropping a held frame is needed, and no held frame waits a second timeout.

Unit pages
----------

.. toctree::
   :maxdepth: 1
   :glob:

   units/*
   flow_protocol
   interface
   design_review
   test_plan
   mutants
   known_issues
