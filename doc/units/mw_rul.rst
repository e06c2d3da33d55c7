mw_rul, rule processor
======================

mw_rul turns the content events of mw_ver into rule results. Each event reads its content's
entry and rule list, then issues one rule check a cycle for the rules in the list. A check
passes when the rule's header ID is in the flow's header list and each of its contents is in
the flow's matched-content set or is the event's own content. The packet's header list and set
are held in flops while the packet passes, so a check compares all 32 set entries at once, and
they go back to per-slot RAMs at a good END. The END leaves with the packet's results. An
EVICT carries the slice out in the context and writes the set's changed lines to DRAM.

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
     - Writes of ``RUL_CONTENT``, ``RUL_LIST`` and ``RUL_RULE``; others are ignored
   * - ``init_done``
     - out
     - 1
     - Low during the slice sweep after reset (``SLOTS`` cycles); ``up_ready`` stays low
   * - ``evt``
     - out
     - 4
     - Pulses: content event, rule check, rule match, set overflow

Parameters are ``SLOTS`` (8,192), ``HANDLERS`` (64), ``CONTENTS`` (16,384), ``RULES``
(32,768) and ``LISTS`` (32,768, enough for two epochs of full lists).

Tables
------

The content and rule tables have two banks, selected by bit 0 of the packet's epoch stamp.
The list pool is shared by both epochs. Entry formats are those of the interface page.

.. list-table::
   :header-rows: 1
   :widths: 18 18 18 46

   * - Table
     - Entries
     - Width
     - Used fields
   * - ``RUL_CONTENT``
     - 2 x 16,384
     - 23
     - list index, list length (above 16 taken as 16), positional flag
   * - ``RUL_LIST``
     - 32,768
     - 240
     - 16 rule IDs, the first ``length`` of them are checked
   * - ``RUL_RULE``
     - 2 x 32,768
     - 149
     - action, header ID, content count (above 8 taken as 8), 8 content IDs
   * - slot slice
     - 8,192
     - 213
     - rule group, header count, overflow flag and 16 IDs, listed flag, set count, 4 dirty
       line bits
   * - set lines
     - 4 x 8,192
     - 368
     - 8 entries of content ID (13:0) and end offset (45:14)
   * - staging lines
     - 4 x 64
     - 368
     - the same, per miss handler

A rule whose count is 0 never matches. The modifier fields of ``RUL_RULE`` and the shared
flag of ``RUL_CONTENT`` are stored but not used yet.

Pipeline
--------

Beats pass five stages. The content entry is read when a beat is taken (s0), the rule list
when it leaves s1, and s2 issues the checks. An event stays in s2 for one cycle per listed
rule (at least one), and ``up_ready`` is low meanwhile, so an event with one rule costs one
cycle and a 16-rule event costs 16. The rule entry arrives in s3, where the header and
content compares are made, and s4 gathers the packet's results. A skid buffer follows s4.
Stages s3 and s4 move whenever the skid buffer is empty, which is a register, so ``up_ready``
never depends on ``dn_ready`` in the same cycle. When ``dn_ready`` falls, the buffer takes one
more record and the pipeline stops a cycle later.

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
       set starts empty on ``ST_TRO_DISC``, UDP, ``ST_NEWFLOW`` or ``ST_EPOCH_CHG``. A packet
       without a slot (``FLW_STAT`` not HIT, FILLED or NEW) uses the START's list and an
       empty set and commits nothing.
   * - event
     - Append (content, end offset) unless the content is present and not positional. With
       32 entries the event is a set overflow and is not stored.
   * - END
     - At status good, write the working copy to the slot RAMs, with the listed flag set.
   * - FILL
     - Load the slice from the record and the set lines from the staging buffer (entry
       ``tag``), write them to the slot, clear the dirty bits.
   * - EVICT
     - Load the slot, put the slice into the record, start the write-back.

A beat can hold a record and an event. The record's operation comes first on a START and
last on an END, as on the link.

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

Limits and open items
---------------------

The staging buffer holds the lines of a fill until the FILL record reaches mw_rul. mw_rul
pulses ``stage_done_valid`` when a FILL with set lines has taken them, and mw_flw does not
read set lines for that handler again before the pulse. A packet that takes the header list
at a good END sets ``EN_RUL_STATIC``, and mw_vdt then marks the static beat dirty, so the list
is written back at eviction.

Positional modifiers are checked in s4 from the per-content hit vectors that s3 registers.
A rule with modifiers reads its eight ``RUL_MOD`` entries in s3. In s4 the unit works out each
content's bounds and then takes one content a cycle, keeping the vector of occurrences of
content i that some choice for contents 0 to i - 1 can reach. A relative content compares
every reachable occurrence of the previous content with each of its own (33 by 33, the event
counting as entry 32). The pipeline holds for the content count plus one cycles meanwhile.

Shared contents follow the group format of the interface page. The event walks the flow's
header list in s2, one shared index read a cycle, and each hit queues a group line whose
dictionary is compared with the set and whose selected rules are issued as checks.

Verification
------------

``make test-rul`` builds the unit at 16 slots, 8 handlers, 256 contents, 1,024 rules and 512
lists, with the bound checker ``dv/sva/mw_rul_chk.sv``. Expected END fields come from
``evaluate_packet`` of the reference rule model (``dv/model/ref/mw_ref_rule.h``) on two random
rule sets, one per bank. The testbench keeps each flow's context and set, replays FILL and
EVICT with staged lines, and answers writes from a DRAM model with random ready, delay and
error responses. It predicts each write-back (the lines from the first one written since the
FILL to the last occupied one) and compares the written entries with its own sets. Event
pulses are compared with counts from a plain loop over the same events.

The run has directed cases (a rule completed across two packets with a bad END between, an
overflow, positional repeats), random traffic at three levels of backpressure, and a reset in
mid-traffic followed by traffic from the first cycle after it. It also measures the check rate
(0.998 checks a cycle with 16-rule events) and the packet rate (2.02 cycles a packet with one
event each).
