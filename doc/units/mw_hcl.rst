mw_hcl, header classifier
=========================

mw_hcl sits between mw_prs and mw_flw and matches every IP packet against 4,096 header rules.
It writes two results into the START record: the header list (the first 16 matching header
IDs of the vector without TCP flags, lowest first) and the header-only result (the vector
with flags ANDed with one mask per action). The rules are split into 16 groups of 256, which
are searched in parallel, and each group's result is a 256-bit slice of the 4,096-bit vector.

Every record enters a record FIFO of 64 entries as it arrives. The key of a START whose
``ST_IP_VALID`` bit is set also enters a fixed-latency pipeline, which never stalls, and its
result lands in a result FIFO of the same depth. At the output a classified START waits for
the head of the result FIFO and takes its fields from it. Every result in flight belongs to a
record in the record FIFO, so the result FIFO cannot overflow. END records and tokens pass
unchanged and in order.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``up_*``
     - in
     - record
     - Records from mw_prs
   * - ``dn_*``
     - out
     - record
     - Records to mw_flw, START with the fields below filled in
   * - ``tbl_*``
     - in
     - 
     - Table writes. Writes to the tables listed below are taken every cycle
   * - ``evt``
     - out
     - 2
     - Event pulses, see below

.. list-table:: Parameters
   :header-rows: 1
   :widths: 24 14 62

   * - Parameter
     - Default
     - Meaning
   * - ``GROUPS``
     - 16
     - Rule groups of 256 rules. Must be 2, 4, 8 or 16. Header IDs from ``GROUPS`` × 256 up
       never match, and table writes for them are ignored
   * - ``RECORD_DEPTH``
     - 64
     - Depth of the record and result FIFOs. It must cover the pipeline latency for full
       throughput

START fields
------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Value
   * - ``ST_HDR_CNT``
     - 492:488
     - Number of listed header IDs, 0 to 16
   * - ``ST_HDR_OVF``
     - 493
     - More than 16 header rules matched (the count is then 16)
   * - ``ST_HO_ACT``
     - 497:494
     - Drop (bit 0), block flow (1), alert (2) and mirror (3), each set when any matching rule
       carries it. Drop and block can both be set, and mw_vdt then blocks
   * - ``ST_HO_RULE``
     - 509:498
     - Lowest matching header ID with the alert bit, or when none alerts, the lowest with any
       action bit. 0 when ``ST_HO_VALID`` is 0
   * - ``ST_HO_VALID``
     - 510
     - Any action bit is set
   * - ``ST_HDR_GROUP``
     - 515:512
     - Rule group (``HCL_GROUP``) of the first listed ID, 0 for an empty list
   * - ``ST_HDR_IDS``
     - 711:520
     - Header ID k at bits 520 + 12k upward. Entries past the count are 0

A START with ``ST_IP_VALID`` = 0 leaves with all these fields 0. The parse status does not
matter, so a packet with a parse error or a header beyond 256 bytes still gets its
header-only result, which mw_vdt applies before ``PARSE_ACTION``. The key fields are read as
mw_prs wrote them (zero ports and flags for packets that are not flows), and a packet whose
protocol is not TCP (6) uses flags 0 whatever its flags field holds. The packet's bank is bit
0 of ``ST_EPOCH``.

Boundary search
---------------

For each group and wide field (source and destination address, source and destination port)
the elementary interval of the packet's value is the number of boundaries at or below it, 0
to 512. Software writes boundaries in increasing order and fills the unused ones at the end
with all ones. A value of all ones therefore lands in interval 512, so the table compiler
must give interval 512 the vector of the rules that accept the all-ones value (the last used
interval and interval 512 are usually the same). Port boundaries are compared as 128-bit
numbers too, which we store as 17 bits: the port and one bit that is set when any of bits
127:16 is set. An all-ones port boundary is thus above every port.

The search is a binary search over an implicit tree, one RAM per level, so that each level is
read once per packet. Level k (0 to 8) holds the boundaries whose index i has a zero at bit
8 − k and ones below it, at node i >> (9 − k). Level 9 holds boundary 511 alone, which is
compared only when the first nine levels end at position 511.

.. list-table:: Search tree
   :header-rows: 1
   :widths: 14 20 66

   * - Level
     - Nodes per bank
     - Boundary indices
   * - 0
     - 1
     - 255
   * - 1
     - 2
     - 127, 383
   * - 2
     - 4
     - 63, 191, 319, 447
   * - k (up to 8)
     - 2\ :sup:`k`
     - (2j + 1) × 2\ :sup:`8−k` − 1 for node j
   * - 8
     - 256
     - every even index
   * - 9
     - 1
     - 511

A boundary write goes straight to the level and node its index selects, so software sees a
flat table of 512 boundaries. Each level takes two stages, a RAM read and a 128-bit compare,
and 10 levels take 20 stages.

Vectors and results
-------------------

The interval index of each field reads a 256-bit vector (bank 1 is placed after the 513
intervals of bank 0), and the protocol and flag nibbles read the four strides in the same
cycle. The AND of the four field vectors and the two protocol strides is the vector without
flags. The AND with the two flag strides as well is the vector with flags.

The header list comes from the vector without flags. Each group peels its lowest set bit 16
times, two peels a stage, so peel p always fills list entry p. A bit left after 16 peels
means the group alone matched more than 16 rules. The 16 group lists then pass a tree of
merges, one level a stage. A merge keeps the low list's count entries and shifts the high
list in behind them, and it flags an overflow when the two counts add up to more than 16.
The first listed ID then reads ``HCL_GROUP``.

The header-only result comes from the vector with flags. Per group we AND it with the four
action masks, OR-reduce each product, and find the lowest set bit of the alert product and of
the OR of all four products. One more stage picks the lowest group with an alerting rule, or
failing that the lowest group with any action.

At 16 groups a START leaves 37 cycles after it was accepted when mw_flw is ready. Every
stage takes a new key every cycle, so the unit takes one record a cycle with no bubble, which
is a packet every 2 cycles (a START and its END on consecutive cycles).

.. list-table:: Pipeline at 16 groups
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - 0 to 19
     - Boundary search, levels 0 to 9
   * - 20
     - Interval vector and stride reads
   * - 21
     - AND of the vectors, action mask reads
   * - 22 to 29
     - Group lists, two peels a stage. Header-only result per group (22) and over groups (23)
   * - 30 to 33
     - Merge of the group lists
   * - 34
     - ``HCL_GROUP`` read
   * - 35
     - Result FIFO write

Tables
------

Table formats are given in ``interface.rst`` (Header classifier tables). Address bits above
each table's fields are ignored, as are vector writes to intervals above 512.

.. list-table:: RAMs at full size (both banks)
   :header-rows: 1
   :widths: 30 20 50

   * - RAM
     - Size
     - Organization
   * - Address boundaries
     - 4.2 Mbit
     - 16 groups × 2 fields × 10 levels, 128 bits wide, 2 × 2\ :sup:`k` deep
   * - Port boundaries
     - 0.56 Mbit
     - 16 groups × 2 fields × 10 levels, 17 bits wide
   * - Interval vectors
     - 16.8 Mbit
     - 16 groups × 4 fields, 1,026 × 256 bits
   * - Strides
     - 0.5 Mbit
     - 16 groups × 4 strides, 32 × 256 bits
   * - Action masks
     - 16 Kbit
     - 16 groups × 4 actions, 2 × 256 bits
   * - Rule groups
     - 32 Kbit
     - 8,192 × 4 bits
   * - Record and result FIFOs
     - 83 Kbit
     - 64 × 1,071 bits and 64 × 219 bits

Events
------

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Bit
     - Counter
     - Pulse
   * - 0
     - ``HCL_HDR_OVF``
     - A classified packet matched more than 16 header rules
   * - 1
     - ``HCL_HO_MATCH``
     - A classified packet has a header-only action

Each pulse is given once per classified packet, in the cycle after its result is written to
the result FIFO. A packet lost in a reset after that point has been counted.

Reset and limits
----------------

Reset clears the pipeline valid bits, both FIFOs and the event outputs, so every record
inside the unit is lost. ``up_ready`` is low during reset and in the first cycle after it.
The tables are RAMs and keep their contents through a reset, except that a table write
during reset or in the cycle before it is lost.

Tables have no read-back, and a write
to the bank that packets are using takes effect at once, so software writes only the shadow
bank, as for every banked table.

Verification
------------

``make test-hcl`` builds the unit at full size with its checker and runs it against
``mw_ref_hcl.h``. The testbench contains its own table compiler from header rules to the
table images above. It loads the DR-12 set (4,096 rules with distinct /32 destinations,
distinct source prefixes and distinct port ranges, so destination fields use all 513
intervals) into bank 0 and the reference generator's dense set (many matches and overflows)
into bank 1, then sends packets built to hit a rule, random packets (including all-ones and
all-zero addresses), frames without an IP header, every parse status and tokens, with random
gaps and random ``dn_ready``. It rewrites bank 1 with a third set while bank 0 carries
traffic, measures back-to-back throughput, and resets the unit in mid-traffic with a record
offered in the first cycle after reset. Every output record is compared in full with the
scoreboard, and event pulses are counted.
