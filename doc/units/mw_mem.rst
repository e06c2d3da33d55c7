mw_mem, DRAM port
=================

mw_mem shares the 512-bit AXI4 DRAM master between its three clients, mw_flw, mw_tro and
mw_rul. Each client has a read port, a write port with its data beats, and a write-response
port. The AXI ID of every request is ``{client, tag}`` (client 0 flw, 1 tro, 2 rul, tag 6 bits),
and read data and B responses are routed back by the client bits of the ID. Responses of
different IDs may come in any order, and those of one ID come in request order. mw_mem holds
two rules on top of AXI: a read never passes a write to the same 64-byte line that it has
accepted and that has no B response yet, and a read is issued only when its client has
room for all of its data, so ``RREADY`` is always high.

Ports
-----

Each client ``x`` (``flw``, ``tro``, ``rul``) has the ports below. The AXI side is the usual
AXI4 master (``m_axi_*``, 40-bit address, 512-bit data, 8-bit ID).

.. list-table::
   :header-rows: 1
   :widths: 32 8 12 48

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``x_rd_valid``, ``x_rd_ready``
     - in, out
     - 1, 1
     - Read request
   * - ``x_rd_addr``, ``x_rd_len``, ``x_rd_tag``
     - in
     - 40, 8, 6
     - Byte address (64-byte aligned), beats minus one, tag
   * - ``x_rdat_valid``, ``x_rdat_data``, ``x_rdat_tag``
     - out
     - 1, 512, 6
     - Read data beat, no backpressure
   * - ``x_rdat_last``, ``x_rdat_err``
     - out
     - 1, 1
     - Last beat of the burst, error response (SLVERR or DECERR) on this beat
   * - ``x_rdat_free``
     - in
     - 1
     - One pulse per beat the client has taken out of its receive buffer
   * - ``x_wr_valid``, ``x_wr_ready``
     - in, out
     - 1, 1
     - Write request
   * - ``x_wr_addr``, ``x_wr_len``, ``x_wr_tag``
     - in
     - 40, 8, 6
     - As for reads
   * - ``x_wdat_valid``, ``x_wdat_ready``, ``x_wdat_data``, ``x_wdat_last``
     - in, out, in, in
     - 1, 1, 512, 1
     - Write data, in the order of the client's write requests
   * - ``x_b_valid``, ``x_b_tag``, ``x_b_err``
     - out
     - 1, 6, 1
     - Write response, no backpressure
   * - ``evt``
     - out
     - 4
     - Event pulses, see below

Parameters: ``WRITES_MAX`` (64) entries of the outstanding-write table, and the receive
buffer sizes ``FLW_RBUF_BEATS`` (256), ``TRO_RBUF_BEATS`` (288) and ``RUL_RBUF_BEATS`` (32).
mw_flw takes every beat as it arrives, so its credit is sized to what its 64 miss handlers can
have outstanding (four beats each) and never holds a read. At 64 beats it allowed about 32
handlers a read in flight at a time and held ``test-top-missrate`` at 40.1 Mpps.
Every burst is INCR with 64-byte beats (``AxSIZE`` = 6), and ``WSTRB`` is all ones. A burst
must not cross a 4 KiB boundary, which is the client's job.

Reads
-----

Each client's reads wait in a two-entry queue in arrival order. The head leaves the queue
for the AR register when both of these hold:

* the client's credit covers the whole burst. The credit starts at the client's
  ``RBUF_BEATS``, loses ``len + 1`` when a read leaves the queue and gains one for every
  ``rdat_free`` pulse. A client must therefore pulse ``rdat_free`` once for every beat it
  receives, errors included.
* no entry of the outstanding-write table overlaps the read's lines (``addr / 64`` to
  ``addr / 64 + len``).

The queue is in order, so a read that waits for a write also holds every later read of the
same client, even one to another line. The three queue heads share the AR register
round-robin, one read a cycle. Read data is registered once and goes to the client named
by the ID, one cycle after the R beat.

Writes
------

A write request is accepted straight into the outstanding-write table, one a cycle,
round-robin between the clients, while the table has a free entry and the AW and W-order
queues (4 entries each) have room. From that cycle until its B response, the write is in
flight, and reads that overlap it wait. The entry keeps the ID and the line range. Writes
of one ID get their B responses in order, so each entry also keeps its rank among the
entries of its ID, and a B response frees the entry of rank 0 and moves the others of that
ID up.

W beats are taken from the client whose write was accepted first among those whose data is
not yet sent, and mw_mem makes ``WLAST`` from the request length (the checker compares it
with ``x_wdat_last``). W beats may reach the AXI port before their AW. A client must send
the data of an accepted write without waiting for anything else from mw_mem, because the
data of other clients' writes waits behind it.

Order between reads and writes
------------------------------

A read is checked against the table in the cycle it leaves its queue. It therefore sees
every write accepted at least one cycle before that, which includes every write accepted
before the read itself was accepted. For example, a client that writes line 0x100 and then
reads it gets the new data, and so does another client that reads line 0x100 after the
write was accepted. A write accepted in the same cycle as a read, or after it, may or may
not be seen, whichever way the order of issue falls. Two overlapping writes in flight at
once land in an order set by the DRAM controller, and clients must not rely on it.

Errors
------

An error response is passed on with its beat (``x_rdat_err``) or its B response
(``x_b_err``). EXOKAY counts as OKAY. mw_mem does not retry and does not drop data, so the
client sees every beat of a failed burst.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Counter
     - Pulse
   * - 0
     - ``EVT_MEM_READ``
     - Every read leaving its queue for the AR register
   * - 1
     - ``EVT_MEM_WRITE``
     - Every write request accepted
   * - 2
     - ``EVT_MEM_READ_ERR``
     - Every read burst with an error on any beat, at its last beat
   * - 3
     - ``EVT_MEM_WRITE_ERR``
     - Every B response with an error

Reset
-----

A reset clears the queues, credits, the table and the W order. The DRAM controller must be
reset with mw_mem, because a response to a request from before the reset would reach a
client that no longer expects it. Every client port and ``RREADY`` and ``BREADY`` are low
in reset and in the first cycle after it.

Checks and tests
----------------

The bound checker ``mw_mem_chk`` keeps its own table of writes from acceptance to B and
checks that no read leaves its queue overlapping one of them, that R beats arrive only for
IDs with reads outstanding, that every B matches a write, that the credit never goes below
zero or above the buffer, that AR, AW and W are held until taken, and that ``WLAST``
agrees with the client's last flag.

``make test-mem`` runs the unit test at full size and with small tables (4 writes, receive
buffers of 8, 20 and 16 beats), from a random initial state. Three clients send random
reads and writes to 96 lines, so that they collide, with random tags, lengths and gaps, and
they free their receive buffers at random rates. The C++ AXI slave reorders responses
across IDs and interleaves R beats, keeps order within an ID, has random latency and ready
signals, and returns SLVERR or DECERR on about 5% of bursts. It samples read data when it
takes the AR and applies a write only when it sends the B, so a read that passes a write in
flight returns stale data. Every line holds its address and a version, and the test checks
that a read returns a version no older than the newest write accepted before the read and
never one that was not written, plus routing, error flags, receive-buffer overflow and the
event counts. It resets in mid-traffic three times, with every client offering a read and
a write in the first cycle after reset.

Not built
---------

The table search and the rank count sit in one cycle each and have not been checked by
synthesis at 2.5 ns.
