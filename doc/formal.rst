Formal proofs
=============

Some properties are hard to hit in simulation because they fail only after a rare
interleaving: a cell handed out twice, a table entry lost, a message overtaken. For the blocks
that own such state we prove the property with SymbiYosys on a small instance of the RTL.
``make formal`` runs every proof, each as one task of ``formal/props/props.sby``, and fails
when a task fails, errs, leaves a cover unreached or runs past 240 s.

Each task has a harness in ``formal/props`` that instantiates the block, drives its inputs
freely within the rules its neighbours keep (the assumptions), and checks the properties as
immediate assertions over registered history, because Yosys reads no implication or
sequence. Reset is asserted in the first cycle and may be asserted again at any time. The
same properties are written as concurrent SVA in the bound checkers
``dv/sva/mw_formal_*_chk.sv``, and there the assumptions on a neighbour become assertions
on it, as the table of assumptions shows.

What is proved
--------------

A proof that is unbounded holds in every reachable state. The k-induction proofs carry
lemmas on the block's own registers (read through hierarchical references), and the lemmas
are proved with the rest.

.. list-table::
   :header-rows: 1
   :widths: 17 20 45 18

   * - Task
     - Block and size
     - Properties
     - Proof
   * - ``formal-fifo``
     - ``mw_fifo``, 4 entries of 4 bits
     - The count follows the handshakes, a full FIFO is not ready, the head is valid
       whenever the count is not zero, and an entry picked at random reaches the head behind
       exactly the entries pushed before it (nothing lost, duplicated or reordered)
     - unbounded (abc pdr)
   * - ``formal-fifo_ram``
     - ``mw_fifo_ram``, 8 entries of 4 bits
     - As for ``mw_fifo``
     - unbounded (abc pdr)
   * - ``formal-arb``
     - ``mw_arb_rr``, 4 requesters
     - The grant is one-hot and goes to a requester, some request is granted whenever one
       is raised, and a waiting request sees at most three grants to others
     - unbounded (abc pdr)
   * - ``formal-inflight``
     - ``mw_flw_inflight``, 64 slots, 4 entries
     - A slot chosen at random shows busy exactly while it has a START or FLUSH record in
       flight, counted on either increment port, and busy is what keeps a slot from being a
       victim (DR-19). Its DRAIN_PASS always finds its entry, and a slot already in flight
       always takes another record on either port, even with the table full
     - unbounded (k-induction, depth 4)
   * - ``formal-pbf_walk``
     - ``mw_pbf_free``, 8 cells, any links and releases
     - The init sweep pushes every cell once, in order, and no release is taken before it
       ends. A release pushes its head and then the cell linked from each cell pushed, one a
       cycle, exactly as many as it names. A waiting release is taken in the cycle the walk
       pushes its last cell. The free count follows pushes and pops, and the head is valid
       whenever the count is not zero
     - unbounded (abc pdr)
   * - ``formal-pbf_free``
     - ``mw_pbf_free``, 8 cells, with a writer in the harness
     - No cell is handed out twice, every cell pushed after the init sweep is in use, free and
       in-use cells add up to 8, and releases return their frames' cells in link order
     - bounded, 20 cycles from reset
   * - ``formal-pbf_free_cover``
     - as above
     - Within those 20 cycles a release of three cells is walked and a cell is handed out
       again, so the bounded proof covers a whole frame's round trip
     - cover
   * - ``formal-tro_drain``
     - ``mw_tro_drain``, 4 drains, 3-bit slots
     - No two drain entries hold one slot, a new drain takes a free entry, MARK and END of a
       slot alternate on the channel starting with MARK, and every message leaves within
       two cycles
     - unbounded (k-induction, depth 4)
   * - ``formal-tro_alloc``
     - ``mw_tro_alloc``, 4 held-flow indices
     - An index taken is not owned by another flow, fresh, returned and owned indices add up
       to 4, and one is offered whenever any is not owned
     - unbounded (abc pdr)
   * - ``formal-flw_bucket``
     - ``mw_flw_miss`` with its submodules, 2 handlers (none held back for drain marks),
       16 slots, 2 pending evictions, 2 stash entries, 2 buckets
     - One handler per bucket: of two handlers that have left their wait and not released
       their buckets, neither names a bucket of the other, and no holder other than the owner
       names the third bucket of a relocation. This is the rule that keeps two context
       fetches of one flow apart (see Limits for the fetches themselves)
     - unbounded (k-induction, depth 3)
   * - ``formal-flw_park``
     - ``mw_flw_park``, 2 handler lists and the wait list, 2 entries
     - A packet chosen at random is replayed from its list exactly after the packets that
       were ahead of it there, with its own START and END words, and no other replay carries
       its mark. When the lookup moves it from the head of the wait list to a handler's
       list, the count starts again behind that list's tail
     - bounded, 15 cycles from reset

The k-induction proof of ``formal-flw_bucket`` carries invariants of the handler table as
lemmas: an inactive handler is idle, a handler past its wait waits for nobody and waits only
for holders, and of two holders that share a bucket one waits for the other. Further lemmas
tie the phase of a handler to its role (miss, FLUSH or visit), to the relocation owner and
its third bucket, and to the stash search, move-back search, way read and FILL registers that
name it. Each of these is proved with the rest. To show that the assumptions leave the
handlers room to work, a cover run of the harness, made by hand, reached two handlers past
their wait at once at cycle 11 from reset and a FILL taken at cycle 13.

``make -j 2 formal`` took 39 s of wall time with every task passing, on a machine shared
with synthesis and layout runs. ``formal-flw_bucket`` took 13 s of it and ``formal-flw_park``
4 s. With its second increment port, ``formal-inflight`` took 88 s at 8 entries on a quiet
machine and ran past the 240 s limit in a CI run beside the other targets, so it is proved at
4 entries (``make formal-inflight``).

Assumptions
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Task
     - Assumption
     - Checked in simulation by
   * - ``formal-inflight``
     - A DRAIN_PASS comes only for a slot with a record in flight, and a slot never has more
       than 62 in flight (the table's count is six bits)
     - ``a_fml_pass_in_flight``, ``a_fml_count_room``, ``a_fml_flush_count_room``
   * - ``formal-pbf_walk``
     - A release names 1 to 8 cells, and the free cells plus the cells still to walk never
       exceed 8
     - ``a_fml_egr_cells``, ``a_fml_hold_cells``, ``a_fml_release_room``
   * - ``formal-pbf_free``
     - A release names a frame the writer finished and has not released, with its cell
       count, and the two ports never name one frame at once. A frame has at most 36 cells
     - ``mw_pbf_chk`` (``a_push_owned_cell``)
   * - ``formal-tro_drain``
     - A drain is started and stepped for the slot that was looked up, and no decision,
       start or step comes while the second message of an END waits
     - ``a_fml_key_is_start``, ``a_fml_msg_hold``
   * - ``formal-tro_alloc``
     - Only the offer is taken, from the source it came from, and only an owned index is
       given back
     - ``a_fml_take_offer``, ``a_fml_give_owned``
   * - ``formal-flw_bucket``
     - The lookup allocates only a handler that is still free when its decision leaves the
       decision register, and only after the directory sweep, makes
       one stage-2 decision a cycle, holds a drain only on a handler in dispatch that a set
       row names, releases a drain only from a draining handler, and frees only a handler
       that is done. Every AGE result answers an operation taken,
       every FLUSH result the operation in service, every INVALIDATE result an operation
       taken while its handler asked, and none is left in flight when the handler is freed.
       Read beats come only for a request in flight on their tag, in order within the tag,
       and a B response only for a write on its tag whose data has gone. The DRAM holds back
       a third read on one tag. An evicted context comes back only for a pending eviction,
       and a pending eviction is made only with room. Buckets, flows and slots are within
       the configured table
     - ``a_fml_alloc_free``, ``a_fml_after_sweep``, ``a_fml_one_decision``,
       ``a_fml_drain_hold``, ``a_fml_drain_release``, ``a_fml_release_done``,
       ``a_fml_age_result``, ``a_fml_flush_find``, ``a_fml_flush_insert``,
       ``a_fml_inv_take``, ``a_fml_inv_done``, ``a_fml_inv_release``, ``a_fml_rdat_asked``,
       ``a_fml_read_room``, ``a_fml_b_asked``, ``a_fml_pev_room``, and ``ev_known`` in
       ``mw_flw_write_chk``
   * - ``formal-flw_park``
     - A START parks only in an entry taken from the free list after the init sweep, or in
       the head of the wait list that the lookup moved, and never on the wait list again. An
       END is written once, after its START and not in the same cycle, and not for a moved
       entry before it has left the wait list. Every replayed head of the wait list gets one
       decision, and a moved one does not stay
     - ``a_fml_end_once``, ``a_fml_decide_once``, ``a_fml_moved_to_list``, and
       ``a_append_free``, ``a_append_moved`` in ``mw_flw_park_chk``

Where the checkers run
----------------------

The top-level build compiles every file in ``dv/sva``, so the formal checkers run in every
top-level test, and ``test-top-reset``, ``test-top-evict`` and ``test-top-held`` pass with
them. The unit builds compile the checkers of their own blocks: ``test-common``
the common checkers, ``test-pbf`` the packet-buffer and common checkers, ``test-tro`` and
``test-tro-hold`` the ``mw_tro`` and common checkers, and the four ``test-flw`` targets the
flow-table and common checkers. ``test-common``, ``test-pbf``, ``test-tro``,
``test-tro-hold``, ``test-flw``, ``test-flw-flush`` and ``test-flw-relocate`` pass with them.

The flow-table checkers add what the proofs cannot reach at their small sizes. At the DRAM
port, ``a_fml_one_context_read`` keeps every context read in flight by tag and fails when a
second read of the same context address is taken before the first has its last beat. For the
park buffer, ``mw_formal_flw_park_chk`` keeps a copy of every list and checks that each
replayed START and END comes from the head of its list with the words written for it.

Limits
------

The ownership proof of the free list is bounded. Its parts are proved without a bound: the
FIFO neither loses nor duplicates an entry (``formal-fifo_ram``), the sweep fills it with
every cell once, and a release gives back exactly the cells of its chain of links
(``formal-pbf_walk``). What the bounded proof adds is that the chains released are the
frames' own cells. An unbounded proof of that part needs lemmas that tie every frame's chain
of links to the cells in use and the FIFO's contents to the free cells. With such lemmas
(they hold to 18 cycles), one step of induction did not finish within 15 minutes.

The writer (``mw_pbf_wr``) is not in any proof, and the harness plays it. Its counts are
one bit wider than a cell index and must be wider than the six-bit cell count of a frame, so
it needs at least 64 cells, and with 64 cells the init sweep alone takes 64 cycles, past the
reach of a bounded proof. Its accounting is checked in simulation by ``mw_pbf_chk``.

The in-flight table did not close within 120 s at 256 slots and 16 entries, nor within 300 s
at full size (8,192 slots, 32 entries). With both increment ports it is proved at 4
entries, which the harness can fill in a few cycles. The held-flow index
proof did not close within 90 s at 8 indices, so it is proved at 4.

The one-handler-per-bucket rule is proved at 2 handlers. The same induction at 4 handlers
did not finish within 15 minutes, and ``abc pdr`` at 2 handlers did not finish within 15
minutes either. At 3 handlers the induction needs further lemmas on the write channel
(no B response or write request names a tag that no handler or eviction entry uses), which
are not written. Two handlers are enough for every pair of holders, but a chain of three
waits (a handler that waits for one that waits for another) is not in the proof. The rule
covers context reads only through the argument that a handler reads the context of a flow of
its own buckets. No proof ties the reads at the DRAM port to the handlers: a bounded search
at 2 handlers did not reach the first context read within 16 cycles in the time a task may
take, so the port-level form is checked in simulation only (``a_fml_one_context_read``).

The pipeline entry can take several INVALIDATE operations for one failed handler, because
its request stays up until the first result has reached stage 2. The harness therefore lets
the results of one handler come more than once, and the proof holds with them.

The park-buffer proof is bounded at 15 cycles from reset, at 2 entries and 2 handler lists,
so a marked packet has at most one packet ahead of it. A cover run of the same harness, made
by hand, reached the marked packet's replay from a handler's list at cycle 10, and its
replay from the wait list and its move to a handler's list at cycle 11, so the bound covers
each case with a few cycles to spare. ``abc pdr`` once proved the harness without a bound in
65 s, but the same task ran past the 240 s limit in the next ``make formal`` and in two
further runs, so it is not used. At 4 entries ``abc pdr`` did not finish within 10 minutes,
and the bounded search passes 16 cycles in about 10 s and needs a minute for the 17th.
k-induction fails without lemmas on the linked lists, which are not written. The per-list
order at the full sizes is checked in simulation by ``mw_formal_flw_park_chk``. Order per flow across lists
follows from the lookup rules of ``mw_flw.rst`` (a packet joins the wait list behind the
older packets of its set, and the head of the wait list moves to its handler's tail), which
the proof takes as given.

Liveness is not proved, only progress within a stated bound where the block gives one.
