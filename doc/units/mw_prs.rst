mw_prs, parser
==============

mw_prs takes every frame into the block. MAC frames wait in a 16 KiB ingress FIFO, and a
mux picks between the FIFO and the re-injected frames of mw_tro at frame boundaries. For
each frame we reserve cells in mw_pbf from the IP length in the first beat, write the
frame beat by beat, and run its first 256 bytes through a seven-stage parse pipeline that
makes the START record. The END record is made at the last beat. START and END records
leave strictly alternately, one a cycle, so a new packet can leave every 2 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axis_t*``
     - in
     - 512
     - MAC frames, no FCS, ``tuser`` is the MAC error on the last beat
   * - ``rij_*``
     - in
     - 512
     - Re-injected frames from mw_tro, same format, with ``rij_lost`` in place of ``tuser``
   * - ``rij_lost``
     - in
     - 1
     - The held frame had a DRAM read error after its header beats. Valid with ``rij_last``
   * - ``rij_kept``, ``rij_epoch``
     - in
     - 1, 8
     - The re-injected frame takes ``rij_epoch`` as its stamp and raises no ``stamp``. Both
       are constant over the frame
   * - ``rsv_valid``, ``rsv_ready``, ``rsv_cells``, ``rsv_reinj``, ``rsv_handle``
     - out, in
     - 1, 1, 6, 1, 12
     - One reservation per frame before its first beat, handle returned with ``rsv_ready``
   * - ``wr_*``
     - out
     - 512
     - Frame beats to mw_pbf, ``wr_bytes`` valid bytes from byte 0
   * - ``park_credit``
     - in
     - 1
     - One park credit returned by mw_flw
   * - ``pbf_mac_room``
     - in
     - 1
     - mw_pbf has a whole frame's cells above its re-injection reserve
   * - ``dn_*``
     - out
     - record
     - START and END records to mw_hcl. Slot, flow and tag are zero
   * - ``init_done``
     - in
     - 1
     - Both inputs stay not ready until it is high
   * - ``epoch``, ``stamp``
     - in, out
     - 8, 1
     - Current epoch, and a pulse for every frame that takes it
   * - ``evt``
     - out
     - 8
     - One-cycle event pulses in ``EVT_PRS_*`` order

Ingress and the frame mux
-------------------------

``s_axis_tready`` is ``init_done`` and the ingress FIFO not full. The FIFO holds 256 beats of
64 bytes, each with its byte count, ``tlast`` and ``tuser``. It is not ready in the first
cycle after reset, and neither is ``rij_ready``.

Re-injected beats enter through a two-entry register slice, and ``park_credit`` is registered
too, so the mux select, which fans out to every data bit, starts at flops only. ``rij_kept``
and ``rij_epoch`` ride in that slice and pass the mux on their own wires into the stage-1
slice, where they count only with the re-injection bit, so they add no load to the select.

The mux holds one source for a whole frame. Between frames, re-injected frames go first,
except while the FIFO holds 128 beats or more, when the MAC side goes first. A 9,216-byte
re-injected frame holds the mux for 144 cycles, in which line-rate MAC traffic adds at most
about 101 beats (65-byte frames take two beats each), so the FIFO never fills at line rate.

At 240 beats or more the two sources alternate, one re-injected frame after each MAC frame.
The FIFO can only get there when the output is slower than the MAC, because the level
reaches at most about 228 beats at line rate. Without this rule, egress backpressure keeps
the FIFO above half and re-injected frames wait for a lull in MAC traffic, so drains take
thousands of cycles and use up mw_tro's four drain entries. In ``test-top-smoke`` (egress
ready one half of the cycles) the mean drain lasted 5,249 cycles, 4,581 of them with
re-injected beats waiting at the mux.

A MAC frame enters the mux only with a park credit, as the Credits section of the
flow-cache protocol requires, and only while ``pbf_mac_room`` is set. The last rule keeps a
MAC frame from holding the mux while it waits for cells that only the drain of re-injected
frames behind it would free. The credit count is loaded with ``PARK_ENTRIES`` (256 at the top
level) when ``init_done`` rises, drops by one for every MAC frame admitted and rises by one
for every ``park_credit`` pulse from mw_flw, which goes through a register first. A frame is
admitted while the count is above zero. Re-injected frames need no credit and never park. A
MAC frame without a credit waits in the FIFO, and re-injected frames pass it. For example,
with all credits spent and the output stalled, three returned credits admit exactly three
more MAC frames.

Cell reservation and frame write
--------------------------------

The first beat is decoded for up to two VLAN tags (0x8100 or 0x88A8 in either order) and the
fixed IPv4 or IPv6 header. When that header is in the frame with the version of its
ethertype, the IP end is the L3 offset plus the IPv4 total length, or plus 40 and the IPv6
payload length. The reservation is

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Frame
     - ``rsv_cells``
   * - Ends in its first beat (64 bytes or less)
     - 1
   * - IP end known
     - ceil(IP end / 256), at most 36
   * - Otherwise
     - 36

A 1,514-byte TCP frame with an IP total length of 1,500 reserves 6 cells. ``rsv_reinj`` is 1
for re-injected frames. The next frame's reservation can be made while the current frame is
still being written, so back-to-back frames need no gap for it.

Beats go to mw_pbf unchanged, and the first 9,216 bytes of a frame are written. The 144th
beat of a longer frame is written with ``wr_last`` set, and the rest of the frame is read
from its source to ``tlast`` and dropped. A frame longer than its IP end (trailing bytes
after the datagram) can need more cells than it reserved, which mw_pbf takes from its free
cells.

Header parse
------------

The first 256 bytes, or the whole frame if it is shorter, enter the parse pipeline once
they are written. One stage settles each header, and a packet whose outcome is known passes
the later stages unchanged.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Ethernet result of the first-beat decode, fixed IPv4 or IPv6 header, IHL and total
       length checks, addresses, protocol, IPv4 fragment bits
   * - 2 to 4
     - One IPv6 hop-by-hop, routing or destination options header each
   * - 5
     - A fourth extension header is an error, an IPv6 fragment header marks a fragment, the
       first 14 bytes at the L4 offset are picked
   * - 6
     - TCP or UDP header, ports, sequence, flags, payload offset and length
   * - 7
     - Flow key and both CRC hashes, each output bit one XOR tree over the key bits it
       depends on

Every header end is checked in this order: beyond byte 256 gives ``PSTAT_HDR_LONG``, beyond
the frame or beyond the IP end gives ``PSTAT_PARSE_ERR``. An extension header is checked
first for its two fixed bytes and then for its full length. A header that ends exactly at
byte 256 fits.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Parse status
     - Frames
   * - ``PSTAT_OK``
     - TCP or UDP, not a fragment, every header complete. ``ST_FLOWPKT`` is 1 only here
   * - ``PSTAT_NONFLOW``
     - Ethertype not IPv4 or IPv6, other IP protocols, IPv4 fragments (MF or a non-zero
       offset), IPv6 with a fragment header
   * - ``PSTAT_PARSE_ERR``
     - Frame under 14 bytes, a cut or a third VLAN tag, fixed IP header missing or of the wrong
       version, IHL under 5, total length under the IPv4 header, a fourth extension header,
       TCP data offset under 5, a header past the frame or the IP end
   * - ``PSTAT_HDR_LONG``
     - A header that ends beyond byte 256

The IPv4 header checksum, the UDP length and the UDP checksum are not checked.

Unless the status is ``PSTAT_OK``, ports, TCP sequence, TCP flags, payload offset and payload
length are zero. Addresses, the IPv6 flag and the protocol are kept as far as they were read,
and the protocol is the last protocol or next-header value read. Frames that fail before the
fixed IP header carry an all-zero key. Both hashes are computed from the key of every frame.

Records
-------

.. list-table:: START fields written by mw_prs
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Value
   * - ``ST_HANDLE``
     - 11:0
     - Handle from the reservation
   * - ``ST_CELLS``
     - 17:12
     - Cells reserved
   * - ``ST_REINJ``
     - 18
     - 1 for a re-injected frame
   * - ``ST_EPOCH``
     - 26:19
     - The frame's epoch stamp (see Epoch stamp)
   * - ``ST_PSTAT``, ``ST_FLOWPKT``
     - 29:27, 30
     - Parse status and flow flag
   * - ``ST_IP_VALID``
     - 31
     - 1 when the fixed IP header was read with the version of its ethertype
   * - ``ST_KEY``
     - 328:32
     - {IPv6, protocol, destination port, source port, destination address, source
       address}, IPv4 addresses as ::ffff:a.b.c.d
   * - ``ST_FRAME_LEN``
     - 351:336
     - IP end, at most 65,535, or 0 when it is not known
   * - ``ST_PAY_OFF``
     - 360:352
     - Frame offset of the first L4 payload byte, at most 256
   * - ``ST_PAY_LEN``
     - 377:361
     - IP end minus the payload offset
   * - ``ST_HASH1``, ``ST_HASH2``
     - 415:384, 447:416
     - CRC-32C and CRC-32 over {7'b0, key}, initial value all ones, MSB first
   * - ``ST_TCP_SEQ``, ``ST_TCP_FLAGS``
     - 479:448, 487:480
     - TCP sequence number and flags byte

.. list-table:: END fields written by mw_prs
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Value
   * - ``EN_HANDLE``
     - 11:0
     - Handle
   * - ``EN_CELLS``
     - 17:12
     - Cells written, ceil(min(length, 9,216) / 256)
   * - ``EN_STATUS``
     - 20:18
     - Frame status below
   * - ``EN_FRAME_LEN``
     - 34:21
     - Bytes received, at most 16,383

The frame status is the first of these that applies.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status
     - Condition
   * - ``FSTAT_MAC_ERR``
     - ``tuser`` set on the last beat of a MAC frame
   * - ``FSTAT_LOST``
     - ``rij_lost`` set on the last beat of a re-injected frame
   * - ``FSTAT_OVERSIZE``
     - More than 9,216 bytes
   * - ``FSTAT_RUNT``
     - Fewer than 60 bytes
   * - ``FSTAT_TRUNC``
     - IP end known and beyond the last byte
   * - ``FSTAT_GOOD``
     - Otherwise

mw_prs never drops a frame. A frame with a bad status has already sent its START and ends
with its END, and mw_vdt drops it.

Epoch stamp
-----------

A frame takes ``epoch`` as its stamp when its first beat leaves the reservation stage, and
``stamp`` pulses in the next cycle, so mw_csr counts the frame in flight under that epoch.
Re-injected frames are normally stamped again in the same way.

The exception is a re-injected frame with ``rij_kept`` set. mw_tro sets it for every frame of a
drain job that a kept pass started or extended (pass 1 of a split resend or tail hold, or a copy
split or held again): the held frames ranked ahead of that pass and the pass's own copy. The
frame takes ``rij_epoch``, the stamp of the kept pass, as ``ST_EPOCH`` and raises no
``stamp``, so every pass of the frame and the held bytes between them see one rule version.
mw_csr counts these frames through mw_tro instead. For example, with N+50 to N+99 held and the
split resend N to N+149 stamped 4, a swap to epoch 5 before the re-injection still gives both
N+50 to N+99 and the copy ``ST_EPOCH`` = 4, and ``STATUS.SWAP_PENDING`` stays set until the copy
has left.

Events
------

Events count MAC frames only, because a re-injected frame was counted when it first arrived.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Pulse
   * - ``EVT_PRS_FRAME``
     - At the END of every MAC frame
   * - ``EVT_PRS_MAC_ERR``, ``EVT_PRS_TRUNC``, ``EVT_PRS_OVERSIZE``, ``EVT_PRS_RUNT``
     - With ``EVT_PRS_FRAME``, for the frame status of the END
   * - ``EVT_PRS_PARSE_ERR``, ``EVT_PRS_HDR_LONG``, ``EVT_PRS_NONFLOW``
     - When the START is made, for its parse status

Rate and latency
----------------

The parse pipeline and the write path take a frame every 2 cycles. In ``test-prs``, 400
frames of 60 bytes offered at one beat a cycle saw ``s_axis_tready`` high throughout and left
as one START every 2.000 cycles. MAC frames of 60 and of 1,514 bytes at line rate, with
9,216-byte re-injected frames offered continuously, saw no ``s_axis_tready`` low either. With
no backpressure, a one-beat frame's START leaves 12 cycles after its beat is taken on
``s_axis``, and a frame of over 256 bytes 15 cycles after its first beat.

A trial synthesis of mw_prs alone (Yosys and ABC on the ASAP7 RVT slow-corner libraries,
ingress FIFO cut to 1 KiB so it maps to flops, OpenROAD global placement and buffering, ideal
clock, 500 ps on every input and output) met 2.5 ns with 131 ps of slack. It maps to about
122,000 cells before buffering, with about 30,000 flops, of which 10,240 hold the five copies
of the 256-byte header in the parse pipeline. This is not a sign-off run. Two changes
came from it. The hashes use one XOR tree per output bit, because the bit-serial CRC loop
synthesized as a chain of about 180 gates (12.7 ns). An extension header's length is compared
with the room left before each limit, which is worked out while the header word is selected.

Reset
-----

A reset clears every valid bit, counter and queue. A frame that was partly received is lost
with everything else inside the block. Both inputs accept from the second cycle after reset
once ``init_done`` is high.

Limits
------

A MAC frame at the mux that waits for cells (mw_pbf keeps its last 36 cells for re-injected
frames) holds the mux, so re-injected frames cannot pass it until cells are freed. When parked
frames of draining flows hold the cells, the drain cannot finish. Admitting a MAC frame only
when mw_pbf can grant it 36 cells needs a new mw_pbf output and is not built.

The park credit holds no slack. A credit spent on a frame inside mw_hcl is returned when
that frame passes the mw_flw lookup.

Test
----

``make test-prs`` checks parse results against the reference parser in ``dv/model/ref``, with
MAC errors, truncated, oversize and runt frames, line-rate ingress and the park credits. It
drives ``rij_kept`` and ``rij_epoch`` with every re-injected frame, kept for half of them at
random, constant over each frame and random between frames. A kept frame's START must carry
``rij_epoch`` and raise no ``stamp``. Every other frame must carry the epoch of the cycle
before its own ``stamp`` pulse, and the pulses must equal the frames that are not kept. The
phase ``kept one by one`` sends twelve frames alone with the epoch stepped between them, and
two mixed phases send 360 MAC and re-injected frames each while the epoch steps every 37
cycles and then every cycle.
