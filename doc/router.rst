Router design
=============

The router (``wp_router``) moves flits through a setup cycle and a traversal
cycle. In the setup cycle the allocator picks at most one flit per output and
per input, the local winner of every mesh output sends a setup request ahead of
it, and every router registers which requests it lets pass, which it stops and
which reservations that implies. In the traversal cycle a flit leaves its head
register, crosses the crossbar and up to ``HOP_LIMIT`` links through the bypass
multiplexers of the routers it passes, and is written into the input buffer of
the router where it stops. The ports are listed in the microarchitecture
specification (Router pipeline). This page describes the units behind them and
the rules that you need to verify them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wp_router_input``
     - Four VC buffers of one input port, lookahead route and planned stop,
       VC read multiplexer
   * - ``wp_router_alloc``
     - Eligibility, latency hints, aging, input and output arbitration,
       setup requests of the local winners, output VC ownership, grant
       registers
   * - ``wp_router_prio_arb``
     - Tiered round-robin arbiter used by both allocation stages
   * - ``wp_router_bypass``
     - Ranking of setup requests, bypass grants, registered expectation of
       every mesh input, hand-back of unused grants (hop limit above one only)
   * - ``wp_router_credit``
     - Credit counters per output and VC, landing tokens, landing slots and
       the credit and token returns of the inputs
   * - ``wp_router_xbar``
     - Crossbar on ``flit_t`` over the paths XY routing can take, and one
       bypass multiplexer per mesh output
   * - ``wp_mesh``
     - ``MESH_X`` by ``MESH_Y`` routers, links, credit, token, setup-request and
       hint wiring, edge tie-offs

``HOP_LIMIT`` is 4 in the default build, 3 in the proof builds and 1 in the
minimum build. With a hop limit of one no ``wp_router_bypass`` is elaborated,
the bypass multiplexers and landing tokens are left out, every mesh input
advertises four credits, and ``wp_mesh`` drives no setup-request or hint wires.
The router coordinates are the constant inputs ``router_x`` and ``router_y``.

Input unit
----------

Each VC buffer holds four flits: a head register and three slots behind it. An
arriving flit goes into the head register when the register is empty or is
being vacated with no flit waiting in the slots. Otherwise it is written into
the next free slot. The head register refills from the oldest slot at the end
of the traversal cycle in which its flit leaves. The read side is therefore a
4:1 multiplexer per input, selected by the registered VC grant, and the
traversal path is head register, VC multiplexer, crossbar, link.

The buffer head advances when the setup grant is registered. During the
traversal cycle the granted flit is still in the head register, and the
allocator is already offered the next flit of that VC from the oldest slot. A
flit that arrives in that cycle is offered in the next one. One VC can thus be
granted in every cycle.

The XY route is computed as the flit arrives. For a head flit the input unit
looks up the column and row of ``dst`` in a constant table and compares them
with the router's coordinates: east or west until the column matches, then
north or south, then local. A destination outside the mesh is sent to the
local port. The planned stop is computed beside it as the distance to the
router where the flit turns or arrives, capped at ``HOP_LIMIT`` (``hops``, 0
for the local port). Route and ``hops`` are stored with the flit, so the
allocator reads them directly in the next cycle.

A head that is not also a tail sets the held route, ``hops`` and urgency of its
VC, body flits take all three from there, and the tail clears them. This
happens for every flit seen on the input, including a flit that passes in
bypass and is not written. A body flit cut short at a router where its head
passed therefore leaves on the straight-through output. An input writes an
arriving flit unless its registered decision lets that flit pass.

Allocation
----------

A flit at the head of a VC is eligible when it holds the resource of its first
hop and, for a head flit, the output VC is not held. The resource is the
landing token of the next router's input VC when ``hops`` is above 1 and the
token is here, and a credit otherwise. A flit that plans to pass the next router
but finds no token is offered with ``hops`` of 1 if it has a credit. A body flit
always finds the output VC held by its own packet.

Allocation is separable and takes one cycle. First every input picks one of its
requesting VCs, then every output picks one of the inputs whose pick routes to
it. Both stages use the same order:

#. The rotation pick. Among all aged requests of the router, a round-robin
   pointer over the 20 input VCs picks one a cycle ahead, and the pick is
   registered. In the next cycle it ranks first if it is still an aged request.
   The pointer moves past every pick, granted or not, which keeps the
   arbitration over 20 requests out of the setup path.
#. Aged requests. Between two aged requests only the round-robin stage decides,
   so traffic class and urgency do not delay an aged flit.
#. Latency class (VC 0 and 1) before bulk class (VC 2 and 3).
#. Higher urgency (``urgency`` of the head flit, inherited by its body flits).
#. Round robin among the remaining equals. Each arbiter has its own pointer,
   which moves past the winner when the grant is final. An input pointer
   therefore moves only when its pick also wins its output.

Each arbiter ranks its requests by these tiers with pairwise comparisons made
in parallel, and the round robin then chooses among the requests that no other
request outranks.

The winner of each mesh output is the local winner. It drives ``rtr_link_ssr``
on that output in the same cycle (``hops``, VC, head, tail and aged bit) and is
granted only if the bypass control ranks it first on its link. The winner of
the local output is always granted.

When the grant is registered, the credit or token of the output VC is spent, a
head that is not a tail claims the output VC, a tail releases it, and the
input's buffer head advances. A new head can claim a released output VC in the
setup cycle after the tail's grant, while the tail is still crossing the link.
The registered grant drives the VC multiplexers, the crossbar and the returns
of the router's inputs.

Aging
-----

Every input VC has a wait counter and an aged bit. The counter counts the
cycles in which the flit at the head of the VC was eligible and was not
granted. A cycle in which a latency hint kept the flit out of allocation counts
as lost. Cycles without a credit or token, or with the output VC held by
another packet, do not count, so bulk flits held back by credits do not age.
The aged bit is set at the end of the cycle in which the counter reaches the
class threshold and the flit loses again, which is the cycle of its ``T + 1``-th
loss, where ``T`` is ``regs_rtr_cfg.aging_threshold[class]``. Counter and aged
bit clear when the flit is granted.

Head-of-line bound
------------------

Let ``T(c)`` be the aging threshold of class ``c``, ``P = 5`` the number of
input ports and ``V = 4`` the number of VCs per input. A flit at the head of its
VC is eligible in a cycle when it has the resource of its first hop (a credit,
or with a hop limit above one the landing token where its planned stop lies
beyond the next router) and its output VC is free or held by its own packet.
A cycle in which a latency hint keeps a bulk flit out of local allocation still
counts as eligible, because aging counts it. A lost cycle is an eligible cycle
without a grant.

**Unbroken eligibility.** A flit that is eligible in ``N(c)`` consecutive
cycles is granted in one of them, with

.. math::

   N(c) = T(c) + 2 + P \cdot V = T(c) + 22

so it loses at most ``T(c) + 21`` consecutive eligible cycles. The bound is
``T(0) + 22`` cycles for the latency class and ``T(1) + 22`` cycles for the bulk
class.

The bound follows from three steps. After ``T(c) + 1`` lost cycles the flit is
aged. The pick registered in its first aged cycle was made without it and can
move the pointer past it, which costs one cycle. From then on every pick is
made while the flit is an aged request, so the pick lies between the pointer
and the flit, and the pointer moves past one input VC per cycle. A pick that is
still an aged request is granted, because it is the only request of the top
tier at its input and at its output, and an aged local candidate wins the
distance arbitration against every setup request, aged or not. The flit is
therefore picked, and granted, within ``P · V`` further eligible cycles.

**Body flits.** A body flit keeps its eligibility from its first cycle with a
credit until it is granted, because only its own packet spends the credits of
its held output VC. Its bound is therefore ``N(c)`` counted from that cycle,
however long the credit takes to come back.

**Lost claims.** A head flit can lose its eligibility to another packet. The
output VC is claimed by the head of another packet that is not also its tail
(from this router or, with a hop limit above one, by a passing head), or a
flit of another packet takes the last credit or the landing token of the output
VC. Either is a lost claim. The head is then not eligible until that packet's
tail has been granted or a credit comes back, and the count of consecutive
cycles above starts again.

Aging does not start again. The wait counter counts every lost cycle of the
head, consecutive or not, and is cleared only by a grant, so the head is aged
after ``T(c) + 1`` lost cycles in all. How many further claims an aged head can
lose is not established. The checker and ``make formal`` test a limit of

.. math::

   C = P - 1 = 4

further lost claims, one to each other input, between which the bound of
unbroken eligibility applies. No run has broken it, but the runs are bounded
and short of the depth the case needs, and grants to other VCs of the same
output can move the output arbiter's pointer past the waiting head's input
between claims. Until it is proved, a head that keeps losing its output VC
claim is bounded only by aging, and the known issues of the README list it.

The bound assumes the following:

* The threshold does not decrease while the flit waits. The checker uses the
  largest threshold seen during the wait.
* A window of unbroken eligibility ends at the first cycle in which the flit is
  not eligible, and the next window starts from zero. A gap after aging lets
  the rotation pointer pass the flit.
* Cycles in which the flit has no credit, or its output VC is held by another
  packet, are not lost cycles and do not count toward ``N(c)`` or ``C``. Their
  length depends on the downstream routers and nodes and is not bounded here.

Bypass control
--------------

The bypass control implements the bypass rules of the Murphi models document
(Bypass rules). A mesh input ``i`` and the mesh output on the opposite side
form one straight path. On that path the router sees its own local winner at
distance 0 and the setup requests of the ``HOP_LIMIT`` routers upstream,
``link_rtr_ssr[i][d-1]`` from distance ``d``.

.. list-table::
   :header-rows: 1

   * - Link
     - Candidates
   * - Outgoing link
     - the local winner, and every request from distance ``d`` below
       ``HOP_LIMIT`` with ``hops`` above ``d``
   * - Incoming link
     - every request from distance ``d`` with ``hops`` of at least ``d``

Both lists are ranked by one fixed order: aged requests first, then the
nearest. The sender and the receiver of a link therefore compute the same top
request for it.

* If the top request of the outgoing link is the local winner, the local
  winner is granted.
* If it is a request from distance ``d``, it passes when it is also the top
  request of the incoming link, this input's buffer of its VC is empty, no flit
  of that VC is expected to be written here in this cycle, the router holds a
  credit for the output VC (``hops`` is ``d + 1``) or the landing token (``hops``
  above ``d + 1``), and the output VC is free for a head or held by this input
  for a body flit. Otherwise the outgoing link stays idle for the cycle.
* The top request of the incoming link is expected. It is written if it stops
  here (``hops`` equals ``d``) and cut short onto the landing slot if it was
  meant to pass but is not let through.

The router registers the decision of each input: whether a flit is expected,
its VC, head and tail bits, and whether it passes or is cut short. In the
traversal cycle a passing flit is switched from the input link straight to the
opposite output by that output's bypass multiplexer, and the input unit does
not write it. A link that an upstream router left idle simply carries no flit.

Every reservation of a bypass grant is made at registration: the credit or
token is spent and a head that is not a tail claims the output VC. In the
traversal cycle the router checks whether the flit arrived.

.. list-table::
   :header-rows: 1

   * - Traversal event
     - Action
   * - Passing flit arrives
     - a tail that is not a head releases the output VC
   * - Passing flit does not arrive
     - the credit is handed back, or the token unless it came straight back
       in this cycle, and a claimed output VC is released
   * - Cut-short flit arrives
     - the landing slot of its VC is taken

Landing slots
-------------

Of the four slots of a VC on a mesh input, three are advertised as credits and
one as the landing token. The sender keeps the token as one bit per output and
VC, reset to 1. The receiver keeps one bit per input and VC that marks the
landing slot in use.

The returns of a mesh input are registered at the setup decision. A slot freed
by a grant from this input's buffer returns the token if the landing slot is in
use, which frees it, and a credit otherwise. A passing grant returns the token
that the flit came with, which is the straight-back return. Both run on
``rtr_link_token`` as one-cycle pulses from flops, and the sender counts a
pulse in the cycle it arrives.

A flit cut short in the traversal cycle that ends with the registration of a
grant counts as landed, so the slot that this grant frees refills the landing
reserve. A straight-back return can arrive for a request that the sender did
not send. That happens only while the sender holds the token, so it is
absorbed.

Latency hints
-------------

Every mesh output drives ``rtr_link_hint`` in the setup cycle from the eligible
latency-class flits (VC 0 and 1) that route to it, with the largest ``hops``
among them. A router ``d`` hops downstream registers a hint with ``d`` below
its ``hops`` and, in the next cycle, keeps non-aged bulk flits out of local
allocation for the output in the same direction. A waiting latency flit is
thus protected from its second setup attempt on. Hints change only which flit
a router offers, never how setup requests are ranked.

Credits
-------

``wp_router_credit`` keeps one counter per output and VC. It resets to
``mesh_credits(HOP_LIMIT)`` toward a mesh neighbour and to ``EJECT_DEPTH``
toward the local output. A credit pulse on ``link_rtr_credit`` is counted in
the cycle it arrives, and the allocator and the bypass control see the combined
value in that cycle's setup. The counter spends when a local or bypass grant is
registered, and an unused bypass grant hands its credit back at the end of the
traversal cycle.

The credit returns of the router's own inputs are registered with the setup
grant, one pulse per freed slot in the traversal cycle in which the flit leaves
its buffer. The credit loop closes in three cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Upstream router
     - Downstream router
   * - 1
     - setup grants the flit, credit spent at the end
     -
   * - 2
     - traversal
     - flit written into the input buffer at the end
   * - 3
     -
     - setup grants the flit, registered at the end
   * - 4
     - credit pulse counted, usable in this setup
     - traversal, credit pulse on ``rtr_link_credit``

Three credits therefore carry one flit per cycle on one VC, and four credits
(hop limit one) leave one cycle of slack. A landing token that comes straight
back is usable in the setup cycle after the one that spent it. Edge links of
the mesh are tied off with no flit, credit or token, and XY routing never
selects them.

Checker
-------

``wp_router_checker`` is bound into every ``wp_router``. It rebuilds the
buffer occupancy, the landing slots, the lent credits and tokens and the packet
state of every port from the router's ports, and compares them with the
router's own view. The candidates offered by the input units, the spends, the
registered grants and decisions, the credit counters, token bits and landing
bits are read from inside the router.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Outputs known
     - ``valid`` of every output link and every credit return is never X or Z
       after reset
   * - One grant per port
     - at most one VC per input and one input per output is granted, an input
       is granted exactly when a crossbar output selects it, and a flit sent
       from a buffer carries the granted VC
   * - No write into a full buffer
     - a written flit finds fewer than ``VC_DEPTH`` flits in its VC after the
       slot freed in the same cycle, and no slot is returned for an empty VC
   * - No flit without a reservation
     - a flit leaves only on a registered credit or token grant of its output
       VC, and no credit returns that was not lent
   * - Credit counters
     - counter, lent credits and the grant in traversal add up to the
       advertised count, and a credit is never spent at zero
   * - Landing tokens
     - token bit, lent token and the token grant in traversal add up to one,
       and a token is spent only while held
   * - Landing slots
     - a cut-short flit finds the landing slot free, a flit written on a credit
       finds fewer than ``mesh_credits`` slots taken outside the landing slot,
       a credit is returned only while the landing slot is free, and a token
       refill only while it is in use
   * - Bypass agreement
     - a flit on a mesh input is the one that the registered decision expects
       (VC, head and tail), nothing arrives where nothing is expected, and a
       passing flit leaves unchanged on the opposite output
   * - Contiguous packets
     - on every input and output VC a head arrives only after the previous tail,
       and the body flits of a packet leave from the input that sent its head
       or in bypass from that input
   * - Eligible grants
     - a VC is granted only in a cycle in which it was eligible
   * - Head-of-line bound
     - a flit loses at most ``T(c) + 21`` consecutive eligible cycles

Cover points record an aged request from farther upstream that outranks a
non-aged local winner, a bypass grant left unused, a flit cut short onto the
landing slot, onto the last free slot, and a body flit cut short where its head
passed.

The checker sees one router, so the conservation of a whole link (sender's
credits and token, flits in flight and the receiver's buffer) is checked from
its two ends separately.

Timing
------

``make synth-router`` synthesizes and times the router block, and ``make
synth-bypass`` times the bypass paths of a row of routers with link wires at
the node pitch. The synthesis document gives the method and the budgets. The
figures below were taken on the synthesized netlist at the ASAP7 slow corner
and 2,222 ps, without placement or sizing, before the allocator's selects were
rewritten as AND-OR trees.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - Setup: landing token input, local allocation, setup request output
     - -1,222 ps
   * - Flop to flop: VC slot pointer, route, input and output arbitration,
       credit spend, credit counter
     - -614 ps
   * - Setup across three links: local allocation, setup-request wires, distance
       arbitration, decision register
     - -1,682 ps
   * - Traversal across four links of 379 um: head register, crossbar, three
       bypass multiplexers, buffer write
     - -846 ps

The router misses the network clock on both new paths. Local allocation alone
takes most of the cycle, and it must finish early enough to drive the setup
request across the links in the same cycle. Meeting the clock needs a change of
the pipeline, such as setup requests computed from the previous cycle's state
or fewer allocation tiers on the setup path, and the feedthrough of a bypassed
router (336 ps through one multiplexer into the link) needs a stronger driver.
