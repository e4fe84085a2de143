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
``FAIL formal_<task>``. A task stops after 900 s, or after 1,800 s, 3,600 s
or 5,400 s where the results table gives a longer run, and a task that times
out or ends without a verdict is reported as a failure. Set ``JOBS`` to the
number of tasks to run at a time. Output goes to ``build/formal``, or to the
folder you name in ``FORMAL_BUILD``, with one work folder per task
(``proof_<task>``).

``make formal-ci`` is the per-landing subset. It runs the four simulations and
the proof tasks listed in ``FORMAL_CI_TASKS``, two at a time
(``FORMAL_CI_JOBS``), and prints the same lines. A listed task that has no
verdict after 2,400 s (``FORMAL_CI_TIMEOUT``) is killed and fails, and each
task also stops at its own limit in the SymbiYosys file (3,600 s for the hol
tasks, 1,800 s for ``buffer_mesh2x2_hop1``). The list holds
``hol_row1x4_hop1``, the head-of-line bound on the 1x4 row, and
``buffer_mesh2x2_hop1``, no flit at a full buffer on the 2x2 mesh, both at a
hop limit of 1 and both proved on the router before the link drivers (Results).
The head-of-line proof on the 2x2 mesh (``hol_mesh2x2_hop1``) runs in
``make formal`` only, because its last run stopped at 1,500 s without a
verdict. Every task other than the two listed runs only in ``make formal``.
``make formal`` also runs the FIFO proofs of the Registered-head FIFO section
(``make formal-fifo``). They take under a minute but read the history of the
clone, so the per-landing run leaves them out.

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
* Reset is asserted in the first cycle only. The routers and the node
  environment leave it one cycle later, each through a reset stage of its own.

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
The flits outstanding at a sender count only the flits that spend a credit of
the link, that is flits that stop at the next router.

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
     - a setup request has 1 to ``HOP_LIMIT`` hops and plans its stop inside
       the mesh, so it is driven only on a link that exists
   * - hol
     - ``vc_loss_bound``
     - the front flit of every input VC loses at most ``T(c) + 21``
       consecutive eligible setup cycles with a hop limit of 1, and at most
       ``T(c) + 43`` with a hop limit of 3
   * - hol
     - ``head_of_line_bound``
     - the same bound for the first watched flit in a buffer, seen at the ports
       (simulation only)
   * - claim
     - ``head_of_line_claims``
     - once aged, a waiting watched head loses its output VC to other packets
       at most ``P - 1 = 4`` times

The head-of-line and claim bounds are those of the Router design page
(Head-of-line bound). For ``vc_loss_bound`` the front flit of a VC is the one
that the input unit offers in the setup cycle. It is eligible when it holds a
credit of its output VC (counting the credit returns of that cycle) or, for a
planned stop past the next router, the landing token, and a head also finds its
output VC free. A lost cycle is an eligible cycle without a setup grant.

The watched flit of the port-level forms is eligible in a cycle when it is at
the head of its VC, the output VC has a credit after the credit pulses of that
cycle, and, for a head flit, the output VC is not held. A grant in one cycle is
seen at the ports as the watched flit leaving on the output link in the next
cycle. The head is taken as aged after ``T(c) + 1`` lost cycles in all, and a
claim is lost when another packet's head leaves on the output VC and the
watched head is not eligible in that cycle.

Induction invariants
--------------------

Every induction task also asserts the invariants of its group below. They hold
in every reachable state and make the buffer, bypass, delivery and order groups
and, with a hop limit of 1, the hol group inductive. The order tasks assert the
delivery group as well, properties and invariants, because the watched packet
can only be followed through buffers whose chains are known to be well formed.
The invariants compare the port view of the checker with the state of
``wp_router_input``, ``wp_router_setup``, ``wp_router_credit`` and
``wp_router_bypass``. The checker reads that state only through the ``tap_``
signals at the head of its invariant section and the per-VC buffer taps below
them, so a renamed or retimed register needs a change there and nowhere else.
The progress invariants are kept in ``wp_formal_progress_inv``, which is bound
into every ``wp_router`` beside the checker and reads the aging, rotation and
buffer state through its own ``tap_`` signals. The watched-packet invariants
and ``order_route_state`` are kept in ``wp_formal_order_inv``, bound the same
way. It reads the tracker of the checker and the buffers through its own
``tap_`` signals and exports the tail bit, head destination and occupancy that
the wrapper needs for its path invariant.

The invariants of a link tie its two ends together. With a hop limit of 3 a
mesh input VC holds three credit slots and one landing slot. Its landing slot
is in use while ``reserve_used_q`` is set or while a refilling token is on its
way back, and every flit it holds outside that slot is a credit that the sender
has lent.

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
       agree, every crossbar select joins an existing input to an existing
       output on a path that XY routing can take, and every credit counter plus the credits lent plus the credit
       spend registered for the traversal cycle equals the advertised count
   * - ``router_state``
     - all, hop limit 3
     - every stored route plans its stop within the hop limit and inside the
       mesh. The registered top request of every link has a distance below the
       hop limit, names a destination in the mesh and plans its stop inside the
       mesh, even where its own router did not grant it. The registered
       decision of every input (expected, VC, head, tail, cut, pass, token and claim bits,
       and the landing plan computed from the request's destination) is the
       top request of its incoming link, and a pass finds its VC buffer empty
       and sends the landing token straight back. A mesh output has a local
       grant exactly when its local request ranked first, with the VC, head,
       tail, destination and planned stop of the granted flit. Every registered
       candidate names one existing input on a path that XY routing can take,
       no two outputs name the same input, and a candidate has the head, tail
       and plan of the flit at its position in its VC wherever that flit is
       buffered. Every slot freed on a mesh input returns exactly one credit or
       refilling token, and a landing slot in use keeps its flit in the head
       register until a grant frees a slot.
   * - ``stages_agree``
     - all
     - the reset stage of every router and that of the node environment hold
       the same value, so they leave reset in the same cycle
   * - ``link_credits_balance``
     - all
     - at every node the injection credits and the ejection buffer agree with
       the router. With a hop limit of 1 the flits outstanding at a sender equal
       the occupancy at the receiver. With a hop limit of 3 they equal the
       occupancy outside the landing slot, the landing token is held by the
       sender, spent for the traversal cycle or in the landing slot exactly
       once, and both ends ranked the same top request for the link in the
       previous cycle, at distances one apart.
   * - ``router_packet_state``
     - delivery, order
     - every input VC forms a chain from the last flit that left (from its
       buffer or in bypass), through the buffer, to the open packet of the
       arrival side, in which heads follow tails and a packet keeps its route.
       An output VC is held exactly while one input has a packet open toward
       it, except in the traversal cycle in which a passing tail or an unused
       bypass claim releases it. With a hop limit of 3 every plan in the chain
       and the held plan name the packet's destination with the route and stop
       that follow from it here, the registered owner of a held output VC is
       the input with the open packet, and that packet is the one open on the
       output VC.
   * - ``link_packets_open``
     - delivery, order
     - an output VC is open at the sender exactly while the receiver holds a
       route for that VC, and with a hop limit of 3 both ends record the same
       destination for it
   * - ``stored_times_zero``
     - delivery, order
     - every injection time held at an input is zero: in the head register,
       in the used slots, in the held time of an open packet and in the time
       field of every stored payload. The nodes inject every head with a zero
       time, and the invariant keeps the time tier of allocation from ranking
       free values in the induction step.
   * - ``watch_buffer_state``
     - order
     - a router has seen the watched packet exactly when its tracker counts a
       flit that left or one still buffered, and until then the tracker holds
       its reset values. The watched flits of a router are buffered only in
       the tracked input VC, as one run that starts after the counted flits
       ahead and holds the counted number. They carry the indices from the
       next index to leave onward, the head bit only on index 0, no tail
       before the last, and the tracked route. Nothing follows a run that
       has not reached its tail, no flit of another packet is ahead once a
       watched flit has left, and a grant of a watched front selects the
       tracked route.
   * - ``order_route_state``
     - order
     - every registered grant sends its flit to the output that the route of
       that flit names, and before the grants of a cycle at most one input VC
       has a packet open toward each output VC. The delivery group checks
       ownership only after the grants, which would let the induction step
       start from two open packets of which one is about to send its tail.
       Every buffered flit and open packet also routes on a path that XY
       routing can take from its input, and every buffered head routes toward
       its own destination, because the crossbar has no path for a turn back
       and a grant on one would send an empty flit.
   * - ``watch_path_state``
     - order
     - only routers on the XY path from the source node to the destination
       have seen the watched packet, each with the input of that path, the
       watched VC and the XY route to the destination. Every router on the
       path holds and has sent exactly the flits that its upstream router (or,
       at the source, the node) has sent, and the ejection side has received
       exactly what the destination router has sent. The last buffered
       watched flit is a tail exactly when it has the last index, a buffered
       watched head names the watched destination, and a router that has sent
       part of the packet keeps its output VC open toward that destination,
       its input VC chain open on the tracked route and that input VC empty
       until the next watched flit arrives. At the node only the source VC
       marks the watched packet, and its flit count agrees with the length.
   * - ``progress_state``
     - hol
     - the consecutive lost cycles of every VC never exceed its wait counter,
       the aged bit is set exactly when the wait counter exceeds the threshold,
       and lost cycles after aging are counted only while the VC is aged and
       fall short of all lost cycles by at most ``T(c) + 1``. The rotation
       pointer is one-hot and the registered pick has at most one bit set.
   * - ``progress_state``
     - hol, hop limit 1
     - an aged VC that has lost ``k`` consecutive cycles is the registered
       rotation pick or lies at most ``P · V - 1 - k`` requests past the
       rotation pointer. Every buffered flit and open packet routes on a path
       that XY routing can take from its input, every buffered head routes
       toward its own destination, and a registered grant sends its flit to the
       output its route names.
   * - ``progress_state``
     - hol, hop limit 3
     - the copies of fill and read position beside the allocator equal the
       occupancy and the count of flits read of every input VC. The rotation
       base is one-hot, and the offered and kept picks have at most one bit
       set. Every input with a registered candidate notes its VC and position,
       and the candidate names the front flit of its VC, or the flit behind it
       where allocation ran behind its own candidate (``pick_behind_q``). Only
       a front candidate carries the aged bit, and an aged VC whose front
       candidate is not aged has no aged loss yet. An aged VC holds its front
       flit in the head register and has no grant registered.
   * - ``progress_state``
     - hol, hop limit 3
     - the ranking of an aged VC with ``k`` aged losses: ``k + r`` is at most
       ``2 · (P · V + 1) = 42``. The remaining losses ``r`` are 0 while the VC
       has an aged candidate at its front. They are 3 while the VC is the
       rotation pick in use, or 2 where the pick is kept. Otherwise they are
       3 (2 with a kept pick, 1 with no pick in use) plus 3 for every VC of an
       existing input from the rotation pointer up to the VC, plus 3 for its
       own pick. Three cycles per pick rather than two allow a pick that is
       passed over twice (Not proved). With at most three inputs per router,
       as in both meshes here, ``r`` is at most 39.

The hol tasks with a hop limit of 3 assume ``router_packet_state``,
``stored_times_zero`` and ``order_route_state`` rather than assert them
(``WP_ASSUME_DELIVERY``). The delivery and order tasks prove these invariants
on the same wrapper, and a candidate of a body flit qualifies only where its
input owns the output VC, which the ranking needs. The hol tasks with a hop
limit of 1 assume nothing.

Results
-------

The buffer, bypass, delivery, order and hol tasks run k-induction at depth 1,
so a pass is an unbounded proof. The delivery and order tasks and the two
tasks of ``make formal-ci`` use ``smtbmc`` with bitwuzla, and the other
induction tasks ``smtbmc`` with yices. On the router of commit 2811e01
bitwuzla took 112 s of processor time for the base case and the induction step
of ``hol_row1x4_hop1`` where yices took 222 s, and 31 s for the induction step
of ``buffer_mesh2x2_hop1`` where yices took 52 s, on the same models and
machine load. On this
router yices ran the induction step of ``delivery_row1x4_hop1`` for 11 minutes
without a verdict, where bitwuzla passed it in 271 s on the same model.

The rows below were measured before the routers had their reset stage. With
the stage, ``make formal-ci`` proves ``hol_row1x4_hop1`` in 489 s and
``buffer_mesh2x2_hop1`` in 325 s, and its four ``formal-sva`` runs and
``hol_pending_candidate`` pass. The other tasks have not been run with the
stage.

The claim and holbmc tasks run BMC with ``abc bmc3``. They are built with
``WP_BOUND_ONLY``, which asserts only the property of the task and leaves out
the invariants, because the induction tasks prove those and their logic slows
every frame. A bounded depth of N means that every assertion holds in cycles 0
to N-1 after reset, and ``make formal`` prints the last frame that passed. The
required depth of a bounded task is the longest path of the check plus its
bound:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Required depth
     - Reason
   * - claim
     - 49
     - the cycle of the routers' reset stage, aging, four lost claims of at
       least two cycles each and a final window
   * - holbmc
     - 50
     - a front flit is first eligible three cycles after reset, one of them in
       the routers' reset stage, and a violation of ``vc_loss_bound`` needs
       ``T(c) + 44 = 47`` consecutive lost cycles in the bulk class

Note that BMC from reset covers only a violation whose window opens within the
first few cycles, which limits what these depths show. A task that stops before
its depth fails, and its result gives the frames it checked.

The delivery and order tasks with a hop limit of 3 stop after 5,400 s, the hol,
holbmc, claim, bypass and hop-limit-1 order tasks after 3,600 s, and the other
induction tasks with a hop limit of 3 and the delivery tasks with a hop limit
of 1 after 1,800 s, because Yosys alone takes 7 to 25 minutes to prepare their
model on a loaded machine. Run times are wall-clock times on a shared
eight-core machine at a load of 8 to 25, where a task got a quarter to half of
a core. Every row is one clean run of its task.

The rows name one of four routers. The router as it stands is the RTL of
commit b76cdf9, and the router RTL of commit 6b32ae1 is the same. The router
before the link drivers differs from it only in the
link drivers (``wp_link_buf``), which buffer every mesh output and the write
fan-out of every mesh input, and in the place of the bypass multiplexer, which
moved from the crossbar to the output link driver. That move was checked
equivalent with eqy on both builds, and nothing else in the router logic
changed, so the proofs on the router before the link drivers hold for the
router as it stands. That router applies a candidate's allocation effects only
where the candidate is the front flit of its VC and stops passing heads where
an aged head waits for their output VC (Router design). The register-array
router is the one before these two changes, with the input buffers in the
register array and allocation ordering request pairs before arbitration. The
two changes elaborate nothing with a hop limit of 1, and the one other change
since, one shared round-robin function, was proved equivalent with eqy for the
allocator on both builds, so every hop-limit-1 row holds for the router as it
stands. On the register-array router ``buffer_mesh2x2_hop1``,
``buffer_mesh2x2_hop3`` and ``delivery_mesh2x2_hop3`` failed their induction
step on states that cannot occur: a crossbar select that sends an input back
out its own port, and a link flit that differs from the registered decision of
the receiver. The first is now part of ``router_state``, and the delivery group
now asserts the bypass rules as invariants. The other buffer and delivery rows
at a hop limit of 1 were run before these two additions.

These rows have not been run on the router as it stands:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Last run on
     - Holds for the router as it stands
   * - ``buffer_mesh2x2_hop3``, ``delivery_mesh2x2_hop3``
     - router before the link drivers
     - yes, by the equivalence of the link drivers
   * - ``buffer_row1x4_hop1``, ``delivery_row1x4_hop1``,
       ``delivery_mesh2x2_hop1``, ``order_row1x4_hop1``,
       ``order_mesh2x2_hop1``, ``hol_mesh2x2_hop1``
     - register-array router
     - yes, by the equivalence argument above
   * - ``claim_mesh2x2_hop1``
     - never run
     - not known

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Hop limit
     - Mode
     - Depth
     - Result
     - Run time
   * - ``buffer_row1x4_hop1``
     - 1x4
     - 1
     - k-induction
     - 1
     - proved, register-array router
     - 460 s
   * - ``buffer_mesh2x2_hop1``
     - 2x2
     - 1
     - k-induction
     - 1
     - proved, with the crossbar select invariant. Proved again on the
       router before the link drivers, once with 720 s of processor time
       (1,099 s wall-clock time) and in 244 s in the ``make formal-ci``
       part of a per-landing run on the RTL of commit 7da7ef3. Proved last on the
       router of commit 6b32ae1 with the invariants of this page, in 669 s (model 464 s)
       beside ``hol_row1x4_hop1`` at a load of 10 to 14, all with yices.
       Proved on the router of commit 2811e01 with yices in 222 s of processor
       time (model 164 s), and with bitwuzla in 257 s in ``make formal-ci``
     - 523 s
   * - ``buffer_row1x4_hop3``
     - 1x4
     - 3
     - k-induction
     - 1
     - proved, router as it stands
     - 1,586 s (model 787 s)
   * - ``buffer_mesh2x2_hop3``
     - 2x2
     - 3
     - k-induction
     - 1
     - proved, router before the link drivers
     - 1,521 s (model 1,232 s)
   * - ``delivery_row1x4_hop1``
     - 1x4
     - 1
     - k-induction, bitwuzla
     - 1
     - proved, register-array router
     - 454 s
   * - ``delivery_mesh2x2_hop1``
     - 2x2
     - 1
     - k-induction, bitwuzla
     - 1
     - proved, register-array router
     - 481 s
   * - ``delivery_row1x4_hop3``
     - 1x4
     - 3
     - k-induction, bitwuzla
     - 1
     - proved, router as it stands. A first run passed the base case, and the
       kernel stopped its solver for memory after 10 minutes of the induction
       step.
     - 2,924 s (1,468 s to prepare the model, 1,456 s for the base case and
       the induction step)
   * - ``delivery_mesh2x2_hop3``
     - 2x2
     - 3
     - k-induction, bitwuzla
     - 1
     - proved, router before the link drivers
     - 1,929 s (768 s to prepare the model, 1,161 s for the induction step)
   * - ``bypass_row1x4_hop3``
     - 1x4
     - 3
     - k-induction
     - 1
     - proved, router as it stands
     - 2,206 s (model 810 s)
   * - ``bypass_mesh2x2_hop3``
     - 2x2
     - 3
     - k-induction
     - 1
     - proved, router as it stands
     - 3,060 s (model 1,079 s)
   * - ``order_row1x4_hop1``
     - 1x4
     - 1
     - k-induction, bitwuzla
     - 1
     - proved, register-array router
     - 805 s (533 s to prepare the model, 272 s for the induction step)
   * - ``order_mesh2x2_hop1``
     - 2x2
     - 1
     - k-induction, bitwuzla
     - 1
     - proved, register-array router
     - 803 s (477 s to prepare the model, 327 s for the induction step)
   * - ``order_row1x4_hop3``
     - 1x4
     - 3
     - k-induction, bitwuzla
     - 1
     - proved, router as it stands, with ``order_route_state`` asserted in
       full
     - 4,448 s (2,008 s to prepare the model, 2,440 s for the base case and
       the induction step)
   * - ``order_mesh2x2_hop3``
     - 2x2
     - 3
     - k-induction, bitwuzla
     - 1
     - proved, router as it stands
     - 2,392 s (1,354 s to prepare the model, 1,039 s for the base case and
       the induction step)
   * - ``hol_row1x4_hop1``
     - 1x4
     - 1
     - k-induction, bitwuzla
     - 1
     - proved on the router before the link drivers in the
       ``make formal-ci`` part of a per-landing run on the RTL of commit
       7da7ef3, and on the router of commit 6b32ae1 with the invariants of this
       page, in 901 s (model 426 s) beside ``buffer_mesh2x2_hop1`` at a load
       of 10 to 14, both with yices. Proved last on the router of commit
       2811e01 with bitwuzla in 348 s of processor time (model 236 s), against
       427 s (model 205 s) with yices on the same router at a load of 14 to
       17, and with bitwuzla in 335 s in ``make formal-ci`` at a load of 3 to 9
     - 381 s (914 s in an earlier run)
   * - ``hol_mesh2x2_hop1``
     - 2x2
     - 1
     - k-induction
     - 1
     - proved, one run of ``make formal-ci`` on the register-array router. On
       the router before the link drivers one run beside the coverage run
       stopped at the earlier limit of 1,500 s in its induction step, without
       a verdict.
     - 936 s
   * - ``hol_row1x4_hop3``
     - 1x4
     - 3
     - k-induction
     - 1
     - fails on the router of commit 6b32ae1, with the ranking of three cycles
       per pick. The base case passes and the induction step fails on the
       ranking of ``progress_state`` (Not proved). With two cycles per pick it
       failed on the ranking and on ``vc_loss_bound`` in 3,292 s (model
       1,489 s).
     - 1,842 s (model 795 s)
   * - ``hol_mesh2x2_hop3``
     - 2x2
     - 3
     - k-induction
     - 1
     - no verdict on the router of commit 6b32ae1, with the ranking of two
       cycles per pick. The base case passes, and the induction step had no
       answer after 28 minutes, when the task limit stopped it. Fails. Not
       rerun with the ranking of three cycles per pick.
     - 3,601 s (model 1,648 s)
   * - ``holbmc_row1x4_hop3``
     - 1x4
     - 3
     - BMC, abc
     - 50
     - bounded at 15 on the router as it stands. Frames 0 to 14 passed in
       99 s of solving, and frame 15 had no answer after 16 minutes, when the
       run was stopped. Fails.
     - 2,485 s (model 1,411 s)
   * - ``holbmc_mesh2x2_hop3``
     - 2x2
     - 3
     - BMC, abc
     - 50
     - bounded at 14 on the router as it stands. Frames 0 to 13 passed in
       368 s of solving, and the run was stopped 7 minutes into the solving.
       Fails.
     - 1,631 s (model 1,211 s)
   * - ``claim_row1x4_hop1``
     - 1x4
     - 1
     - BMC, abc
     - 49
     - bounded at 16 on the router as it stands. Frames 0 to 15 passed in
       159 s of solving, and frame 16 had no answer after 22 minutes, when the
       run was stopped. Fails. With yices an earlier router was bounded at 5.
     - 2,692 s (model 1,164 s)
   * - ``claim_mesh2x2_hop1``
     - 2x2
     - 1
     - BMC, abc
     - 49
     - not run
     - none
   * - ``claim_row1x4_hop3``
     - 1x4
     - 3
     - BMC, abc
     - 49
     - bounded at 16 on the router as it stands. Frames 0 to 15 passed in
       149 s of solving, and frame 16 had no answer after 12 minutes, when the
       run was stopped. Fails.
     - 2,622 s (model 1,709 s)
   * - ``claim_mesh2x2_hop3``
     - 2x2
     - 3
     - BMC, abc
     - 49
     - bounded at 16 on the router as it stands. Frames 0 to 15 passed in
       64 s of solving, and frame 16 had no answer after 5 minutes, when the
       run was stopped. Fails.
     - 1,631 s (model 1,254 s)

Simulation of the concurrent forms
----------------------------------

Every property and invariant is also written as a concurrent assertion,
selected when ``FORMAL`` is not defined, except the order invariants
(``watch_buffer_state``, ``order_route_state``, ``watch_path_state``). They are
elaborated for the proofs only, because their taps and per-node loops slowed
the simulations past their time limit of 300 s. ``tb_formal_mesh`` drives the free
inputs of the same wrapper with random values for 200 runs of 300 cycles at
random load, backpressure and watch rate, with a reset between runs. After each
run it lets every node finish the packets it has started but start no new one,
returns every ejection credit and requires the watched packet to be delivered
within 400 cycles. It also requires that at least half of the runs carried a
watched packet. The four sizes and hop limits are run as the cases
``formal_sva_row1x4_hop1``, ``formal_sva_row1x4_hop3``,
``formal_sva_mesh2x2_hop1`` and ``formal_sva_mesh2x2_hop3``.

The build of the 1x4 row with a hop limit of 3 also runs the directed case
``hol_pending_candidate`` of the Router design page (Head-of-line bound),
selected with ``+case=hol_pending_candidate``. It drives fixed traffic with one
watched packet ``H``, checks that ``H`` is still waiting and that the bulk
streams have delivered flits when its credit is returned, and requires ``H`` to
be delivered within ``N(0) + 3 = 49`` cycles of that return. The concurrent
forms stay on for 120 cycles after the return. ``make formal-sva`` prints its
own ``PASS`` or ``FAIL`` line after those of the four random cases.

Each run also counts the flits that pass a router in bypass and fails when
none does with a hop limit above 1 on the row. A 2x2 mesh has no straight path
past a router, so there every setup request stops at the next router and the
bypass checks see only that. The last run, at seed 1, gave these results. It
was ``make formal-sva`` on the router of commit 6b32ae1 with the invariants of this page, and
it took 2,381 s beside other jobs. The wrapper is built with
limited unrolling and no inlining, as the mesh tests are. That build orders the
random initial values differently, so the counts differ from those of the
earlier build (196, 192, 195 and 199 of 200) on the same RTL.

.. list-table::
   :header-rows: 1

   * - Case
     - Watched packets delivered
     - Flits passed in bypass
     - Result
   * - ``formal_sva_row1x4_hop1``
     - 193 of 200
     - 0
     - pass
   * - ``formal_sva_row1x4_hop3``
     - 194 of 200
     - 20,194
     - pass
   * - ``formal_sva_mesh2x2_hop1``
     - 197 of 200
     - 0
     - pass
   * - ``formal_sva_mesh2x2_hop3``
     - 192 of 200
     - 0
     - pass
   * - ``hol_pending_candidate``
     - 1 of 1, 7 cycles after its credit
     - 0
     - pass

Registered-head FIFO
--------------------

``wp_fifo_head`` is the one FIFO whose head entry is a register. It replaced
three forms: ``wp_fifo`` with its ``REGISTERED_HEAD`` option (the read chunk
queues), the two-entry ``wp_head_fifo`` (the AR and AW queues of the read and
write tables) and ``wp_fifo_head`` before it had a flush and a count (the
width converter steering queues and the node ejection buffers). The miter
``wp_fifo_head_miter`` drives the new FIFO and one old form with the same free
inputs and asserts in every cycle that ``push_ready``, ``pop_valid`` and
``count`` are equal, and ``pop_data`` wherever ``pop_valid`` is set. It also
checks the count against the handshakes. The old form of ``wp_fifo_head`` has
no flush and no count, so its flush is held low, as at its use sites, and only
the handshake count is compared. No port behaviour differs on purpose, so the
old forms are the reference and the use sites see the same ports cycle by
cycle.

``make formal-fifo`` reads the old forms from the last commit that holds all
three (``FIFO_GOLD_REV``) with ``git show``, so it needs the history of the
clone, and it fails when that commit is missing. Reset is asserted in the
first cycle and is free after it, and so is the flush. Every task runs
k-induction at depth 2 with ``smtbmc`` and yices, so a pass is an unbounded
proof. Invariants tie the pointers and counts of each form together and
compare the entries of both forms in queue order, because the ports alone do
not fix the entries behind the head. A cover task per form reaches a full
FIFO, a refill from the tail, a refill beside a push where the depth allows
one, and a flush of a full FIFO.

.. list-table::
   :header-rows: 1

   * - Old form
     - Depths and data widths
     - Use sites covered
   * - ``wp_fifo``, ``REGISTERED_HEAD`` set
     - 2 at 96 bits, 2 to 5 at 8 bits
     - read chunk queues (depth 2, 96 bits)
   * - ``wp_head_fifo``
     - 2 at 89 bits and at 8 bits
     - AR and AW queues (depth 2, 89 bits)
   * - ``wp_fifo_head`` without flush and count
     - 4 at 18, 22 and 260 bits, 2 to 5 at 8 bits
     - steering queues (depth 4, 18 and 22 bits), ejection buffers (depth 4,
       260 bits)

``wp_head_fifo`` holds exactly two entries, so it is compared at depth 2
only. Every task passed, each in under 2 s, and the 17 tasks took 24 s one at
a time.

The concurrent forms of the FIFO rules are in ``wp_fifo_head_checker``, which
is bound into every ``wp_fifo_head`` of the initiator interface, width
converter and top-level tests.

Not proved
----------

The claim group is bounded, and no claim task reaches its required depth of 49.
With yices a BMC run of this size reached only 5 to 10 steps in 900 s. With
``abc bmc3`` and only the claim property asserted, ``claim_row1x4_hop3`` and
``claim_row1x4_hop1`` pass frames 0 to 15 in 149 s and 159 s of solving, and
frame 16 had no answer after 12 and 22 minutes. ``claim_mesh2x2_hop3`` also
stops at frame 16 (Results). The time per frame grew from seconds to minutes at
frame 15, so a longer run is not expected to reach 49. Making the group
inductive needs invariants over the round-robin pointers of the input and
output arbiters. A shorter row has not been tried. Fewer VCs would check a
weaker rule, because the other VCs of a router compete with the waiting head
for the rotation and the outputs.

The head-of-line bound is proved per VC with a hop limit of 1 only. With a hop
limit of 3 it is argued on the Router design page (Head-of-line bound) and
checked in simulation, by the random runs of the concurrent forms and by the
directed case ``hol_pending_candidate``. The bounded form
``holbmc_row1x4_hop3`` passes frames 0 to 14 in 99 s of solving, and frame 15
had no answer after 16 minutes, against a required depth of 50. On the 2x2 mesh
``holbmc_mesh2x2_hop3`` passes frames 0 to 13.

The ranking invariant of ``progress_state`` at a hop limit of 3 is written
(Induction invariants), together with the candidate and allocator state that
it needs, and the hol tasks at a hop limit of 3 were run with it on the router
of commit 6b32ae1. Neither is proved. The induction counterexamples went as
follows, and each missing invariant they showed was added:

#. With two cycles per pick and no assumed invariants, ``hol_row1x4_hop3``
   failed on a body candidate whose output VC was held with no owner, so it
   could not qualify. ``hol_mesh2x2_hop3`` failed on a candidate that named a
   position its VC did not hold, which let its claim hide the output VC from
   an aged head. Neither state is reachable. The first is excluded by
   ``router_packet_state``, which the task now assumes. The second is
   excluded by the candidate placement of ``progress_state``, which did not
   fail in the later induction steps. That shows no more than that the steps
   found another failure first, so it is not proved either.
#. With those, ``hol_row1x4_hop3`` failed on the ranking itself. In the trace an
   aged VC (east input of the west end router, VC 3, bound for the node) is the
   kept rotation pick with 41 aged losses. It is eligible only through an
   ejection credit returned in the setup cycle, while its credit count is zero
   and no return is due, so allocation does not rank it as holding its credit
   and passes it over a second time. It is taken up one cycle later and would
   lose ``T(c) + 44`` consecutive cycles in all. The trace starts with the
   pick already kept once, which can follow where another input's candidate
   takes the last credit of the output VC. This is the first case that the Router design page lists as
   assumed but not shown. The trace starts from an induction state, so it does
   not show that a run from reset reaches it with the rotation full.
   ``hol_mesh2x2_hop3`` gave no verdict within its limit.
#. The ranking now allows three cycles per pick and counts only the VCs of
   existing inputs, which fits the bound where a router has at most three
   inputs, as in both meshes here. The induction step of
   ``hol_row1x4_hop3`` still fails on the ranking, and ``vc_loss_bound`` holds
   in that step. In the trace the rotation pointer stands at an aged VC (local
   input of the west end router, VC 1, 36 aged losses) whose front flit is
   eligible only through a landing token that returns in the setup cycle.
   Allocation reads the registered token, so the VC is left out of the
   rotation, and the pick of that cycle moves the pointer past it. Three picks
   then lie ahead of it again, and no invariant over the present state can
   bound that. The bound at a hop limit of 3 needs allocation to count a
   credit or token that returns while none is due, or a rotation pointer that
   does not pass an aged eligible VC. Both are changes to the router and are
   not made here. ``hol_mesh2x2_hop3`` was not rerun with this ranking.

The second case of the Router design page (candidates of different inputs that
take the pick's last credit and lose their link in turn) was not seen in a
trace. An aged head can also be left out of the rotation in the cycle in which
another input's head candidate claims its output VC, and a pick made then can
move the pointer past it. The ranking has no term for either, so a full router
(five inputs) is not covered by it even where it proves the two meshes. The
watched-flit form of the bound is checked only in simulation.

The following are not covered at all:

* Cycles in which a flit is eligible only through the landing token. The
  watched-flit hol and claim checks count the flit as not eligible then, which
  makes them weaker. The per-VC hol check counts the token.
* An output VC claimed by a bypass grant that goes unused and is freed in its
  traversal cycle. The watched-flit hol and claim checks do not see such a
  claim, so they can count the waiting head as eligible in that cycle.
* Aging thresholds that change while a flit waits, and thresholds other than 2
  and 3.
* The latency hints, except that the hol and claim checks count a hinted cycle
  as a lost eligible cycle, as aging does.
