Formal proofs of the router rules
=================================

SymbiYosys checks the router correctness rules on routers-only meshes built
from ``wp_mesh``: a 1x4 row and a 2x2 mesh, each with ``HOP_LIMIT`` set to 1 and
to 3. The rule properties read only the router ports, so they apply to any
router with the ports of the Router pipeline section of the microarchitecture
specification. The induction invariants that make the proofs unbounded also
read the router state behind the ports.

You run everything with ``make formal`` (or ``make -f formal/formal.mk formal``
from the repository root). It is not part of the per-landing checks. The four
simulations print ``PASS`` or ``FAIL`` per case. Every proof task prints its
engine summary, the last step it started and ``PASS formal_<task>`` or
``FAIL formal_<task>``. A task stops after 900 s, and a task that times out or
ends without a verdict is reported as a failure. Set ``JOBS`` to the number of
tasks to run at a time. Output goes to ``build/formal``.

Proof environment
-----------------

``wp_formal_mesh`` instantiates ``wp_mesh`` and plays the node at every local
port. Its inputs are left free, and the wrapper turns them into legal traffic by
construction rather than by assumptions:

* A node injects at most one flit per cycle, on any VC, only with a credit of
  the router's local input. It starts with ``VC_DEPTH`` credits per VC and may
  spend a credit returned in the same cycle.
* A packet is a head and zero to four data flits, contiguous on its VC. Packets
  of different VCs interleave freely. Destinations lie in the mesh and may be the
  source node itself. Urgency is free.
* Each ejection VC holds up to ``EJECT_DEPTH`` flits and returns a credit from
  a flop after an arbitrary delay, never more credits than flits received.
* Edge links are tied off inside ``wp_mesh``.
* The aging thresholds are 2 (latency class) and 3 (bulk class) and do not
  change.
* Reset is asserted in the first cycle only.

The payload is abstracted to the bits that a router or a property reads. A head
carries its destination and urgency, and every other head field is zero. A data
flit carries free bits where a head carries its destination, so a router that
routed a data flit by its payload would be caught. One packet is watched. In
any cycle the environment may mark the next new packet, once per run, by
setting a tag bit and the flit index in unused bits of the side field (payload
bit 243 and bits 242 to 240) of every flit of that packet. Because the choice is
free, a property of the watched packet covers every packet. All other payload
bits are constant, and the flow removes the storage of every bit that nothing
reads.

Properties
----------

``wp_formal_router_checker`` is bound into every ``wp_router``. It rebuilds
from the router ports the occupancy of every input VC (flits written minus
slots freed), the credits outstanding at every output VC, the packet framing of
every output VC, the ranked setup requests of every link and the position of
the watched packet in its input buffer. The wrapper checks the watched packet
at the ejection ports.

With a hop limit of 3, a flit on a mesh output passes the router when the
top-ranked request for that link in the previous cycle came from upstream. Such
a flit is not written into the input buffer it crosses. A landing-token pulse
in the traversal cycle of a registered pass (``bypass_input_pass_q``) is the
straight-back return of that pass, and every other token pulse frees a slot.
The landing token is not tracked at the sender.

.. list-table::
   :header-rows: 1

   * - Group
     - Property
     - Meaning
   * - buffer
     - ``credit_for_buffered_flit``
     - a credit or a refilling token is returned only for a VC that holds a flit
   * - buffer
     - ``input_within_depth``
     - after every cycle an input VC holds at most ``VC_DEPTH`` flits, so no
       flit arrives at a full buffer
   * - buffer
     - ``output_within_credits``
     - a router never has more credit-spending flits outstanding on an output
       VC than the receiver advertises (``mesh_credits(HOP_LIMIT)`` toward a
       neighbour, ``EJECT_DEPTH`` toward the node)
   * - delivery
     - ``flit_conservation``
     - in every cycle and per VC, the slots a router frees equal the flits it
       sends from its buffers, so no flit is dropped, created or moved to
       another VC
   * - delivery
     - ``output_contiguous``
     - on every output VC a head follows a tail and a data flit follows a head
       or a data flit
   * - delivery
     - ``no_flit_to_edge``
     - no flit leaves toward a tied-off edge link
   * - order
     - ``watch_single_path``, ``watch_single_arrival``
     - all flits of the watched packet reach a router on one input and one VC
   * - order
     - ``watch_leaves_in_turn``
     - a watched flit leaves a router exactly when every flit queued ahead of it
       on its input VC has left, or passes straight through, and at no other
       time
   * - order
     - ``watch_leaves_on_route``, ``watch_passes_straight``
     - it leaves on the XY output toward its destination, on its own VC, with
       the next index and with the head bit only on index 0. A passing flit
       goes straight on and finds its VC buffer empty.
   * - order
     - ``eject_watch_in_order``, ``eject_watch_single``
     - the watched flits are ejected only at the destination, on their VC, with
       indices 0 to the packet length minus one in order, exactly once each,
       and with head and tail on the first and last
   * - order
     - ``eject_watch_contiguous``
     - no other flit of that VC is ejected at the destination between the
       watched head and tail
   * - bypass
     - ``link_expected``
     - a flit arriving on a mesh input matches (VC, head and tail) the
       top-ranked setup request of the previous cycle among those that want the
       link, aged first and then nearest, and no flit arrives where no request
       wanted the link
   * - bypass
     - ``link_sent_as_ranked``
     - the same at the sender, ranking its own local winner at distance 0 with
       the upstream requests that pass it
   * - bypass
     - ``bypass_carries_input``
     - a passing flit leaves unchanged in the cycle it arrives
   * - bypass
     - ``request_in_range``
     - a setup request has 1 to ``HOP_LIMIT`` hops and is driven only on a
       link that exists
   * - hol
     - ``head_of_line_bound``
     - the first watched flit in a buffer loses at most ``T(c) + 21``
       consecutive eligible cycles
   * - claim
     - ``head_of_line_claims``
     - once aged, a waiting watched head loses its output VC to other packets
       at most ``P - 1 = 4`` times

The head-of-line and claim bounds are those of the Router design page
(Head-of-line bound). The watched flit is eligible in a cycle when it is at the
head of its VC, the output VC has a credit after the credit pulses of that
cycle, and, for a head flit, the output VC is not held. A grant in one cycle is
seen at the ports as the watched flit leaving on the output link in the next
cycle. The head is taken as aged after ``T(c) + 1`` lost cycles in all, and a
claim is lost when another packet's head leaves on the output VC and the
watched head is not eligible in that cycle.

Induction invariants
--------------------

Every task also asserts the invariants of its group below. They hold in every
reachable state and make the buffer and delivery groups inductive. They compare the port
view of the checker with the state of ``wp_router_input``, ``wp_router_alloc``
and ``wp_router_credit``, so a change to those names needs a matching change
in the checker.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Groups
     - Statement
   * - ``router_state``
     - all
     - the port-level occupancy equals the head register plus the slot count,
       the slot pointers agree with the count, every buffered flit carries its
       VC and routes to at most one existing port, edge inputs are empty, a
       registered grant has a flit, grants and crossbar selects are one-hot and
       agree, and with a hop limit of 1 every credit counter plus the flits in
       traversal and outstanding equals the advertised count
   * - ``link_credits_balance``
     - all
     - with a hop limit of 1 the flits outstanding at a sender equal the
       occupancy at the receiver, and at every node the injection credits and
       the ejection buffer agree with the router
   * - ``router_packet_state``
     - delivery
     - with a hop limit of 1 every input VC forms a chain from the last flit
       that left, through the buffer, to the open packet of the arrival side, in
       which heads follow tails and a packet keeps its route, and an output VC
       is held exactly while one input has a packet open toward it
   * - ``link_packets_open``
     - delivery
     - an output VC is open at the sender exactly while the receiver holds a
       route for that VC

Results
-------

Every task uses ``smtbmc`` with yices. The buffer and delivery tasks with a hop
limit of 1 run k-induction at depth 1, so a pass is an unbounded proof. The
other tasks run BMC, and a bounded depth of N means that every assertion holds
in cycles 0 to N-1 after reset. The required depth is the longest path of the
check plus its bound. It is 12 for the bypass, buffer and delivery checks with
a hop limit of 3 (a flit crosses the row in passes and a buffer fills behind
it), 40 for order (about 15 cycles for the watched packet to cross the row plus
``N(1) = 25``), 36 for hol (about 10 cycles to reach a contended head plus 25)
and 48 for claim (aging, four lost claims of at least two cycles each and a
final window). A task that stops before its depth fails and its result gives
the cycles it checked. Run times are wall-clock times on a shared eight-core
machine at a load of about 14, where a task got about 60 percent of a core.

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Hop limit
     - Engine
     - Mode
     - Depth
     - Result
     - Run time
   * - ``buffer_row1x4_hop1``
     - 1x4
     - 1
     - smtbmc, yices
     - k-induction
     - 1
     - proved
     - 273 s
   * - ``buffer_mesh2x2_hop1``
     - 2x2
     - 1
     - smtbmc, yices
     - k-induction
     - 1
     - proved
     - 286 s
   * - ``buffer_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - not run
     - none
   * - ``buffer_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - not run
     - none
   * - ``delivery_row1x4_hop1``
     - 1x4
     - 1
     - smtbmc, yices
     - k-induction
     - 1
     - proved
     - 455 s
   * - ``delivery_mesh2x2_hop1``
     - 2x2
     - 1
     - smtbmc, yices
     - k-induction
     - 1
     - undecided, the induction step was still running at the limit (also at
       depth 2)
     - 900 s, fails
   * - ``delivery_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - not run
     - none
   * - ``delivery_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - not run
     - none
   * - ``order_row1x4_hop1``
     - 1x4
     - 1
     - smtbmc, yices
     - BMC
     - 40
     - no failure in cycles 0 to 7, stopped in step 8
     - 900 s, fails
   * - ``order_mesh2x2_hop1``
     - 2x2
     - 1
     - smtbmc, yices
     - BMC
     - 40
     - not run
     - none
   * - ``order_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 40
     - not run
     - none
   * - ``order_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 40
     - not run
     - none
   * - ``bypass_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - no failure in cycles 0 to 6, stopped in step 7
     - 900 s, fails
   * - ``bypass_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 12
     - not run
     - none
   * - ``hol_row1x4_hop1``
     - 1x4
     - 1
     - smtbmc, yices
     - BMC
     - 36
     - no failure in cycles 0 to 9, stopped in step 10
     - 900 s, fails
   * - ``hol_mesh2x2_hop1``
     - 2x2
     - 1
     - smtbmc, yices
     - BMC
     - 36
     - not run
     - none
   * - ``hol_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 36
     - not run
     - none
   * - ``hol_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 36
     - not run
     - none
   * - ``claim_row1x4_hop1``
     - 1x4
     - 1
     - smtbmc, yices
     - BMC
     - 48
     - no failure in cycles 0 to 7, stopped in step 8
     - 900 s, fails
   * - ``claim_mesh2x2_hop1``
     - 2x2
     - 1
     - smtbmc, yices
     - BMC
     - 48
     - not run
     - none
   * - ``claim_row1x4_hop3``
     - 1x4
     - 3
     - smtbmc, yices
     - BMC
     - 48
     - not run
     - none
   * - ``claim_mesh2x2_hop3``
     - 2x2
     - 3
     - smtbmc, yices
     - BMC
     - 48
     - not run
     - none

Simulation of the concurrent forms
----------------------------------

Every property and invariant is also written as a concurrent assertion,
selected when ``FORMAL`` is not defined. ``tb_formal_mesh`` drives the free
inputs of the same wrapper with random values for 200 runs of 300 cycles at
random load, backpressure and watch rate, with a reset between runs. After each
run it lets every node finish the packets it has started but start no new one,
returns every ejection credit and requires the watched packet to be delivered
within 400 cycles. It also requires that at least half of the runs carried a
watched packet. The four sizes and hop limits are run as the cases
``formal_sva_row1x4_hop1``, ``formal_sva_row1x4_hop3``,
``formal_sva_mesh2x2_hop1`` and ``formal_sva_mesh2x2_hop3``.

Each run also counts the flits that pass a router in bypass and fails when
none does with a hop limit above 1 on the row. A 2x2 mesh has no straight path
past a router, so there every setup request stops at the next router and the
bypass checks see only that. The last run, at seed 1, gave these results:

.. list-table::
   :header-rows: 1

   * - Case
     - Watched packets delivered
     - Flits passed in bypass
     - Result
   * - ``formal_sva_row1x4_hop1``
     - 196 of 200
     - 0
     - pass
   * - ``formal_sva_row1x4_hop3``
     - 196 of 200
     - 20,029
     - pass
   * - ``formal_sva_mesh2x2_hop1``
     - 195 of 200
     - 0
     - pass
   * - ``formal_sva_mesh2x2_hop3``
     - 195 of 200
     - 0
     - pass

Not proved
----------

The buffer and delivery groups are proved only with a hop limit of 1. With a
hop limit of 3 the credit, landing-token and packet invariants are not written
yet, because they need the token, reserve and registered-decision state of
``wp_router_credit`` and ``wp_router_bypass``, so these tasks and the bypass
group are bounded.

The order, hol and claim groups are bounded far below their required depths,
so they are not proved at any size. Making them inductive needs invariants that
tie the watched-packet tracker of every router to the flits in its buffers and
to its neighbours (count, position and index of the watched flits, the route
of each), and for hol and claim the round-robin pointers, the rotation pick and
the wait counters to the port-level loss counts. Exactly-once delivery is
therefore proved as counting per VC (no flit dropped, created or moved to
another VC at any router, and packets contiguous on every output), while the
order, route and ejection of the flits of one packet are only bounded.

The following are not covered at all:

* The landing token at the sender, and cycles in which a flit is eligible only
  through the landing token. The checker then counts the flit as not eligible,
  which makes the hol and claim checks weaker.
* An output VC claimed by a bypass grant that goes unused and is freed in its
  traversal cycle. The checker does not see such a claim, so it can count the
  waiting head as eligible in that cycle.
* Aging thresholds that change while a flit waits, and thresholds other than 2
  and 3.
* The latency hints, except that the hol and claim checks count a hinted cycle
  as a lost eligible cycle, as aging does.
