mw_rul, rule processor
======================

mw_rul turns the content events of mw_ver into rule results. Each event reads its content's
entry and rule list, then issues one rule check a cycle for the rules in the list. A check
passes when the rule's header ID is in the flow's header list and each of its contents is in
the flow's matched-content set or is the event's own content, at positions that meet the
rule's modifiers. An event of a shared content takes its checks from group lines instead of a
list. The packet's header list and set are held in flops while the packet passes, so a check
compares all 32 set entries at once, and they go back to per-slot RAMs at a good END. The END
leaves with the packet's results. An EVICT carries the slice out in the context and writes the
set's changed lines to DRAM.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``up_*``
     - in
     - record, 46
     - Records and match-lane beats from mw_ver (``MT_CONTENT``, ``MT_END_OFF``)
   * - ``dn_*``
     - out
     - record
     - Records to mw_vdt, END with the ``EN_RUL_*`` fields, EVICT with our slice
   * - ``stg_*``
     - in
     - 6, 2, 512
     - Matched-set lines of a fill, by miss handler and line, ahead of the FILL record
   * - ``stage_done_valid``, ``stage_done_handler``
     - out
     - 1, 6
     - A FILL with set lines has taken its handler's staged lines
   * - ``mem_wr_*``, ``mem_wdat_*``, ``mem_b_*``
     - out, in
     - 512
     - Set write-back through mw_mem, always tag 0
   * - ``mem_rd_*``, ``mem_rdat_*``
     - out, in
     - 512
     - Unused, tied off (mw_flw reads set lines at a miss)
   * - ``set_base``
     - in
     - 40
     - Base of the matched-set region, 256-byte aligned
   * - ``tbl_*``
     - in
     - 512
     - Writes of ``RUL_CONTENT``, ``RUL_LIST``, ``RUL_RULE``, ``RUL_MOD``, ``RUL_SHARED`` and
       ``RUL_GROUP``; others are ignored
   * - ``init_done``
     - out
     - 1
     - Low during the slice sweep after reset (``SLOTS`` cycles); ``up_ready`` stays low
   * - ``evt``
     - out
     - 8
     - Pulses, see Events

Parameters are ``SLOTS`` (8,192), ``HANDLERS`` (64), ``CONTENTS`` (16,384), ``RULES``
(32,768), ``LISTS`` (32,768, enough for two epochs of full lists), ``MOD_BLOCKS`` (4,096
rules with modifiers), ``BUCKETS`` (8,192 shared index buckets) and ``GROUPS`` (8,192 group
lines).

Tables
------

The content table, the shared index and the rule table have two banks, selected by bit 0 of
the packet's epoch stamp. The list, modifier and group pools are shared by both epochs. Entry
formats are those of the interface page.

.. list-table::
   :header-rows: 1
   :widths: 18 18 18 46

   * - Table
     - Entries
     - Width
     - Used fields
   * - ``RUL_CONTENT``
     - 2 x 16,384
     - 55
     - list index, rules in the first entry (above 16 taken as 16), shared flag, keep mode,
       header and limit
   * - ``RUL_LIST``
     - 32,768
     - 262
     - 16 rule IDs, the next entry's index, valid bit and rule count
   * - ``RUL_RULE``
     - 2 x 32,768
     - 149
     - action, header ID, content count (above 8 taken as 8), 8 content IDs, modifier valid
       and block
   * - ``RUL_MOD``
     - 8 x 4,096
     - 79
     - one RAM per content of the rule, all read at once
   * - ``RUL_SHARED``
     - 2 x 8,192
     - 160
     - four ways of content, header ID and first group line
   * - ``RUL_GROUP``
     - 8,192
     - 489
     - rule list index and count, 15 companions, 16 masks, next line
   * - slot slice
     - 8,192
     - 215
     - rule group, header count, overflow flag and 16 IDs, listed flag, set count, 4 dirty
       line bits, wrapped and high
   * - set lines
     - 4 x 8,192
     - 368
     - 8 entries of content ID (13:0) and end offset (45:14)
   * - staging lines
     - 4 x 64
     - 368
     - the same, per miss handler

A rule whose count is 0 never matches.

Pipeline
--------

Beats pass five stages. The content entry is read when a beat is taken (s0), the rule list
when it leaves s1, and s2 issues the checks. An event stays in s2 for one cycle per listed
rule (at least one), and ``up_ready`` is low meanwhile, so an event with one rule costs one
cycle and a 40-rule event costs 40. A list entry gives the index and length of the next one,
which s2 reads in the cycle of the entry's last check, so the checks run back to back. The
rule entry arrives in s3, where the header ID is compared with the 16 listed IDs and each of
the rule's 8 contents with the 32 set entries and the event. s3 registers these hit vectors,
and s4 reduces them to the check result and gathers the packet's results. Splitting the
compare from the reduction puts one compare or one OR tree in each stage, and these stages
have more than 761 ps of slack at 2.5 ns in ``make synth-mw_rul``. A skid
buffer follows s4. Stages s3 and s4 move whenever the skid buffer is empty and no modifier
check holds s4, both registers, so ``up_ready`` never depends on ``dn_ready`` in the same
cycle. When ``dn_ready`` falls, the buffer takes one more record and the pipeline stops a
cycle later.

A rule with modifiers reads its eight ``RUL_MOD`` entries in s3 (one RAM per content) and
holds s4 for its content count plus two cycles in ``mw_rul_mod``. The first cycle turns the
entries into bounds (offset plus length minus one, and so on). Then each content takes one
cycle to form, per occurrence, the absolute tests and the window of previous end offsets it
accepts, and one more to keep the occurrences that a reachable occurrence of the previous
content lies in. The two steps overlap, so content i forms its bounds while content i - 1
keeps its occurrences. The rule passes when every content keeps one. Because only
neighbouring contents are related, this forward pass tries every combination. The hit vectors
and end offsets are registered with the check, so the check sees the set as s3 saw it even
though s2 moves on before the hold starts.

Relative bounds are 32-bit serial compares. For each occurrence the bound step forms
E - L - x and E - w mod 2^32, and the link step takes bit 31 of the difference between these
and each reachable previous end offset, so a subtract and a sign bit replace each compare of
the same width. s3 also registers whether the check is past 4 GiB (wrapped, or the event's end
offset below the packet's stream offset), and then the absolute tests (offset, depth, and
content 0's distance and within) fail for every occurrence.

An event of a shared content runs ``mw_rul_shared`` in s2 after its insert. It reads the
shared index for each header ID of the flow that is not a repeat of an earlier one, one a
cycle, and puts the first group line of each hit in a 16-entry queue. A group line is read,
its 15 companions are compared with the set (the compare sits in the working copy), and the
rules of the line whose masks are covered are issued from the line's rule list, one check a
cycle. The next line of the chain, or of the queue, is read in the cycle of the last check.
The event leaves s2 when the walk, the queue and the lines are done.

The slot operation of a beat is done in its first cycle in s2, before its first check is
issued:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Beat
     - Operation on the working copy
   * - START
     - Load the slot's slice and set. The header list and rule group are taken from the
       START when the slice is not listed or ``ST_NEWFLOW`` or ``ST_EPOCH_CHG`` is set. The
       set starts empty on ``ST_TRO_DISC``, UDP, ``ST_NEWFLOW`` or ``ST_EPOCH_CHG``.
       ``ST_NEWFLOW`` clears wrapped and high. With ``ST_SCAN_LEN`` above 0, wrapped is set
       when high is set and ``ST_STREAM_OFF`` bit 31 is clear. A packet without a slot (``FLW_STAT`` not HIT,
       FILLED or NEW) uses the START's list, an empty set and clear stream bits, and commits
       nothing.
   * - event
     - Insert by the content's keep mode, header and limit (below). An append to 32 entries is
       a set overflow and is not stored.
   * - END
     - At status good, update wrapped and high from ``ST_STREAM_OFF + ST_SCAN_LEN`` when the
       packet scanned bytes, and write the working copy to the slot RAMs, with the listed flag
       set.
   * - FILL
     - Load the slice from the record and the set lines from the staging buffer (entry
       ``tag``), write them to the slot, clear the dirty bits.
   * - EVICT
     - Load the slot, put the slice into the record, start the write-back.

A beat can hold a record and an event. The record's operation comes first on a START and
last on an END, as on the link.

The insert reads the keep mode, header and limit from the content entry that s1 registered.
The header is compared with the 16 IDs of the header list in parallel with the 32 content
compares that find the content's entries, and so are 32 subtracts that give each entry's age.
Keep last then writes the end offset over the lowest matching entry and marks its line dirty,
and the count stays. Keep first does the same when that entry is 2^30 or more old. An event of a content
with a limit is past 4 GiB when wrapped is set or its end offset is below the packet's
``ST_STREAM_OFF``, which we register at the START.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Content entry
     - Insert
   * - keep none
     - nothing
   * - header valid, ID not listed
     - nothing
   * - limit valid, event past 4 GiB or end offset above the limit
     - nothing
   * - keep first
     - append when the content has no entry, overwrite its first entry when the event ends
       2^30 or more after it (bit 31 or 30 of the 32-bit difference)
   * - keep last
     - overwrite the end offset of the content's first entry, or append when it has none
   * - keep every
     - append

Checks in s3 use the working copy as it is in that cycle. Everything that changes it happens
in s2, in stream order, and an event's insert takes effect at the end of its first cycle
there, so even its first check sees it. A check therefore sees the inserts of its own and of
every earlier event, and none of a later one. The event's own content also counts as present,
because a full set does not store it.

A slot RAM read in the cycle of a write to the same slot returns the old image. We mark such a
read and take the working copy instead, which holds exactly what was written, so a START that
follows its flow's END (or a FILL) directly needs no bubble.

Packet results
--------------

The END fields cover every rule matched by a check of the packet.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Value
   * - ``EN_RUL_VALID``
     - any rule matched
   * - ``EN_RUL_ACT``
     - highest verdict (block over drop over pass, code 3 as pass) in bits 1:0, alert and
       mirror ORed over the matched rules
   * - ``EN_RUL_RULE``
     - lowest matched rule ID
   * - ``EN_RUL_ALERT_VALID``, ``EN_RUL_ALERT_RULE``
     - lowest matched rule ID with the alert bit
   * - ``EN_RUL_SET_OVF``
     - an event of the packet found the set full

Fields without a value are 0. Packets that are not scanned have no events and leave with
``EN_RUL_VALID`` = 0.

Set write-back
--------------

Entries are only appended, so the lines changed since the FILL run from the lowest dirty line
to the last occupied line. At EVICT we write them in one burst to
``set_base + 256 * flow + 64 * first`` with tag 0, so two write-backs of one flow complete in
order. The EVICT leaves mw_rul only after mw_mem has taken the write request. A later read of
those lines by mw_flw then finds the write in flight and waits for it. One write-back is
open at a time, and an EVICT that finds the engine busy waits in s2. Error responses are
counted by mw_mem, and the set in DRAM stays as written.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Pulse
   * - 0
     - a content event is taken in s2
   * - 1
     - a rule check is compared in s3
   * - 2
     - a check passes (a rule matched by two events counts twice)
   * - 3
     - an insert finds the set full
   * - 4
     - a check of a rule with modifiers (counter 80)
   * - 5
     - a list entry after the first is read (counter 81)
   * - 6
     - a shared index read (counter 82)
   * - 7
     - a group line is compared (counter 83)

Limits and open items
---------------------

The staging buffer holds the lines of a fill until the FILL record reaches mw_rul. mw_rul
pulses ``stage_done_valid`` when a FILL with set lines has taken them, and mw_flw does not
read set lines for that handler again before the pulse. A packet that takes the header list
at a good END sets ``EN_RUL_STATIC``, and mw_vdt then marks the static beat dirty, so the list
is written back at eviction. A good END that changes wrapped or high sets it too.

The modifier stage links 33 by 33 occurrences with two 32-bit serial compares each. It met
2.5 ns in ``make synth-mw_rul`` with plain 34-bit compares, but its mapping takes about an hour
of the unit's synthesis. A content whose positions pull both ways keeps every occurrence below
its limit, so 33 of them still overflow the set. Serial compares give the plain result only for
occurrences less than 2^31 bytes apart.
A group line costs two cycles before its first check, and lines are not
overlapped with each other.

Verification
------------

``make test-rul`` builds the unit at 16 slots, 8 handlers, 256 contents, 1,024 rules, 512
lists, 256 modifier blocks, 256 buckets and 256 group lines, with the bound checker
``dv/sva/mw_rul_chk.sv``. Expected END fields come from ``evaluate_packet`` of the reference
rule model (``dv/model/ref/mw_ref_rule.h``) on two random rule sets, one per bank, with
modifier rules (about 12% of the random rules), contents with 40 and 17 rules, and two shared
contents of 135 rules each. The testbench keeps each flow's context and set, replays FILL and
EVICT with staged lines, and answers writes from a DRAM model with random ready, delay and
error responses. It predicts each write-back (the lines from the first one written since the
FILL to the last occupied one) and compares the written entries with its own sets. Event
pulses are compared with counts from a plain loop over the same events that uses the model's
``contents_present`` and ``select_shared``, and the group lines the testbench wrote.

The run has directed cases (a rule completed across two packets with a bad END between, an
overflow, positional repeats, the four modifier rules of the specification's example, each
checked against the table there, and the shared contents), random traffic at three levels of
backpressure, and a reset in mid-traffic followed by traffic from the first cycle after it.
A last phase rewrites bank 0 with the rule tables of the table compiler
(``dv/top/compile``) for the same rules, sharing contents named by 17 or more rules, and runs
random traffic again, so the compiler's list, modifier, index and group formats are checked
against the model too. The reference model keeps every occurrence of a content of a rule with
modifiers and the first of any other, so these phases write keep mode every or first with no
header or limit, which give exactly that. One more random phase then writes the compiled keep
fields as they are (105 contents keep none, 73 first, 6 last and 72 every, 13 with a header).
The model checks each event on the set that the specification keeps before it, and the
testbench compares the kept sets at write-back.

Two more phases cover long flows. In the first, the compiler writes bank 0 from a small rule
set whose contents take every keep mode, and the testbench checks each compiled content entry
against keep fields worked out by hand from the Set capacity rules. One flow then carries 1,000
occurrences of "abcd" (keep last), 40 contents named only by single-content rules (keep none),
a content past its limit and two whose header rule is not listed, and ends with "wxyz" 10 bytes
after the last "abcd", which the rule "abcd", then "wxyz" within 20 needs. END fields come from
the model, started at each packet from the set the specification keeps, and the testbench
predicts that set and its write-back with the specification's insert rule. In the second, three
flows meet the wrap: one with high set crosses it inside a packet, a fresh one sees the same
bytes at the stream start, and one with high set starts its next packet in the low half. The
model has no serial compares, so these packets carry the matches that the Stream offsets past
4 GiB rules give, worked by hand, and the stream bits of the EVICT records are checked.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement (``make test-rul``)
     - Result
   * - Checks a cycle, 16-rule events
     - 0.998
   * - Checks a cycle, 40-rule events (three chained list entries)
     - 0.999
   * - Cycles a packet, one event each
     - 2.02
   * - Shared content, 135 rules on one header rule, three companions present
     - 6 rule checks, 10 group lines, 1 index read
   * - Shared content, 135 rules on 32 header rules, flow listing 16 of them
     - 0 rule checks, 16 group lines, 16 index reads
   * - Long flow, 1,000 "abcd" and 40 single-content matches
     - 3 set entries kept, 0 overflows
