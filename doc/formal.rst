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

``make formal`` took 40 s of wall time with every task passing, on a machine shared with
synthesis runs, before the in-flight table took its second increment port. With that port
``formal-inflight`` took 88 s at 8 entries on a quiet machine and ran past the 240 s limit in
a CI run beside the other targets, so it is now proved at 4 entries, which take 4 s
(``make formal-inflight``).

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

Where the checkers run
----------------------

The top-level build compiles every file in ``dv/sva``, so the formal checkers run in every
top-level test. ``test-top-reset``, ``test-top-evict`` and ``test-top-held`` pass with them,
and ``test-top-smoke`` fails only with its known findings, no assertion among them. The unit
builds name their checker files one by one and do not include these yet. The common,
packet-buffer (64 and 4,096 cells), flow-cache and both ``test-tro-hold`` testbenches were
built by hand with them added, and all passed.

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

The one-handler-per-bucket rule of the miss handlers (``mw_flw_miss``) has no proof. A
harness at four handlers was tried, with the lemma that of two holders of one bucket the
younger waits for the older. The bounded search found counterexamples only through inputs
mw_flw never gives: the release of a handler not in use, and an aging result for a handler
still in its wait. The proof needs a model of every response channel first.

Liveness is not proved, only progress within a stated bound where the block gives one.
