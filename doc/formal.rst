Formal proofs of the router rules
=================================

SymbiYosys checks the router correctness rules on routers-only meshes built
from ``wp_mesh``: a 1x4 row and a 2x2 mesh. Every size is checked twice, with
``HOP_LIMIT`` set to 1 and to 4. In this version the routers run with a hop
limit of one for every value of ``HOP_LIMIT``, and the only difference between
the two is the credit count toward mesh neighbours (four with a hop limit of
one, three otherwise). The properties read only the router ports, so they
apply unchanged to any router with the ports of the Router pipeline section of
the microarchitecture specification.

You run everything with ``make formal`` (or ``make -f formal/formal.mk formal``
from the repository root). It is not part of the per-landing checks. The
simulations print ``PASS`` or ``FAIL`` per case, and every proof task prints its
engine summary and ``PASS formal_<task>`` or ``FAIL formal_<task>``. A task that
times out or ends without a verdict is reported as a failure.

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
  source node itself. Urgency is free. Data flits carry free bits where a head
  carries its destination, so a router that routed a data flit by its payload
  would be caught.
* Each ejection VC holds up to ``EJECT_DEPTH`` flits and returns a credit from
  a flop after an arbitrary delay, never more credits than flits received.
* Edge links are tied off inside ``wp_mesh``.
* The aging thresholds are 2 (latency class) and 3 (bulk class) and do not
  change.
* Reset is asserted in the first cycle only.

One packet is watched. In any cycle the environment may mark the next new
packet, once per run, by setting a tag bit and the flit index in unused bits of
the side field (payload bits 243 and 242 to 240) of every flit of that packet.
Because the choice is free, a property of the watched packet covers every
packet. All other payload bits are left unobserved, and the flow removes them
before the proof.

Properties
----------

``wp_formal_router_checker`` is bound into every ``wp_router``. It rebuilds
from the router ports the occupancy of every input VC (flits arrived minus
credits returned), the credits outstanding at every output VC, the packet
framing of every output VC and the position of the watched packet in its input
buffer. The wrapper checks the watched packet at the ejection ports.

.. list-table::
   :header-rows: 1

   * - Group
     - Property
     - Meaning
   * - buffer
     - ``credit_for_buffered_flit``
     - a credit is returned only for a VC that holds a flit
   * - buffer
     - ``input_within_credits``
     - after every cycle an input VC holds at most the advertised number of
       flits (``VC_DEPTH`` local, ``mesh_credits(HOP_LIMIT)`` from a
       neighbour), so no flit arrives at a full buffer
   * - buffer
     - ``output_within_credits``
     - a router never has more flits outstanding on an output VC than the
       receiver advertises
   * - delivery
     - ``flit_conservation``
     - in every cycle and per VC, the credits a router returns equal the flits
       it sends, so no flit is dropped, created or moved to another VC
   * - delivery
     - ``output_contiguous``
     - on every output VC a head follows a tail and a data flit follows a head
       or a data flit
   * - delivery
     - ``no_flit_to_edge``
     - no flit leaves toward a tied-off edge link
   * - delivery
     - ``watch_single_path``, ``watch_single_arrival``
     - all flits of the watched packet reach a router on one input and one VC
   * - delivery
     - ``watch_leaves_in_turn``
     - a watched flit leaves a router exactly when every flit queued ahead of it
       on its input VC has left, and at no other time
   * - delivery
     - ``watch_leaves_on_route``
     - it leaves on the XY output toward its destination, on its own VC, with
       the next index, and with the head bit only on index 0
   * - delivery
     - ``eject_watch_in_order``, ``eject_watch_single``
     - the watched flits are ejected only at the destination, on their VC, with
       indices 0 to the packet length minus one in order, exactly once each,
       and with head and tail on the first and last
   * - delivery
     - ``eject_watch_contiguous``
     - no other flit of that VC is ejected at the destination between the
       watched head and tail
   * - hol
     - ``head_of_line_bound``
     - the first watched flit in a buffer loses at most ``T(c) + 20``
       consecutive eligible cycles (the head-of-line bound of the Router
       design page)

For the head-of-line bound the watched flit is eligible in a cycle when it is
at the head of its VC, the output VC has a credit after the credit pulses of
that cycle, and, for a head flit, the output VC is not held. A grant in one
cycle is seen at the ports as the watched flit leaving on the output link in
the next cycle, together with the credit pulse of its input.

Together the delivery properties give exactly-once delivery of every packet
with its flits contiguous per VC, apart from progress, within the depth that is
checked. Progress rests on the head-of-line bound, and each simulation run also
drains the mesh and requires the watched packet to arrive.

In the proofs the immediate assertions of one group are combined into one
assertion per router (and one for the ejection ports), which keeps the number
of solver calls per cycle small. A counterexample trace shows which term failed.
The concurrent forms keep one assertion per property.

Results
-------

Every task is a bounded model check with ``abc bmc3`` on the flattened design.
A depth of N means that every assertion holds in cycles 0 to N-1 after reset,
from every legal input sequence. Nothing is proved unbounded. ``abc pdr`` was
run on the buffer group of the 1x4 row with a hop limit of one and had not
converged after seven minutes, and ``abc bmc3`` and ``smtbmc`` with yices slow
down sharply past the depths below, so these are the depths that fit the run
time.

.. list-table::
   :header-rows: 1

   * - Group
     - Sizes and hop limits
     - Result
     - Solver time per task
   * - buffer
     - 1x4 and 2x2, hop limit 1 and 4
     - bounded, depth 8, no failure
     - 65 to 127 s
   * - delivery
     - 1x4 and 2x2, hop limit 1 and 4
     - bounded, depth 6, no failure
     - 26 to 35 s
   * - hol
     - 1x4 and 2x2, hop limit 1 and 4
     - bounded, depth 26, no failure
     - 17 to 21 s

Each task also spends two to three minutes in Yosys before the solver starts,
and took 150 to 314 s in all on a shared eight-core machine. ``make formal``
runs the twelve tasks eight at a time with a limit of 900 s each, after the four
simulations, and takes about 15 minutes.

Read the bounds with care. A watched packet needs about seven cycles to cross
the 2x2 mesh, so depth 6 checks every hop of short paths and the first hops of
long ones. The head-of-line limit is ``T(c) + 20`` losses, so with the
thresholds above the first cycle in which ``head_of_line_bound`` could fail is
cycle 25. Depth 26 therefore checks only waiting windows that start in the
second cycle after reset, behind an almost empty mesh. On the 1x4 row the
check also completed at depth 28 in about six minutes.

Simulation of the concurrent forms
----------------------------------

Every property is also written as a concurrent assertion, selected when
``FORMAL`` is not defined. ``tb_formal_mesh`` drives the free inputs of the same
wrapper with random values for 200 runs of 300 cycles at random load,
backpressure and watch rate, with a reset between runs. After each run it lets
every node finish the packets it has started but start no new one, returns every
ejection credit and requires the watched packet to be delivered within 400
cycles. It also requires that at least half of the runs carried a watched
packet. The four sizes and hop limits are run as the cases
``formal_sva_row1x4_hop1``, ``formal_sva_row1x4_hop4``,
``formal_sva_mesh2x2_hop1`` and ``formal_sva_mesh2x2_hop4``.

Each property group was seen to fail once, in simulation and in a bounded
proof, on a scratch copy of the environment with one deliberate fault:
injection that ignores credits (buffer group, found at cycle 7), a tail marked
one flit early and a watched index that does not advance (delivery group, found
at cycles 4 and 5), and the head-of-line limit without its ``P · V`` term (hol
group, found at cycle 7). Each fault was also caught in simulation, by
``input_within_credits``, ``eject_watch_in_order``, ``watch_leaves_on_route``
and ``head_of_line_bound``.

Not proved
----------

Agreement of bypass decisions between neighbours has nothing to check in this
version, because the bypass control is not built and no setup request is sent.
The proofs run with ``HOP_LIMIT`` set to 4 only to cover the changed credit
count. The landing slots, setup requests and the aged bit in the distance
arbitration are not covered.

The following statements of the Router design page are not covered:

* The head-of-line bound beyond the narrow bounded check above. A full proof
  needs either an unbounded engine or a depth of at least 50 on these sizes.
* Exactly-once delivery and the credit rules beyond the stated depths.
* The internal properties of the router checker (eligible grants, the credit
  counters against their reference, one grant per port), because this
  environment reads only the router ports.
* Aging thresholds that change while a flit waits, and thresholds other than 2
  and 3.
