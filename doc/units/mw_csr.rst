mw_csr, control
===============

mw_csr is the AXI4-Lite slave of the block. It holds the configuration registers, drives the
table write bus that loads every unit's tables, keeps the 64-bit event counters and makes the
time base (``tick`` and ``time_now``). The register map itself is given in the interface
document and in ``rtl/include/mw_csr_map.vh``. This page describes how the unit implements it.

The unit has two blocks: the slave with the registers and the time base (``mw_csr``), and
the counter bank (``mw_csr_count``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_*``
     - in, out
     - 16, 32
     - AXI4-Lite slave, responses always OKAY
   * - ``tbl_valid``, ``tbl_id``, ``tbl_bank``, ``tbl_addr``, ``tbl_data``
     - out
     - 1, 6, 1, 24, 512
     - Table write bus, one-cycle pulse per ``TBL_COMMAND``
   * - ``epoch``
     - out
     - 8
     - Epoch stamped on new frames
   * - ``stamp``
     - in
     - 1
     - mw_prs took a first beat in the previous cycle, stamped with that cycle's ``epoch``
   * - ``done_valid``, ``done_epoch``
     - in
     - 1, 8
     - mw_vdt freed a frame with this stamp
   * - ``held_done_valid``, ``held_done_epoch``
     - in
     - 1, 8
     - The END of a held frame with this stamp passed mw_vdt, and the frame is not kept
       (mw_vdt's ``held_left_valid``)
   * - ``sent_valid``, ``sent_epoch``
     - in
     - 1, 8
     - mw_prs took the first beat of a frame that mw_tro re-injects under this kept stamp and
       that left the count at its hold
   * - ``lost_valid``, ``lost_epoch``
     - in
     - 1, 8
     - mw_tro dropped a kept frame with this stamp, lost at re-injection
   * - ``swap_irq_next``
     - out
     - 1
     - ``IRQ_STATUS`` bit 2 and ``IRQ_ENABLE`` bit 2 as they will be after the coming edge, for
       mw_hif's ``irq`` flop
   * - ``csr_evt``
     - out
     - 2
     - Event pulses of swaps taken and refused (counters 88 and 89)
   * - ``parse_action`` to ``buckets_log2``
     - out
     - 
     - Register fields, straight from their flops
   * - ``tick``
     - out
     - 16
     - Tick count, one step every ``TICK_DIV`` cycles
   * - ``time_now``
     - out
     - 64
     - Cycles since reset
   * - ``flow_start``
     - out
     - 1
     - One-cycle pulse when 1 is written to ``FLOW_START``
   * - ``alert_*``, ``mirror_*``, ``irq_*``
     - out, in
     -
     - Ring registers for mw_hif and its status back. ``irq_enable_next`` gives ``IRQ_ENABLE``
       bits 1:0 as they will be after the coming edge
   * - ``init_done``
     - in
     - 1
     - ``STATUS.INIT_DONE``
   * - ``evt``
     - in
     - 128
     - Event bits, counter n counts bit n

``COUNTERS`` (default 104) sets the number of counters that are built. Counter slots from
``COUNTERS`` to 127 are reserved and read 0.

Access timing
-------------

The write address and the write data are taken independently, in either order or in the
same cycle, and each is held in a register until both are present. The write is applied in
the next cycle and the B response is offered in the cycle after that. A new address or data
beat is taken only after the B response has been accepted, so one write is in flight at a
time. A read takes three cycles from AR to R, and the next AR is taken after the R response.
``awready``, ``wready`` and ``arready`` are low in reset and in the first cycle after it, so
an access offered in the first cycle after reset is taken one cycle later.

Writes with partial strobes update only the strobed bytes. Bits outside a register's fields
are not stored and read 0. The command bits (``CONTROL``, ``FLOW_START``, ``TBL_COMMAND``,
``IRQ_STATUS``) act only when byte 0 is strobed. A write to a read-only register, a counter or
an unlisted offset has no effect, and an unlisted offset reads 0. Address bits 1:0 are
ignored.

A read and a write in flight together are not ordered: the read returns the value either
before or after the write. A read returns a register as it was in the cycle after the AR was
taken.

Table writes
------------

A write of 1 to ``TBL_COMMAND`` pulses ``tbl_valid`` for one cycle, in the same cycle as the
B response is first offered. ``tbl_id`` and ``tbl_bank`` come from ``TBL_SELECT``,
``tbl_addr`` from ``TBL_ADDR`` and ``tbl_data`` from ``TBL_DATA0`` to ``TBL_DATA15``
(``TBL_DATAi`` in bits 32i+31 to 32i). These outputs follow the registers at all times and
change only when software writes them, so a unit may also sample them during the pulse
alone. Two commands are at least three cycles apart, because each waits for the previous
B response.

Event counters
--------------

Each counter adds its event bit every cycle, so every unit may raise an event every cycle
and none is lost. The event bits are registered once on entry, so a count appears in the low
word two cycles after its event. To keep the increment at 32 bits, a counter is split into a
low word, a carry flop and a high word. The low word adds the event, the carry flop records
that the low word wrapped, and the high word adds the carry one cycle later. The counter's
value in every cycle is therefore {high + carry, low}.

The read port selects the low word, the high word and the carry of counter n (address bits
9:3) in the cycle after the AR is taken and registers them, and the next cycle adds the carry
to the high word. This is why a read takes three cycles. The read returns the requested word
and keeps the other word of the same sample, with n and which word it is. The next read of
that other word of counter n returns the kept word and ends the pair, so software may read
the two halves in either order. Any other counter read starts a new pair, and reads of other
registers leave the pair open.

``CONTROL.COUNTER_CLEAR`` zeroes every counter two cycles after the write is applied. Events
registered in the cycle of the clear are lost with the old values, and later events count
from 0. The kept word is not cleared, so a pair read across a clear stays consistent.

Time base
---------

``time_now`` counts cycles from 0 in the first cycle after reset. ``tick`` steps by one
every ``TICK_DIV`` cycles (reset value 40,000, which is 100 us). A ``TICK_DIV`` of 0 holds
``tick``. When ``TICK_DIV`` is written below the cycles already counted in the current
period, the period ends in the next cycle.

Epoch swap
----------

A ``CONTROL.SWAP`` write is decided in the cycle the write is applied, together with the other
register writes. If no swap is pending, ``epoch`` increments at that edge and
``SWAP_PENDING`` is set, so the B response already sees the new epoch. Otherwise the write
is refused and pulses ``csr_evt[1]``.

Two 17-bit counts hold the frames in flight of the two live epochs, indexed by bit 0 of the
stamp. ``stamp`` adds one to the count of the epoch of the previous cycle, because mw_prs
raises it one cycle after it sampled ``epoch``. ``sent_valid`` adds one to the count of its
epoch, and ``done_valid``, ``held_done_valid`` and ``lost_valid`` each subtract one. All five
may come in one cycle. The step of each count, -3 to +2, is summed in 3 bits first, so the count
takes a single add.

A kept frame (a split pass, a tail hold or a copy split or held again) raises ``stamp`` once,
at its first pass, and leaves at the ``done`` of its last pass or at ``lost_valid``, so the old
epoch cannot drain while such a frame waits in the held region. mw_tro re-injects the other
held frames of its drain job under the same stamp. Each of them left the count at its own hold
and is counted in again by ``sent_valid``, before the kept frame behind it can leave.

The swap has drained when the old epoch's count is zero in a cycle in which the epoch of the
previous cycle already equals the new one, so a stamp of the old epoch can no longer be on its
way. ``SWAP_PENDING`` then clears and ``IRQ_STATUS`` bit 2 is set in the same edge. With no
frame in flight, that edge ends the second cycle after the one in which the write is applied.
A write of 1 to bit 2 of ``IRQ_STATUS`` clears it at the write, and a drain in the same cycle
wins.

17 bits are enough. At most 4,096 frames in flight hold buffer cells and at most 65,536 wait
in mw_tro's held slots, and only a few more can be on their way between the two.

Test
----

``make test-csr`` drives the slave with random valid timing and a random order of address
and data, with random ``bready`` and ``rready``. The expected value of every register comes
from the register map written into the testbench: implemented bits, reset values, access kind
and byte strobes. It checks every register after reset (with a write and two reads offered
in the first cycle), each register written and read back with full and partial strobes, the
register outputs after every write, ``irq_enable_next`` in every cycle against the cycle in
which a write of ``IRQ_ENABLE`` completes, every table-write pulse field by field against the
registers at the command, the ``FLOW_START`` and ``IRQ_STATUS`` pulses, that ``CONTROL.SWAP``
changes nothing, the tick period at several ``TICK_DIV`` values and at the reset value, and
``time_now``. The swap part acts as mw_prs and mw_vdt: it stamps frames at random rates with
the epoch seen in the previous cycle and finishes them after random delays through both done
ports, with ``sent_valid`` and ``lost_valid`` held at 0. It checks that a swap taken changes ``EPOCH`` and
``ACTIVE_BANK`` by the write response, that ``STATUS.SWAP_PENDING`` reads set until the drain, that the drain interrupt (as the pin
flop shows it, one edge after ``swap_irq_next``) never rises while a frame of the old epoch is in flight and rises within six cycles after the last one
leaves, that one to three swaps written while a frame of the old epoch is held for 400 cycles
are refused, that the swap and refusal events match the model's counts, and that a reset in
mid-swap followed by a swap in the first cycle starts again from epoch 0. Events are driven at
random on all 128 bits, and counters are preloaded through
the hierarchy close to the 2^32 carry, so a torn pair or a carry lost across the split would
be off by 2^32. Pairs are read low word first or high word first at random, sometimes with
another read between them. Each pair must lie between the count of driven events two cycles
before the first AR and the count at its R response. Counter clears run with events on, and a final quiet read of every counter is
exact. Resets come in mid-traffic, followed by accesses in the first cycle. The checker
``mw_csr_chk`` holds the AXI4-Lite response rules, one access in flight per direction, the
pulse lengths, the time base steps, and for the swap that the epoch moves by one only when a
swap is taken, that the pending bit falls only with the old count at zero, and that no
in-flight count wraps.
