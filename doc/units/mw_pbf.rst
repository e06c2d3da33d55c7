mw_pbf, packet buffer
=====================

mw_pbf holds every frame from its first beat until its verdict. The 1 MiB buffer is built
from 4,096 cells of 256 bytes in four single-port banks, and cell ``c`` is row ``c / 4`` of
bank ``c mod 4``. A frame takes cells from a free list, one per 256 bytes, and its cells are
linked, so a reader follows the frame from its first cell (the handle) to its last. There
is one write stream from mw_prs at up to 64 bytes a cycle and four read clients: the
scanner (mw_anc), egress (mw_vdt), hold move (mw_tro) and mirror (mw_hif). Frames are
returned whole, by handle and cell count, on two release ports.

The unit has three blocks: the writer (``mw_pbf_wr``), the free list with its release walk
and link RAM (``mw_pbf_free``), and the banks with their arbiters (``mw_pbf_rd``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rsv_valid``, ``rsv_ready``
     - in, out
     - 1, 1
     - Reservation of the cells of one frame, before its first beat
   * - ``rsv_cells``, ``rsv_reinj``
     - in
     - 6, 1
     - Cells to reserve (1 to 36) and the re-injected flag
   * - ``rsv_handle``
     - out
     - 12
     - Handle (first cell) of the frame, valid with ``rsv_ready``
   * - ``wr_valid``, ``wr_ready``, ``wr_data``
     - in, out, in
     - 1, 1, 512
     - Frame beats, byte 0 in bits 7:0
   * - ``wr_last``, ``wr_bytes``
     - in
     - 1, 7
     - Last beat of the frame, valid bytes of the beat (64 on every beat but the last)
   * - ``cur_handle``, ``cur_bytes``, ``cur_active``
     - out
     - 12, 14, 1
     - Progress of the newest frame, for cut-through reads
   * - ``scan_req_*``, ``egr_req_*``, ``hold_req_*``, ``mirr_req_*``
     - in, out
     - 1, 1, 12
     - Read request: valid, ready, cell
   * - ``*_rsp_valid``, ``*_rsp_data``, ``*_rsp_next``
     - out
     - 1, 2048, 12
     - Read response: the whole cell and the frame's next cell
   * - ``egr_free_*``, ``hold_free_*``
     - in, out
     - 1, 1, 12, 6
     - Release of a frame: valid, ready, handle, cells
   * - ``mac_room``
     - out
     - 1
     - Registered. At least 72 cells (a whole frame above the 36 kept for re-injected frames)
       are available, so mw_prs may admit a MAC frame
   * - ``init_done``
     - out
     - 1
     - The free list is built. Every ready is low until then
   * - ``evt``
     - out
     - 2
     - Event pulses, see below

``CELLS`` (default 4,096, a power of two, at least 64) sets the size. Below 4,096 the upper
handle bits are zero.

Reservations
------------

A frame reserves its cells before its first beat, so a frame that has started can always
finish arriving. The reservation takes the head of the free list as the frame's handle at
once and sets the other cells aside in a count. We keep one number for this, the available
count, which is the free cells minus the cells reserved and not yet taken. A reservation of
``n`` cells is granted when

   ``available >= n + 36`` for a MAC frame, and ``available >= n`` for a re-injected frame,

so the last 36 cells are only ever given to re-injected frames. For example, with 40 cells
available a MAC frame of 5 cells waits, and a re-injected frame of 5 cells is granted and
leaves 35.

``rsv_ready`` also needs that no reservation is waiting for its first beat, so mw_prs can
reserve one frame ahead of the beats it is writing and no further. A reservation is also
held back while the writer waits for the fourth beat of a cell, because the free list gives
one cell a cycle and the writer may take one with that beat. ``rsv_ready`` depends on
``rsv_cells`` and ``rsv_reinj`` in the same cycle.

Write stream
------------

Beats are gathered in two cell buffers. When a cell is full (its fourth beat) or the frame
ends, the buffer is written to its bank as a whole, together with the index of the next
cell. Because of that, a frame that goes on takes its next cell from the free list at the
fourth beat of each cell. At the same time the link RAM (4,096 x 12 bits) gets the link for
the release walk. The unused bytes of a frame's last cell are left as they were.

A cell write always wins its bank, so a buffered cell is written in the cycle after it is
complete. With that, the second buffer is never needed to hold a cell back. We keep it
so that the write stream never depends on the bank timing. ``wr_ready`` is low before a
frame's first beat until its reservation is in, and it depends on ``wr_last`` in the same
cycle, because only a beat that completes a cell without ending the frame needs a free cell.

The stream sustains 64 bytes a cycle within a frame. A frame of one or two beats takes 2
cycles, because its reservation and its first beat are in different cycles. The unit test
writes 3,000 frames of 64 to 73 bytes with all four readers busy and measures 2.00 cycles a
frame, against the 2.69 cycles of 64-byte frames at line rate.

When a frame reserves more cells than it uses, the rest return to the available count at
its last beat. A frame can also need more cells than it reserved, because mw_prs reserves
from the IP length and bytes can follow the datagram. Such a frame takes each further cell
from the available count, the 36 cells kept for re-injected frames included, because a frame
that has started must finish. It waits while the count is zero, and the cells reserved by
other frames are never touched.

Cut-through progress
--------------------

``cur_handle`` is the handle of the newest frame whose first beat has been taken. At the
first beat, ``cur_bytes`` goes to 0 and ``cur_active`` goes high. Each cell write adds the
cell's bytes (256, or the bytes of the last cell), and the write of the last cell drops
``cur_active``. After that, ``cur_bytes`` holds the frame length until the next frame
starts. A reader of frame ``H`` may read cell ``i`` when ``cur_active`` is high, ``cur_handle``
is ``H`` and ``cur_bytes`` covers the cell, or when ``cur_active`` is low or ``cur_handle``
differs from ``H``. In those last cases the whole frame is in the banks. This holds because
a frame's last cell is written at the latest in the cycle in which the next frame's first
beat is taken, so no cell of an older frame is written after the switch.

Reads
-----

A request names one cell. It is accepted in the cycle it wins its bank, and the response
comes exactly two cycles after acceptance (request accepted in cycle ``t``, bank read in
``t + 1``, response registered and valid in ``t + 2``), with ``*_rsp_data`` and
``*_rsp_next``. Responses never wait, so a client must be able to take every response it
asks for. ``*_rsp_next`` of a frame's last cell is meaningless.

Each bank has a round-robin arbiter between the four clients, and a cell write takes the
bank ahead of any read. The writer finishes at most three cells in consecutive cycles (the
fourth beat of a cell, then the last beat, then a one-beat frame reserved earlier), and the
next frame must be reserved after that. So a read waits at most three cycles for writes and
at most three other clients, and no client starves. The unit test reads one bank from all
four clients every cycle for 3,000 cycles and sees a longest wait of 5 cycles.

Mirror client
-------------

The mirror client is the fourth read client and serves ``mw_hif_mirror``. Its requests follow
the same rules as the others: one cell per request, the response two cycles after acceptance,
and no way to hold a response back, so mw_hif asks for a cell only while it has room for two.
It reads a frame only between the frame's verdict and its release. mw_vdt parks the release of
a mirrored frame until mw_hif has read the last cell it needs, so a cell is never reused under
a copy. The client reads each mirrored frame a second time after egress or instead of it (for
a dropped frame), which raises the reads at 64-byte frames from 0.75 to at most 1.5 a cycle,
against the four banks' one access each a cycle. The client has no event of its own, and the
cells a copy holds are counted in the buffer like any other frame's.

Release and the free list
-------------------------

After reset the free list (a 4,096-entry FIFO of cell indices in a 1R1W RAM) is filled with
cells 0 to 4,095, one a cycle, and ``init_done`` rises after the last. No port accepts a
transfer before that (about 4,100 cycles at full size).

A release names the frame's handle and its cell count. The two release ports share one
walk, with round-robin between them. The walk pushes one cell a cycle into the free list
and reads that cell's link from the link RAM to find the next one. A new release is taken
in the cycle the previous walk pushes its last cell, so releases follow each other with no
gap. The available count rises by one for every cell pushed.

Reset
-----

A reset clears the free list, every count, reservation and frame in progress, and the
read pipeline. Responses to requests accepted before the reset are not delivered. The cell
and link RAMs keep their contents, which are meaningless after the new init sweep. All
clients of mw_pbf share its reset.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Counter
     - Pulse
   * - 0
     - ``EVT_PBF_RSV_WAIT``
     - Every cycle after init in which a reservation is offered and not granted
   * - 1
     - ``EVT_PBF_REINJ``
     - Every granted reservation of a re-injected frame

Checks and tests
----------------

The bound checker ``mw_pbf_chk`` keeps its own count of reserved cells and cells in use and
a bit per cell. It checks that no cell is taken twice or released while free, that free
plus in-use cells equal ``CELLS``, that the available count equals free minus reserved, that
a frame beyond its reservation takes cells only from the available count, that a
reservation leaves the 36 cells, the
two-cycle read latency, the wait bounds above, and that every ready is low before
``init_done``.

``make test-pbf`` runs the unit test at 4,096 and at 64 cells, from a random initial state.
It writes random frames (1 byte to 36 cells, some reserving more cells than they use and
some fewer) with
random gaps, reads them through all four clients (the scanner cut-through from ``cur_*``),
releases them on both ports at random rates, resets in mid-traffic three times with every
port driven in the first cycle after reset, runs the line-rate burst and the one-bank
read, drains, and then fills the buffer with one-cell frames: exactly ``CELLS - 36`` MAC
frames and then 36 re-injected frames must fit. Expected data, links and cell ownership
come from the testbench's own record of each frame.

Not built
---------

The write stream does not take a new frame's first beat in the cycle of its reservation,
which limits frames of one or two beats to one every 2 cycles. Timing has not been checked
by synthesis.
