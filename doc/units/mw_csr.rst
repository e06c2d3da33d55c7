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
     - Epoch stamped on new frames, 0 (the swap is not built)
   * - ``stamp``, ``done_valid``, ``done_epoch``
     - in
     - 1, 1, 8
     - Epoch accounting for the swap, not used yet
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
     - Ring registers for mw_hif and its status back
   * - ``init_done``
     - in
     - 1
     - ``STATUS.INIT_DONE``
   * - ``evt``
     - in
     - 64
     - Event bits, counter n counts bit n

``COUNTERS`` (default 55) sets the number of counters that are built. Counters from
``COUNTERS`` to 63 are reserved and read 0.

Access timing
-------------

The write address and the write data are taken independently, in either order or in the
same cycle, and each is held in a register until both are present. The write is applied in
the next cycle and the B response is offered in the cycle after that. A new address or data
beat is taken only after the B response has been accepted, so one write is in flight at a
time. A read takes two cycles from AR to R, and the next AR is taken after the R response.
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

Each counter is a 64-bit register that adds its event bit every cycle, so every unit may
raise an event every cycle and none is lost. The event bits are registered once on entry,
so a count appears two cycles after its event. A read of a counter's low word (offset
``0x1000 + 8n``) returns bits 31:0 and keeps bits 63:32 of the same value, together with n.
A later read of offset ``0x1004 + 8n`` returns the kept high word if n matches, and the live
high word otherwise. The kept word is replaced only by the next low-word read, so other
register reads may come between the two halves.

``CONTROL.COUNTER_CLEAR`` zeroes every counter two cycles after the write is applied. Events
registered in the cycle of the clear are lost with the old values, and later events count
from 0. The kept high word is not cleared, so a pair read across a clear stays consistent.

Time base
---------

``time_now`` counts cycles from 0 in the first cycle after reset. ``tick`` steps by one
every ``TICK_DIV`` cycles (reset value 40,000, which is 100 us). A ``TICK_DIV`` of 0 holds
``tick``. When ``TICK_DIV`` is written below the cycles already counted in the current
period, the period ends in the next cycle.

Not built
---------

The epoch swap is not built. ``epoch`` is always 0, ``STATUS.SWAP_PENDING`` reads 0,
``STATUS.ACTIVE_BANK`` reads 0 (bit 0 of the epoch), a write to ``CONTROL.SWAP`` has no
effect, and the ``stamp`` and ``done_*`` inputs are not used.

Test
----

``make test-csr`` drives the slave with random valid timing and a random order of address
and data, with random ``bready`` and ``rready``. The expected value of every register comes
from the register map written into the testbench: implemented bits, reset values, access kind
and byte strobes. It checks every register after reset (with a write and two reads offered
in the first cycle), each register written and read back with full and partial strobes, the
register outputs after every write, every table-write pulse field by field against the
registers at the command, the ``FLOW_START`` and ``IRQ_STATUS`` pulses, that ``CONTROL.SWAP``
changes nothing, the tick period at several ``TICK_DIV`` values and at the reset value, and
``time_now``. Events are driven at random on all 64 bits, and counters are preloaded through
the hierarchy close to the 2^32 carry, so a torn low and high pair would be off by 2^32. Each
read must lie between the count of driven events two cycles before the AR and the count at
the R response. Counter clears run with events on, and a final quiet read of every counter is
exact. Resets come in mid-traffic, followed by accesses in the first cycle. The checker
``mw_csr_chk`` holds the AXI4-Lite response rules, one access in flight per direction, the
pulse lengths and the time base steps.
