Router design
=============

The router (``wp_router``) moves flits through a setup cycle and a traversal
cycle. With a hop limit above one, allocation runs one cycle ahead of setup: in
every cycle the router allocates the candidates of the next cycle, qualifies
and ranks the candidates of this cycle, and moves the flits granted in the
cycle before. The qualified candidate of every mesh output sends a setup
request ahead of its flit, and every router registers which requests it lets
pass, which it stops and which reservations that implies. In the traversal
cycle a flit leaves its head register, crosses the crossbar and up to
``HOP_LIMIT`` links through the bypass multiplexers of the routers it passes,
and is written into the input buffer of the router where it stops. The ports
are listed in the microarchitecture specification (Router pipeline). This page
describes the units behind them and the rules that you need to verify them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wp_router_input``
     - Four VC buffers of one input port, route and planned stop, front flit
       and the flit allocation sees next, VC read multiplexer
   * - ``wp_router_alloc``
     - Input and output arbitration, rotation pick, and with a hop limit above
       one the view of the next cycle and the candidate register
   * - ``wp_router_setup``
     - Qualification, setup requests and hints of the candidates, grants,
       output VC ownership, aging, grant registers
   * - ``wp_router_prio_arb``
     - Tiered round-robin arbiter used by both allocation stages
   * - ``wp_router_bypass``
     - Ranking of setup requests, bypass grants, registered expectation and
       plan of every mesh input, hand-back of unused grants (hop limit above
       one only)
   * - ``wp_router_credit``
     - Credit counters per output and VC, landing tokens, spend history,
       landing slots and the credit and token returns of the inputs
   * - ``wp_router_xbar``
     - Crossbar on ``flit_t`` over the paths XY routing can take, and one
       bypass multiplexer per mesh output
   * - ``wp_mesh``
     - ``MESH_X`` by ``MESH_Y`` routers, links, credit, token, setup-request and
       hint wiring, edge tie-offs

``HOP_LIMIT`` is 4 in the default build, 3 in the proof builds and 1 in the
minimum build. With a hop limit of one no ``wp_router_bypass`` is elaborated,
allocation runs in the setup cycle itself, there is no candidate register, the
bypass multiplexers and landing tokens are left out, every mesh input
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

The head register and the three slots of a VC are the four entries of one
register array (``wp_reg_array``). The head register is entry 0 and slot ``s``
is entry ``s + 1``. The array has one write enable per entry and presents every
entry at its output, so the slot and VC multiplexers stay in the input unit and
the array adds nothing to the read path. The stored copy of a flit leaves out
its VC field, which the read side fills in from the buffer index. In
simulation the array is made of flops with enables. In ASAP7 synthesis a
platform version takes its place and clocks every entry through an integrated
clock gate, because the library has no flop with an enable (Synthesis and
timing).

The buffer head advances when the setup grant is registered. During the
traversal cycle the granted flit is still in the head register, and the front
flit of the VC is the oldest slot. Every VC counts the flits it has given up,
modulo four, and that count names the position of its front flit. A candidate
records the position of its flit, so qualification can tell whether the flit
is still at the front.

Every stored flit carries its plan: the output it takes (``route``), the links
to its planned stop (``hops``, 0 for the local port), its urgency and the
column and row of its destination. The planned stop is the nearest of the
router where XY routing turns, the destination router and the hop limit. On
the local input, and on every input in the minimum build, the plan of a head
is computed as it arrives from ``dst`` and a constant table of node
coordinates. A destination outside the mesh is sent to the local port. On a
mesh input with bypass the plan of a head is taken from the registered bypass
decision (Bypass control), so the write path holds no route logic. Beside the
plan, every stored flit carries the injection time of its packet
(``inject_time`` of the head flit, ``TIME_W`` bits), which allocation reads
from the buffer.

A head that is not also a tail sets the held plan and injection time of its
VC, body flits take them from there, and the tail clears them. This happens for every flit seen on the
input, including a flit that passes in bypass and is not written. A body flit
cut short at a router where its head passed therefore leaves on the
straight-through output with the planned stop of its head. A head that was
expected but did not arrive changes nothing. An input writes an arriving flit
unless its registered decision lets that flit pass.

Allocation
----------

With a hop limit above one, allocation in cycle ``t`` picks the candidates of
cycle ``t + 1`` and registers them. It sees every input VC and output VC as it
will be at the start of ``t + 1`` if each candidate of cycle ``t`` is granted.

* The flit offered by a VC is its oldest flit other than its own candidate of
  cycle ``t``. Behind the last stored flit comes the flit that the registered
  bypass decision writes into the VC at the end of cycle ``t``, with its plan
  from the decision (head) or the held plan (body). This landing flit has no
  injection time in that allocation, because its head reaches the link only
  late in the cycle, and it ranks as injected after every flit that has one.
  A flit offered behind its own candidate starts without the aged bit.
* Credits are the registered counters less the spend of the candidate of
  cycle ``t``, and a landing token is held when it is registered and that
  candidate does not take it. Returns that arrive in cycle ``t`` are left to
  qualification.
* An output VC is held as it will be after the candidate: a head claims it and
  a tail releases it. A head is offered only where its output VC is free.
* A VC offers the flit behind its candidate only when the candidate is its
  front flit.
* The spend, claim and release of a candidate apply only when it is the front
  flit of its VC and finds its output VC as qualification needs it (free for a
  head, held by the candidate's input for a body). Any other candidate cannot
  qualify, and the registered counters, token and owner stand. Counting the
  spend of such a candidate would rank a flit that holds the same credit as
  pending for as long as such candidates follow each other, and counting its
  claim or release would keep the view of its output VC alternating between
  claimed and free, so the body flit of the packet that really holds the VC
  would never be offered.
* Where a latency hint was registered in the cycle before for an output, its
  non-aged bulk flits are not offered.

A flit that has no credit or token in this view is still offered, because a
return can arrive in its setup cycle (resource pending). It ranks with the
flits that hold their resource when its output VC spent a credit or token two
cycles before, because that return is due in its setup cycle on an unloaded
link. Otherwise it ranks below every other flit. A stream on one VC therefore
keeps one flit per cycle on three credits.

Allocation is separable. First every input picks one of its offered VCs, then
every output picks one of the inputs whose pick routes to it. Both stages use
the same order:

#. Resources. A flit that holds its resource, or whose return is due, ranks
   above a pending one.
#. The rotation pick. Among the aged offered flits that hold or are due, a
   round-robin pointer over the 20 input VCs picks one a cycle ahead, and the
   pick is registered. In the next cycle it ranks first if it is still such a
   flit.
#. Aged flits. Between two aged flits only the round-robin stage decides, so
   traffic class, urgency and injection time do not delay an aged flit.
#. Latency class (VC 0 and 1) before bulk class (VC 2 and 3).
#. Higher urgency (``urgency`` of the head flit, inherited by its body flits).
#. Earlier injection (``inject_time`` of the head flit, inherited by its body
   flits like urgency). Times wrap, so time ``A`` counts as earlier than ``B``
   when ``B - A``, taken on ``TIME_W`` (16) bits, is not zero and its top bit
   is 0. A landing flit without a time ranks after every flit that has one,
   and two landing flits are equal. Where three or more times spread over
   more than half the range leave no request on this tier, it is skipped.
#. Round robin among the remaining equals. Each arbiter has its own pointer,
   which moves past its winner when the winner becomes a candidate. An input
   pointer therefore moves only when its pick also wins its output.

The rotation pointer moves past the pick when the pick becomes a candidate, or
when the pick is no longer an aged front flit that holds its resources and
output VC. A pick that allocation could not offer, for example because the
candidate beside it claims the same output VC, keeps its turn.

Allocation orders every pair of offered flits by these tiers once, before
either stage. One subtraction per pair gives the order of the two injection
times in both directions, and the other tiers are compared beside it. An input
arbiter uses the pairs within its own port. An output arbiter uses the pair
order of the flits that two inputs picked, selected by the input picks, so no
comparison follows a pick. The round robin then chooses among the requests
that no other request outranks. The injection times are read from the buffer
entries and the held registers, never from an input link, so the time
comparison adds no path from a port input. The bypass ranking of setup requests ignores
urgency and injection time. The winner of every output is registered as its candidate
with its input, VC, position, head and tail bits, aged bit and plan.

**Qualification.** In the setup cycle a candidate qualifies when all of the
following hold:

* its VC's front flit is at the position the candidate names, so a candidate
  behind one that was not granted, and a landing flit that did not arrive,
  fail,
* it holds a credit of its output VC (registered count or a return arriving
  now), or the landing token when its ``hops`` exceed 1,
* a head finds the output VC free, and a body flit finds it held by its own
  input.

A qualified candidate on a mesh output drives ``rtr_link_ssr`` with its
``hops``, VC, head and tail bits, aged bit, urgency and destination. Without
the token but with a credit it is sent with ``hops`` of 1. It is granted when
the bypass control ranks it first on its link. A qualified candidate of the
local output is always granted. A candidate that does not qualify sends
nothing and the output is left to the passing requests of that cycle. A
candidate that is not granted costs its VC two setup cycles, because the flit
behind it was offered in its place and fails qualification.

**Grant registration.** When the grant is registered, the credit or token of
the output VC is spent, a head that is not a tail claims the output VC for its
input, a tail releases it, and the input's buffer head advances. A new head
can claim a released output VC in the setup cycle after the tail's grant, while
the tail is still crossing the link. The registered grant drives the VC
multiplexers, the crossbar and the returns of the router's inputs. Every
reservation is made here, never at allocation, so speculation cannot spend a
resource twice.

**Minimum build.** With a hop limit of one the same arbiters run in the setup
cycle on the front flits, offer only flits that hold their credit (including a
return that arrives now) and their output VC, and every winner is granted.

Aging
-----

Every input VC has a wait counter and an aged bit. The counter counts the setup
cycles in which the front flit of the VC held its credit or token and its
output VC (from the registered state and the returns of that cycle) and was not
granted, whatever the reason: it was not a candidate because a hint or
another flit kept it out, did not qualify or was outranked. Cycles without a credit or token, or with the
output VC held by another packet, do not count, so bulk flits held back by
credits do not age. The aged bit is set at the end of the cycle in which the
counter reaches the class threshold and the flit loses again, which is the
cycle of its ``T + 1``-th loss, where ``T`` is
``regs_rtr_cfg.aging_threshold[class]``. Counter and aged bit clear when the
flit is granted. A threshold write acts on the counter comparison in the
cycle it is presented.

Head-of-line bound
------------------

Let ``T(c)`` be the aging threshold of class ``c``, ``P = 5`` the number of
input ports and ``V = 4`` the number of VCs per input. A flit at the front of
its VC is eligible in a setup cycle when it holds the resource of its first hop
(a credit, or with a hop limit above one the landing token where its planned
stop lies beyond the next router, counting the returns of that cycle) and its
output VC is free or held by its own packet. A cycle in which a latency hint
keeps a bulk flit out still counts as eligible. A lost cycle is an eligible
cycle without a grant.

**Unbroken eligibility.** A flit that is eligible in ``N(c)`` consecutive
cycles is granted in one of them, with

.. math::

   N(c) = T(c) + 2 + 2 \cdot (P \cdot V + 1) = T(c) + 44

so it loses at most ``T(c) + 43`` consecutive eligible cycles. In the minimum
build allocation runs in the setup cycle and the bound of one pick per cycle
applies:

.. math::

   N(c) = T(c) + 1 + (P \cdot V + 1) = T(c) + 22

so it loses at most ``T(c) + 21`` consecutive eligible cycles. The proof
checkers test ``T(c) + 21`` lost cycles with a hop limit of 1 and ``T(c) + 43``
with a hop limit above 1.

The bound follows from these steps:

#. After ``T(c) + 1`` lost cycles the flit is aged.
#. The candidate of its first aged setup cycle was allocated in the cycle
   before, and the rotation pick in use then was made without it. This costs
   the extra cycle that allocation runs ahead.
#. From then on every pick is made while the flit is an aged offered flit, so
   each new pick lies between the pointer and the flit, and at most
   ``P · V - 1`` other picks come before its own. A pick stays in use for at
   most two allocation cycles. A pick blocked by the claim of the candidate
   beside it is offered in the next one, because that candidate's output VC
   is then either held by a granted head or free again. A pick that holds its
   credit or token is offered as holding it, because only a candidate that is
   the front flit of its VC and finds its output VC as it needs takes a credit
   or token in the allocation view. Such a candidate qualifies. If it takes the
   last credit or the token of the pick's output VC and is granted, the pick
   has lost a claim. If it loses its link instead, it is a candidate that is
   not granted, and the flit behind it, which takes nothing, is offered in its
   place.
#. A pick that is offered ranks first at its input and at its output and
   becomes a candidate. It is the front flit of its VC, because a flit offered
   behind its own candidate starts without the aged bit. It qualifies, because
   it is eligible, and it is granted, because an aged local request at
   distance 0 wins the distance ranking against every setup request, aged or
   not.

Each of the ``P · V + 1`` picks from the first aged cycle on therefore costs at
most two cycles, which is the two-cycle cost of a candidate that is not
granted.

In the minimum build the rotation pick of every cycle is made from the front
flits of that cycle and registered. Every lost cycle of an aged flit moves the
rotation pointer at least one request nearer to it, or makes it the registered
pick, and a registered pick that is still an aged eligible front flit ranks
first at its input and its output and is granted. After the ``T(c) + 1`` lost
cycles that age it, the flit therefore loses at most ``P · V = 20`` more.

**What is proved.** With a hop limit of 1 the bound of ``T(c) + 21`` lost
cycles is proved by induction for every input VC of every router of the 1x4
row and the 2x2 mesh. The invariants and run times are given in the formal proofs
document (Formal proofs of the router rules, Results). With a hop limit above 1
the bound of ``T(c) + 43`` is argued above and checked in simulation, by the
random runs of the concurrent forms and by the directed case
``hol_pending_candidate`` (Formal proofs of the router rules, Simulation of the
concurrent forms). It is not proved. The hol tasks with a hop limit of 3 have
no invariants for the allocation pipeline (the candidate register, the kept
rotation pick and the qualification of every candidate), and their induction
step fails.

The directed case runs on the 1x4 row with a hop limit of 3 and checks the
front condition of allocation at router 1. Cycles are counted from the end of
reset, and every packet is a single flit.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Traffic
   * - 1 to 23
     - Nodes 0, 1 and 2 each send four packets to themselves on VC 0 and do
       not pop them. Node 1 then sends three packets on VC 0 to node 0 and
       three to node 2, which stay in the next router, so router 1 has no VC 0
       credit toward either neighbour.
   * - 24
     - Head ``H`` (VC 0, node 1 to node 1) waits at the local input of
       router 1 without a credit.
   * - 36 to 39
     - Node 0 sends ``A1`` (to node 2) and ``A2`` (to node 1), and node 2
       sends ``B1`` (to node 0) and ``B2`` (to node 1), all on VC 0. ``A1``
       and ``B1`` are cut short at router 1, so its west input holds ``A1``
       ahead of ``A2`` and its east input ``B1`` ahead of ``B2``.
   * - 53 on
     - Node 1 sends bulk packets on VC 2 to node 0 and on VC 3 to node 2 in
       turn, and nodes 0 and 2 pop them at once.
   * - 81
     - Node 1 pops one VC 0 flit. From cycle 82 ``H`` holds one credit and a
       free output VC, so it is eligible in every cycle.

From cycle 55 the candidates of router 1 repeat every two cycles:

.. list-table::
   :header-rows: 1

   * - Output
     - Odd cycle
     - Even cycle
   * - East
     - ``A1``, no credit, not qualified
     - VC 3 flit, granted
   * - West
     - VC 2 flit, granted
     - ``B1``, no credit, not qualified
   * - Local
     - ``B2``, behind ``B1``, not qualified
     - ``A2``, behind ``A1``, not qualified

The local candidates stand behind another flit and take nothing, so ``H``
ranks as holding its credit. ``H`` must be delivered within ``N(0) + 3 = 49``
cycles of the pop, which adds the credit return, the traversal cycle and the
ejection count to the bound. If allocation counted the spend of these candidates,
``H`` would rank as pending below the bulk flit that holds its credit at the
same input, never enter the rotation request and lose for as long as the bulk
traffic goes on. Its 46th lost cycle, in cycle 127, would exceed
``T(0) + 43 = 45``.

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
after ``T(c) + 1`` lost cycles in all.

With a hop limit above 1, passing packets cannot take a claim from an aged
head. While an aged head is the front flit of an input VC, no head routed to
the same output VC passes the router (Bypass control). Such a head, including a
single-flit packet, is cut short onto its landing slot and takes neither the
output VC nor a credit nor the landing token. Only the flits of the router
itself then compete with the aged head, in allocation, where aged flits rank
first. A passing body flit moves only while its own packet holds the output VC,
and the aged head is not eligible then. A passing head can still take the claim
in the setup cycle of the ``T(c) + 1``-th loss, because the aged bit is
registered at the end of that cycle, and that claim counts as one before aging.
Note that the stop does not look at credits, so passing heads also land while
the aged head waits for a credit. They need the same credit downstream, so this
costs throughput only while a head is aged.

From the first aged cycle on, a head can therefore lose claims only to the
heads of other inputs of its own router, through allocation, at every hop
limit. The checkers and ``make formal`` test a limit of

.. math::

   C = P - 1 = 4

further lost claims, one to each other input, between which the bound of
unbroken eligibility applies. This limit is tested, not proved, because the
bounded proofs stop far short of the depth that aging and four lost claims
need. The router testbench streams packets past the router on the output
VC of a waiting head from the node, from every distance that can pass it, at
hop limits 4 and 3. In ``router_claim_stream`` the packets have two flits and
each head follows the previous tail after one idle cycle, so it finds the
output VC free in the setup cycle after the tail. In
``router_single_flit_pass`` the packets have one flit, the credits of the
output VC come back one at a time, and a packet is requested in exactly the
cycles in which one comes back. In both cases the head loses no claim after
aging and at most ``T(c) + 1`` before it. Without the stop it lost 32 or 33
claims after aging and was granted only when the stream ended.

The bound assumes the following:

* The threshold does not decrease while the flit waits. The checker uses the
  largest threshold seen during the wait.
* A window of unbroken eligibility ends at the first cycle in which the flit is
  not eligible, and the next window starts from zero. A gap after aging lets
  the rotation pointer pass the flit.
* Cycles in which the flit has no credit, or its output VC is held by another
  packet, are not lost cycles and do not count toward ``N(c)`` or ``C``. Their
  length depends on the downstream routers and nodes and is not bounded here.
* A pick whose resource is pending with no return due is not offered in a
  cycle in which a return then arrives. Such a pick keeps its turn, but step 3
  does not count the extra cycles, and the bound is not proved for it.
* A candidate that takes the pick's last credit or token in the allocation
  view and then loses its link to an aged passing request costs the pick an
  allocation cycle. Step 3 counts it as a candidate that is not granted, and
  it is not shown that such candidates of different inputs cannot follow each
  other.

Bypass control
--------------

The bypass control implements the bypass rules of the Murphi models document
(Bypass rules), with the qualified candidate as the local winner. A mesh input
``i`` and the mesh output on the opposite side form one straight path. On that
path the router sees its own qualified candidate at distance 0 and the setup
requests of the ``HOP_LIMIT`` routers upstream, ``link_rtr_ssr[i][d-1]`` from
distance ``d``.

.. list-table::
   :header-rows: 1

   * - Link
     - Candidates
   * - Outgoing link
     - the qualified candidate, and every request from distance ``d`` below
       ``HOP_LIMIT`` with ``hops`` above ``d``
   * - Incoming link
     - every request from distance ``d`` with ``hops`` of at least ``d``

Both lists are ranked by one fixed order: aged requests first, then the
nearest. The aged bit is the one registered with the candidate, so the sender
and the receiver of a link compute the same top request for it.

* If the top request of the outgoing link is the local candidate, it is
  granted.
* If it is a request from distance ``d``, it passes when it is also the top
  request of the incoming link, this input's buffer of its VC is empty, no flit
  of that VC is expected to be written here in this cycle, the router holds a
  credit for the output VC (``hops`` is ``d + 1``) or the landing token (``hops``
  above ``d + 1``), and the output VC is free for a head or held by this input
  for a body flit. A head also stops when an aged head at the front of one of
  the router's input VCs is routed to the same output VC (Head-of-line bound,
  Lost claims). Otherwise the outgoing link stays idle for the cycle.
* The top request of the incoming link is expected. It is written if it stops
  here (``hops`` equals ``d``) and cut short onto the landing slot if it was
  meant to pass but is not let through.

The router marks every mesh output VC that an aged head waits for from the
aged bits and the front flits of its input VCs. An aged VC was not granted in
the cycle before, so its front flit is the head register. The mark is combined
with the held bit of each output VC before the request's VC selects it, so the
setup-request path gains no gate level.

In parallel with the ranking, the router computes the plan at this router of
every request on a mesh input from its ``dst_x``, ``dst_y`` and urgency, and
the ranking selects the plan of the top request. The router registers the
decision of each input: whether a flit is expected, its VC, head and tail bits,
whether it passes or is cut short, and that plan. The input unit writes a
landing head with the registered plan and offers the landing flit to the
allocation of its traversal cycle. A passing head sets the held plan of its
input VC from it, which is the straight-through output and the planned stop
at this router. In the traversal cycle a passing flit is switched from the
input link straight to the opposite output by that output's bypass
multiplexer. A link that an upstream router left idle simply carries no flit.

Every reservation of a bypass grant is made at registration: the credit or
token is spent and a head that is not a tail claims the output VC for the
input it passes from. In the traversal cycle the router checks whether the
flit arrived.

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

A registered latency-class candidate (VC 0 or 1) of a mesh output drives
``rtr_link_hint`` on that output in its setup cycle, with the ``hops`` of its
plan, straight from the candidate register. A candidate that then fails
qualification still hints. A router ``d`` hops downstream registers a hint with
``d`` below its ``hops``. In the next cycle it leaves the non-aged bulk flits
of its output in the same direction out of that cycle's allocation, so no such
flit is its candidate in the setup cycle after. A bulk candidate that was
already picked still qualifies: withdrawing it at setup would waste the only
pick of its input and output and make the flit behind it fail the front check
in the next cycle, and measured on uniform traffic that cost more throughput
than the hint saved. Hints change only which flit a router offers, never how
setup requests are ranked.

Credits
-------

``wp_router_credit`` keeps one counter per output and VC. It resets to
``mesh_credits(HOP_LIMIT)`` toward a mesh neighbour and to ``EJECT_DEPTH``
toward the local output. A credit pulse on ``link_rtr_credit`` is counted in
the cycle it arrives by qualification and the bypass control, and by
allocation from the next cycle on. The counter spends when a local or bypass
grant is registered, and an unused bypass grant hands its credit back at the
end of the traversal cycle. A two-stage history per output VC records which
spent a credit or token, for the resource-pending rank of allocation.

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
     - flit written into the input buffer at the end, allocated as a landing
       flit
   * - 3
     - allocation offers the next flit as pending with its return due
     - setup grants the flit, registered at the end
   * - 4
     - credit pulse counted, the candidate qualifies on it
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
router's own view. The front flits of the input units, the candidates and
their qualification, the spends, the registered grants and decisions, the
credit counters, token bits and landing bits are read from inside the router.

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
   * - One spend per output
     - a setup decision spends at most one credit or token per output, and
       never one for a local and one for a passing flit
   * - Qualified candidates
     - a qualified candidate is the front flit of its VC (position, head, tail
       and route) and holds its credit or token and its output VC
   * - Candidate marks
     - the VCs that allocation marks as holding their own candidate at the
       front are exactly those that the candidate register and the front flits
       of the input units give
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
     - a flit loses at most ``T(c) + 43`` consecutive eligible cycles
   * - Aged heads
     - a VC is never aged while its grant is in traversal, and no head passes
       while an aged head at the front of an input VC waits for its output VC

Cover points record an aged request from farther upstream that outranks a
non-aged local candidate, a bypass grant left unused, a flit cut short onto the
landing slot, onto the last free slot, a body flit cut short where its head
passed, a head cut short while an aged head waits for its output VC, and a
candidate that fails qualification.

The checker sees one router, so the conservation of a whole link (sender's
credits and token, flits in flight and the receiver's buffer) is checked from
its two ends separately.

Pipeline for the network clock
------------------------------

This section is the planned pipeline for 2,222 ps at the ASAP7 slow corner.
Only its link drivers and the router constraints (step 2 of RTL changes) are
in the RTL, which still works as the sections above describe. Steps 3 to 5
were built twice, and neither build is in the RTL. The first missed the
uniform figure and the clock (First build). The second came closer to the clock
but still missed it, missed the uniform figure by the same 0.002, and part of
its cases were not run on its last commit (Second build). Both builds depart from the plan where
each section says: eligibility counts the returns of the setup cycle, the
front condition reads the grant of the candidate's own input, and the select
copies of the grant register and the circular buffers are not built. The plan
keeps two cycles per stop, the tiers of local allocation, the one static
distance order of the bypass, landing slots and every rule of credits and
aging. It changes where each decision is formed. Allocation reads only
registers and compares no injection times, because the order of every pair of
offered flits is registered one cycle before. The dynamic tiers enter the
arbiters as request masks. Setup requests leave from the candidate register
and are qualified in the setup cycle from registers and the returns of that
cycle.

Stages
~~~~~~

In every cycle ``t`` a router allocates the candidates of ``t + 1`` (A), sends,
ranks and grants the setup requests of the candidates of ``t`` (S), and moves
the flits granted in ``t - 1`` (T). A landing flit is allocated in its
traversal cycle, as now.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Registered at the end of the cycle
   * - A
     - Select each VC's offer from ``front_q``, ``next_q`` or the landing
       flit, form the view, mask the tiers, pick one VC per input and one
       input per output, order the offered flits for the next cycle
     - ``cand_q`` with its request fields, ``order_q``, arbiter and rotation
       pointers, picks
   * - S
     - Qualify ``cand_q`` from registers and returns, drive ``rtr_link_ssr``
       and ``rtr_link_hint``, rank by distance, grant
     - Grant register and its select copies, ``won_q``, bypass decisions,
       credit, token and output VC state, spend history, ``front_q``,
       ``next_q``, wait counters, returns
   * - T
     - Read the granted VC, cross the crossbar and up to ``HOP_LIMIT`` links,
       write the flit where it stops
     - Buffer entries, held plans, ``landed_q``

Offers and the view
~~~~~~~~~~~~~~~~~~~

Each input VC registers at the end of every cycle its front flit (``front_q``)
and the flit behind it (``next_q``) as allocation will see them in the next
cycle. The setup grant of the VC selects between the copy formed for a grant
and the copy formed without one, so the grant only drives a 2:1 multiplexer at
the register. Both registers hold ``rtr_offer_t``: valid, head and tail bits,
position, route, ``hops``, urgency and the destination column and row. A
local flit written at the end of a cycle is in ``front_q`` at the start of the
next.

A flit written from a mesh input at the end of a cycle is loaded in the same
cycle, into ``front_q`` when the VC has no front flit after the grant select,
and into ``next_q`` behind a front flit with an empty ``next_q``. Its head and
tail bits and plan come from the registered decision and the held plan, and
its valid bit from its arrival on the link, as for ``landed_q``. The flit
therefore takes part in allocation in the next cycle in both builds, and no
later flit of its VC can be offered ahead of it. The flit that the registered bypass decision writes at the end of the
current cycle (the landing flit) is described by that decision, as now, and a
registered hint still keeps non-aged bulk flits out (Latency hints).

Two bits of the current candidate of each output arrive a few gates into the
cycle, and allocation forms its results for both of their values and selects:

* ``own``: the VC's front flit is its own candidate. It is the front
  condition below, formed from bits registered with the candidate's pick and
  from ``won_q``, so it needs no position compare.
* ``applies``: the candidate is its VC's front flit (``own``), finds its
  output VC as qualification needs it (free for a head, held by its own input
  for a body) and holds its credit or token in the registered counters, or a
  return is due in the current cycle.

A VC offers ``next_q`` when its own candidate applies, otherwise ``front_q``,
and the landing flit when the register it would offer is empty. A flit offered
from ``next_q`` starts without the aged bit. The view counts the spend, claim
and release of every candidate that applies, and of no other. Allocation reads
the registered counters, tokens, owners, spend history and hints, never a
return or flit of its own cycle.

A flit holds its resource in the view when the registered count less the
candidate's spend is at least one, or the token is registered and not taken by
the candidate. A return is due in ``t + 1``, the setup cycle of the flit, when
the output VC spent a credit or token at the end of ``t - 2`` and that grant
was not handed back, or when the candidate takes the token in the view with a
stop beyond the next router, whose straight-back return comes in ``t + 1``.
For ``applies`` the same rule is taken one cycle earlier: a return is due in
``t`` after a spend at the end of ``t - 3``, or after a token taken with such
a stop at the end of ``t - 1``. The spend history is therefore three stages
deep and marks the token spends.

Tiers, masks and order bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both arbitration stages use the order of the router as built: resource held
or due above pending, then the rotation pick, then aged, then the latency
class, then urgency, then earlier injection, then round robin. Between aged
flits only the round robin decides. The first four tiers are bits of each
request and give it one of seven tier codes:

.. list-table::
   :header-rows: 1

   * - Code
     - Request
   * - 6
     - rotation pick that holds or is due
   * - 5
     - aged, holds or due
   * - 4
     - latency class, not aged, holds or due
   * - 3
     - bulk class, not aged, holds or due
   * - 2
     - aged, pending
   * - 1
     - latency class, not aged, pending
   * - 0
     - bulk class, not aged, pending

An arbiter ORs the requests of each code, keeps the requests of the highest
code present, removes among them every request that a request of the same
code outranks in ``order_q`` (codes 0, 1, 3 and 4), and runs its round robin
over the survivors. Each step is an AND-OR over the requests of the stage.

When no request of the highest code survives the order step, the arbiter
grants by its round robin over every request of that code. This happens when
three or more injection times spread over more than half of the modulo range,
so each is earlier than another. Both round robins run from the one pointer,
and the OR of the survivors only selects between their results, one AO22 after
the round robin.

``order_q`` holds one bit per ordered pair of the 20 input VCs: VC ``i``
outranks VC ``j`` by higher urgency, or by equal urgency and earlier
injection. Times compare modulo 2\ :sup:`16` as now, and equal keys set
neither bit. Allocation in ``t`` forms the bits for its own offered flits, with
their urgency and the injection time of their packet, and registers them for
allocation in ``t + 1``. The 190 compares run beside the arbiters and end at
about 940 ps.

The bits describe the packet that each VC offered in ``t``. A VC has no order
in ``t + 1`` when its offer in ``t`` had no time or its offer in ``t + 1``
belongs to another packet. Its bits are masked, so it ranks after every VC of
its code whose order is known, as the landing flit ranks after every flit with
a time in the router as built. Two such VCs are equal and go to the round
robin. Body flits keep their packet's order. A VC has no order in these
cases, each for one or two allocation cycles:

* its offer in ``t`` won, was a tail, and the VC now offers the flit behind
  it,
* it offered the flit behind its candidate in ``t``, the candidate was a tail
  that did not go, and the VC offers the candidate again,
* its offer in ``t`` was a landing flit, whose time is in its payload on the
  link, or the VC was empty in ``t``.

Two ways keep the global age order: order bits, and a coarse age that every
router reads the same way. The plan takes the order bits. The hotspot
share depends on the order of the heads that meet at the merges of column 0
and column 5, where each output is limited by the credits of the HBM port and
a head waits several cycles for its next credit. Those heads all have order
bits when a credit comes back, so they are served in injection order, as in
the router as built (6.3%). A coarse age of three bits separates two heads
only when their ages differ by a factor of two. At the hotspot most heads at a
merge have waited hundreds of cycles, so the coarse age would leave most
decisions to the round robin, which split each output evenly and gave 29.8% in
the second build of the priority register. Order bits for the flit behind the
front as well would need four compares per pair, about 17,000 more cells.

Note that the class stays a mask tier, so a latency flit never waits behind a
bulk flit because its order is unknown. Urgency is not registered with the
time. Every offer carries its urgency in its plan, and both arbiters compare
the 2-bit urgency of each pair in the allocation cycle, beside the known
bits of the time order. A landing flit or a VC that changed its packet
therefore still ranks by urgency (``router_urgency``, where two heads that
land together must be served by urgency), and only the time order is lost
for one or two cycles.

Candidates and setup requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The winner of each output is registered in ``cand_q`` with its input, VC,
position, head and tail bits, aged bit, plan, ``stored``, ``behind``,
``again`` and the one-hot output of the candidate ahead of it in its VC. Every winner is
registered whether or not it holds its resource, and allocation qualifies
none.

In the setup cycle each candidate is qualified from flops and the returns of
that cycle. The request of a mesh output is sent, and a local candidate is
offered to its output, when all of these hold:

* the front condition,
* a credit of its output VC, or the landing token where its plan passes the
  next router, in the registered counters and token or in a return that
  arrives now,
* its output VC is free for a head or held by its own input for a body flit,
  in the registered owner.

``hops`` is the planned stop when the token is held or arrives and the plan
passes the next router, and 1 otherwise. Only ``valid`` and ``hops`` read the
returns, and the other fields leave ``cand_q`` unchanged. A sent request is
granted when it is the top request of its outgoing link, and the local output
grants its qualified candidate. Hints leave ``cand_q`` for every
latency-class candidate, sent or not.

**Front condition.** The candidate is its VC's front flit when ``stored`` is
set and either ``behind`` is clear or the candidate ahead of it was granted,
and ``again`` is clear or the candidate ahead of it was not granted. ``behind``
is set for a flit offered from ``next_q``, because its VC's current candidate
was its front flit (``own``) and applied. ``again`` is set for a flit offered
from ``front_q`` while ``own`` held and the current candidate did not apply,
which is that candidate offered once more. If that candidate is granted in its
setup cycle, the flit offered again has already left, so it must send nothing.
Each input has at most one candidate, so the candidate ahead is the one of
the same input, and ``won_q`` holds one bit per input that is set when that
input was granted in the cycle before. No output mask or grant select over
the input VCs is needed. ``stored`` is set for a flit
in the buffer, and for a landing flit when ``landed_q`` shows that it
arrived. A candidate that fails sends nothing and is not granted.

Everything that changes between allocation in ``t`` and setup in ``t + 1``
is in the state that the qualification reads: returns and hand-backs of
either cycle, spends and claims of passing grants at the end of ``t``, and
releases. A candidate that lost its resource or its output VC in between is
not sent, and one that gained it is. A request is therefore never withheld,
and every reservation is still made when the grant is registered. A candidate
that is not sent leaves its output to the passing requests, as in the router
as built, and costs its VC two setup cycles where the flit behind it was
offered.

The credit loop stays at three cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Router U
     - Router D
   * - 1
     - S of flit 1, credit spent (two left)
     -
   * - 2
     - S of flit 2 (one left), A picks flit 3, which holds the last credit
     - T of flit 1, allocated as a landing flit
   * - 3
     - S of flit 3 (none left), A picks flit 4 on the return due in 4, flit
       3 applies
     - S of flit 1, grant registered with its credit return
   * - 4
     - the pulse arrives and flit 4 is sent on it. Flit 4 applies on the
       return due now, so A offers flit 5
     - T of flit 1, pulse on ``rtr_link_credit``

One VC therefore streams 1.000 flit per cycle on three credits, and a stream
that passes the next router runs the same way on straight-back tokens.

**Consensus.** Both ends of a link see the same request wires, ``valid``
included, and rank them by the one static order, so every router reaches the
same decision on every link, as the OpenSMART slides show (OpenSMART: An
Opensource Single-cycle Multi-hop NoC Generator, Managing Distributed
Arbitration). A return that lets a candidate send reaches the sender only,
but the receivers see the resulting ``valid``. A straight-back token for a
passing request that the sender stopped still finds the sender holding its
token and is absorbed (Murphi models document, Bypass rules, rule 8).

**Reset.** Every new register resets with ``rst_noc_n``:

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Value after reset
   * - ``front_q``, ``next_q``
     - input
     - invalid
   * - ``landed_q``
     - input
     - no arrival
   * - ``cand_q`` with ``stored``, ``behind``, ``again`` and the output mask
     - alloc
     - invalid, every field zero
   * - input and output picks of the rotation VC
     - alloc
     - no pick
   * - ``order_q``
     - alloc
     - no order (every bit clear)
   * - position, tail and order-known bits of each VC's offer beside
       ``order_q``
     - alloc
     - invalid, order unknown
   * - ``won_q``
     - setup
     - zero
   * - grant register and its four select copies, crossbar selects and their
       copies
     - setup
     - no grant
   * - the three stages of the spend history
     - credit
     - zero

The packet time registers of the front and next flit of every VC hold data
only and are not reset, because every read of them is qualified by an offer
that is valid and whose order is known. The network resets as a whole, so no
return, request or flit of a neighbour is in flight when the reset ends. A
flit written in the first cycle after reset takes part in setup in the third.

**Minimum build.** With a hop limit of one, allocation stays in the setup
cycle and uses the same registers and arbiters. It offers only flits that
hold their credit in the registered counters, and every winner is granted. A
flit written from the link at the end of a cycle is loaded into ``front_q`` or
``next_q`` in that cycle, as in the default build, so it is allocated in the
next. A credit returned in a cycle is used from the next, so the loop takes
four cycles on four credits (grant, traversal, grant at the next router with
its credit return, count) and one VC still streams one flit per cycle. A
corner-to-corner flit takes two cycles per hop, 20 in all.

Units and interfaces
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers added
     - Logic removed
   * - ``wp_router_input``
     - ``front_q`` and ``next_q`` per VC (21 bits each), the packet time of
       the front flit per VC, ``landed_q`` per mesh input
     - injection time of every stored entry, the offer multiplexer of
       ``input_alloc_ahead``, and with circular buffers (step 6) the head
       register refill
   * - ``wp_router_alloc``
     - ``order_q`` (380 bits) with the position and tail bit of each VC's
       offer, ``stored``, ``behind`` and the output mask in ``cand_q``, input
       and output picks of the rotation VC
     - injection-time compares in the allocation cycle, the pairwise tier
       order of every pair, the fill and read position copies, the link
       input, the time tier of every arbiter and the rotation keep logic
       after the output pick
   * - ``wp_router_setup``
     - ``won_q``. The four copies of the grant register and of the
       crossbar selects are not built yet.
     - qualification of the candidate from the input unit's front flit
   * - ``wp_router_credit``
     - third stage of the spend history
     -
   * - ``wp_router_bypass``
     - none
     - none. It ranks ``rtr_link_ssr`` as the local request, and its
       aged-wait mark reads ``front_q``.

The interfaces between the units change as follows. Signals ending in ``_q``
leave a flop, and ``_setup`` signals are formed during the setup cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Contents
   * - ``input_alloc_front_q``, ``input_alloc_next_q``
     - input, alloc and setup
     - ``rtr_offer_t`` per VC
   * - ``input_alloc_time_ahead``
     - input, alloc
     - packet time of the front and the next flit per VC, read from flops
       through the slot select
   * - ``input_alloc_landed_q``
     - input, alloc and setup
     - the expected landing flit of each mesh input arrived
   * - ``bypass_alloc_land_q``
     - bypass, alloc and input
     - registered decision of each mesh input (expected, passing, VC, head,
       tail, plan), the landing flit
   * - ``alloc_setup_cand_q``
     - alloc, setup
     - ``rtr_cand_t`` with ``stored``, ``behind``, ``again`` and the output
       mask of the candidate ahead
   * - ``setup_alloc_grant_q``, ``setup_alloc_won_q``
     - setup, alloc
     - grant register per input VC, local grant per output
   * - ``setup_alloc_held_q``, ``setup_alloc_owner_q``, ``setup_alloc_aged_q``
     - setup, alloc
     - output VC state and aged bits
   * - ``setup_input_grant_setup``
     - setup, input
     - grant of the setup cycle, selects the load of ``front_q`` and
       ``next_q``
   * - ``credit_alloc_count_q``, ``credit_alloc_token_q``
     - credit, alloc
     - registered counters and tokens, without the returns of the cycle
   * - ``credit_alloc_due_next_q``, ``credit_alloc_due_now_q``
     - credit, alloc
     - spends at the end of ``t - 2`` and ``t - 3`` that were not handed
       back
   * - ``credit_setup_avail_setup``, ``credit_setup_token_setup``
     - credit, setup and bypass
     - registered state or a return of this cycle

``input_alloc_front_setup``, ``input_alloc_ahead``, ``alloc_input_own_setup``,
``setup_alloc_eligible_setup``, ``setup_alloc_vc_ok`` and the flit input
``link_alloc_flit`` of the allocator are removed. The ports of ``wp_router``
do not change.

The cell estimate starts from the units of ``make synth-router`` on the router
as built. Logic is counted at one cell per flop and three per multiplexed bit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells now
     - Cells planned
     - Main changes
   * - Input units of the four mesh ports
     - 55,070
     - 44,800
     - circular buffers -9,800, time out of the entries -760, offer
       registers +320
   * - Input unit of the local port
     - 14,023
     - 11,500
     - the same
   * - Allocator with its arbiters
     - 19,729
     - 17,200
     - pairwise tiers and their selects after the input pick -7,400,
       position copies -400, arbiters without the time tier -500, masks of
       both stages +2,400, order selects after the input pick +1,000,
       both-value requests and ``applies`` +1,150, order flops and urgency in
       the compare +1,080, candidate fields +150
   * - Setup
     - 3,557
     - 3,400
     - qualification from the front flit -600, qualification from
       registers and select copies +450
   * - Bypass control
     - 2,746
     - 2,750
     -
   * - Credits and landing tokens
     - 882
     - 950
     - third history stage
   * - Crossbar with link buffers, write buffers
     - 6,727
     - 6,650
     - buffer trees of the selects replaced by copies
   * - Router
     - 102,735
     - about 87,300
     -

The estimate stays above the 60,000 cells of the architecture. The register
arrays take about 22,000 cells, the read and write logic of the input units
about 34,000 and the allocator 17,200. The 190 time compares, an estimated
6,000 cells of the allocator, stay, because the order bits need them.

Timing budget
~~~~~~~~~~~~~

Each stage must end by 2,000 ps, which leaves 10 percent of the cycle for
wires inside the router until it is placed. Every table ends with a row of
100 ps of clock uncertainty, 50 ps of skew and 50 ps of jitter, so a stage ends
by 1,900 ps before it. A hold check launches and captures on one clock edge, so
it sees the skew alone. Every block and layout constraint file sets a setup
uncertainty of 100 ps and a hold uncertainty of 50 ps on its clocks, so a path
of ``make synth-router`` meets this plan when its slack is at least 222 ps.
``make synth-bypass`` keeps an ideal clock without uncertainty, so its paths
need 322 ps. The gate delays are the
medians of every cell on the 400 worst paths of the router as built
(``make synth-router``, slow corner, not sized). Rows marked measured are
segments of ``make synth-router`` and ``make synth-bypass``.

=============================== ========== =================================== ==========
Gate                            Delay (ps) Gate                                Delay (ps)
=============================== ========== =================================== ==========
``DFFASRHQNx1`` clock to output 100        ``DFFASRHQNx1`` setup               36
``AO21x1``                      35         ``OR2x2``                           43
``AO22x1`` (2:1 multiplexer)    39         ``OR3x1``                           48
``AO222x2``                     41         ``OR4x1``                           66
``AOI21x1``                     20         ``OR5x1``                           70
``NOR3x1``                      20         ``AND2x2``, ``AND3x1``, ``AND4x1``  40, 30, 28
``BUFx2`` at a fanout of 10     46         ``BUFx4f``, ``BUFx12f`` link driver 38, 71
``XNOR2x2``                     54         ``MAJx2``                           40
=============================== ========== =================================== ==========

Allocation is a flop-to-flop path. The request of each pick (AO22, OR2) and
the highest code present at each output (OR5, OR3, AOI21) are ready beside the
pair order of the picks. Each stage runs a second round robin over every
request of the highest code beside the one over the survivors, and the OR of
the survivors selects between them. The input pick drives about 60 loads
(five output requests, the code select, 20 pair-order selects and about 30
candidate fields), so it gets a second buffer level.

======================================================== ================================== ========== ============
Step                                                     Gates                              Delay (ps) Ends at (ps)
======================================================== ================================== ========== ============
Offer, view and front registers                          clock to output                    100        100
``applies`` of each candidate, fanout                    AO22, OR2, AO22, OR3, AND4, BUFx2  243        343
Request and tier code by ``applies`` and ``own``, fanout AO22, AO22, BUFx2                  124        467
Input tiers: code present, highest code, survivors       OR4, OR3, AOI21, AO222, OR3        223        690
Input round robin over 4 VCs, fanout                     AND2, OR4, AO21, NOR3, AO22, BUFx2 246        936
Select by any survivor at the input                      AO22                               39         975
Second buffer level of the input pick                    BUFx4f                             40         1,015
Pair order of the picks at each output                   AO22, OR2, AO22, OR2, OR4          230        1,245
Survivors of the highest code                            AO222, OR3                         89         1,334
Output round robin over 5 inputs, fanout                 AND2, OR5, AO21, NOR3, AO22, BUFx2 250        1,584
Select by any survivor at the output                     AO22                               39         1,623
Input pointer moves when its pick won, setup             OR5, AO22, setup                   145        1,768
Clock uncertainty                                                                           100        1,868
======================================================== ================================== ========== ============

The candidate register closes at 1,846 ps with the uncertainty (winner select
AO22 and OR3, setup) and the order bits at about 1,040 ps (16-bit compare of
XNOR2, eight MAJx2, OA21 and AO21 after the offer select). Allocation keeps
132 ps of margin.

The setup request output has a budget of 556 ps. The front condition (AO21,
AO22, OR3) ends at 222 ps, beside the output VC check.

================================================ ==================== ========== ============
Step                                             Gates                Delay (ps) Ends at (ps)
================================================ ==================== ========== ============
``cand_q``, ``won_q``, owners and counters       clock to output      100        100
Output VC of the candidate's VC and input        AO22, OR2, AO22, OR3 169        269
Flop term of each VC (front condition beside it) AND3                 30         299
Resource registered or arriving, over the VCs    AO22, OR3            87         386
Output driver                                    BUFx4f               38         424
From a return at 378 ps to ``valid`` or ``hops`` AO22, OR3, BUFx4f    125        503
================================================ ==================== ========== ============

The front condition gains the term of ``again`` beside that of ``behind``
(AO21 on ``won_q``), which still ends before the output VC check.

The setup path across four links runs from flop to flop through three
routers.

============================================================ ========= ========== ============
Step                                                         Gates     Delay (ps) Ends at (ps)
============================================================ ========= ========== ============
Request sent on a return of the setup cycle                  as above  503        503
Four pitches of request wire, 148 ps each (measured)                   592        1,095
Three repeaters (estimate)                                   3 buffers 150        1,245
Distance ranking at distance 4, decision register (measured)           655        1,900
Clock uncertainty                                                      100        2,000
============================================================ ========= ========== ============

The setup path across four links therefore keeps no margin beyond the wire
share, and a return or request later than this table fails it. Across three
links the path ends at 1,863 ps with the uncertainty (ranking 716 ps,
measured), and a request sent from flops alone ends at 1,921 ps across four.
The grant register input follows a request from distance 3 by 449 ps
(measured), at 1,596 ps with the uncertainty, and ``front_q`` and ``next_q``
close 167 ps later (BUFx2, BUFx2, AO22, setup). The credit counters close at
1,975 ps behind a request from distance 4 (630 ps, measured).

A flit written from a mesh input reaches ``front_q`` or ``next_q`` through
the input link buffer, an AND2 of its valid and VC, the AO22 of the grant
select and the register setup, about 190 ps after it arrives. From the
arrival at distance 4 that the router constraints assume (1,639 ps) it closes
at 1,829 ps, and at 1,929 ps with the uncertainty.

The router constraints keep the arrivals by distance ``d`` of the earlier
estimate plus 50 ps: a request at ``260 + 178·d + 50·(d - 1)`` ps (488 to
1,172 ps) and a flit at ``505 + 181·d + 120·(d - 1)`` ps (736 to 1,639 ps).
A request sent on a return leaves later than the 260 ps assumed there, so
``make synth-bypass`` is the check of the composed paths above.

The traversal across four links ends at the capture in the fifth router.

================================================ ======================== ========== ============
Step                                             Gates                    Delay (ps) Ends at (ps)
================================================ ======================== ========== ============
Select copy of the grant register and its buffer clock to output, BUFx2   146        146
Buffer of each read pointer bit, 256 loads       BUFx4f                   40         186
Entry read of the circular buffer, VC read       AO22, AO221, OR2         130        316
Crossbar (measured) and link driver              AO22, OR3, OA21, BUFx12f 171        487
Four link wires, 140 ps each (measured)                                   560        1,047
Three feedthroughs, 153 ps each (measured)       3 x (AO22, BUFx12f)      459        1,506
Write buffer, slot write, setup (measured)                                389        1,895
Clock uncertainty                                                         100        1,995
================================================ ======================== ========== ============

The select copies take the launch from 568 ps to 365 ps, and the entry read of
the circular buffer and its pointer buffer add 122 ps. Without step 6 the
traversal ends at 1,873 ps with the uncertainty. Step 6 is built only if the
traversal still ends by 2,000 ps after sizing at step 5.

In the minimum build the allocation and setup cycle ends at about 1,838 ps
with the uncertainty: the requests from registers (AO22, OR3, AND3, BUFx2) at
263 ps, both arbitration stages as above with their survivor selects and the
second buffer level of the input pick at 1,419 ps, and the grant decode, its
fanout and the credit counter update (AO22, BUFx2, OR2, OR2, OA211, XNOR2,
setup). A flit from the next router arrives by 686 ps and is in ``front_q``
at about 876 ps.

Rules for verification
~~~~~~~~~~~~~~~~~~~~~~

**Eligibility.** A flit at the front of its VC is eligible in a setup cycle
when it holds the resource of its first hop in the registered counters and
tokens or in a return of that cycle, and its output VC is free or held by its
own packet. The return of the setup cycle counts, as qualification counts
it, because a local head whose credits come back one at a time and are taken
by passing packets in the same cycle would otherwise never age
(``router_single_flit_pass``). Eligibility feeds only the wait counters and
the rotation keep register, so it adds no path to allocation. In the minimum
build a flit eligible on a return of the setup cycle is offered from the
next cycle.

**Head-of-line bound.** The bound stays ``N(c) = T(c) + 44`` with a hop limit
above one and ``T(c) + 22`` in the minimum build, so a flit loses at most
``T(c) + 43`` and ``T(c) + 21`` consecutive eligible cycles. An aged pick
that is eligible in its setup cycle is granted there, because it qualifies on
exactly the state that makes it eligible and an aged local request wins every
distance ranking. The assumption of the previous plan for an aged pick sent on
a due return is therefore dropped.

The proof with a hop limit of 3 needs this ranking invariant, on explicit
state, for every input VC ``f`` of every router. Let ``D`` be the number of
input VCs that the rotation pointer passes before it reaches ``f`` (0 to 19),
``L`` the lost eligible cycles of ``f`` since its last grant, and ``A`` the
lost cycles since it became aged. While ``f`` is aged, eligible and at the
front of its VC:

#. ``L = T(c) + 1 + A``.
#. ``A + 2 · D <= 2 · P · V`` (40) while ``f`` is not the registered rotation
   pick, and ``A <= 2 · P · V + 2`` (42) while it is. The first form allows
   one cycle for the pick that was registered before ``f`` aged and one for
   an odd count.
#. The pointer moves only toward ``f``. In every two allocation cycles that
   ``f`` loses, ``D`` falls by at least one or ``f`` becomes the registered
   pick.
#. When ``f`` is the registered pick it is ``cand_q`` of its output in the
   next cycle, with ``stored`` set and ``behind`` clear, and it is granted in
   that setup cycle.
#. ``cand_q``, ``front_q``, ``next_q`` and the registered decision agree: a
   candidate with ``stored`` set and ``behind`` clear names the front flit of
   its VC with its head and tail bits and route, and a candidate that applies
   is one.

Together these give ``L <= T(c) + 43``.

**Lost claims.** The limit stays ``C = P - 1 = 4`` after aging, one to each
other input, through allocation only, because no head passes to the output VC
of an aged head. It is tested, not proved, at its full depth.

**Front condition.** A candidate sends, spends, claims or releases only when
``stored`` is set, ``behind`` is clear or the candidate ahead of it was
granted in the cycle before, and ``again`` is clear or that candidate was not
granted. The view counts the effects of a candidate only
where it applies.

**Order.** ``order_q`` never sets both bits of a pair, an unknown order never
outranks a known one within a tier code, and a latency request never loses to
a bulk request of the same resource and aged tiers. An arbiter with a request
grants one, also when every request of the highest code is outranked in
``order_q``.

**Reset.** No request, hint, flit, credit or token leaves in the first cycle
after reset, no candidate is valid before its first allocation, and every
register of the reset table holds its value after reset.

**Bypass model.** ``model/bypass.m`` must change as follows to follow the
pipeline. ``make model`` must then pass, and every planted fault that the
Murphi models document lists as caught must still fail it:

* Keep the returns that arrive in the current cycle apart from the registered
  counter and token. Allocation and ``view_applies`` read the registered
  values only.
* Send every candidate by the rule of the run ``bypass_qualify_at_setup``
  (``qualify_at_setup``), which reads both. The qualification in allocation
  (``hops_for``, the sent bit of the candidate) and the withheld branch of
  the grant check leave this pipeline.
* Base ``view_applies`` on the front condition, the owner and the registered
  resource or a return due now, and add the third stage to the spend history.
* Define an eligible front flit on the registered state in the allocation
  check. Add cover points for a candidate sent on a return of its allocation
  cycle and of its setup cycle and for one that applies on a return due now,
  and an assertion that an aged candidate eligible at setup is granted.

The ranking among offered flits stays free in the model, so the order bits,
masks and round robin are checked by the router testbench and the proofs.

Worked cases
~~~~~~~~~~~~

You can run each case on a row R0 to R4 from west to east with a hop limit of
four, and each becomes a mesh case of step 5.

.. list-table::
   :header-rows: 1

   * - Case
     - Set-up
     - What must hold
   * - Consensus between neighbours
     - R1's candidate X (VC 0, to R3) holds neither credit nor token. R2's
       token returns to R1 in X's setup cycle, while R0 sends Y (VC 0, to R4)
       through R1 and R2.
     - R1 sends X with ``hops`` of 2, R1 and R2 both rank X above Y, and Y
       is cut short at R1. With the return one cycle later, X sends nothing,
       R1 cuts Y short for want of the token, and R2 and R3 hand back what
       they reserved for Y when it does not come.
   * - Flit cut short onto the last landing slot
     - R2's west VC 3 holds three flits and its landing slot is free, so R1
       holds the token and no credit. R1 sends B (VC 3, to R4) on the token,
       and allocation picks C behind it on B's straight-back return.
     - B lands in R2's fourth slot and no token comes back. C holds neither
       credit nor token at setup and is not sent, and R2 would stop it
       anyway because B's write is registered.
   * - Return in the cycle a request is qualified
     - R1's winner W (VC 1, to R2) has no credit and none due. A credit
       returns in W's allocation cycle, and in a second run in its setup
       cycle. In a third run W holds R1's last credit and R0's flit passes
       R1 on it at the end of the allocation cycle.
     - W is sent and granted in the first two runs. In the second its
       effects are missing from the view, so its VC offers W again and that
       candidate fails the front condition. In the third W is not sent. The
       counter reads zero with no return due in W's setup cycle, so W does
       not apply, is offered again and is sent on the next return.
   * - Aged head against passing packets
     - H (VC 2, to R3) waits at R1's local input and is aged. R0 streams
       two-flit packets on VC 2 to R4, each head one cycle after the previous
       tail, and R1's VC 2 credits return one at a time.
     - No passing head takes east VC 2 at R1 after H aged, H is sent in
       every cycle in which it is an eligible candidate, and it loses at most ``T(c) + 43`` eligible
       cycles, with ``c`` the bulk class.
   * - Packet boundary inside one VC under contention
     - R1's west VC 0 holds the tail of P1 and the head Q of P2. R1's local
       head K (VC 0, injected before Q) also waits for east VC 0, which P1
       holds.
     - The tail's candidate releases east VC 0 in the view only where it
       applies, Q is offered without order, K is picked before Q, and only
       one head claims east VC 0.
   * - Reset in mid-traffic
     - ``rst_noc_n`` is asserted while R1 holds candidates with and without
       their resources, a sent request, a flit in traversal and an expected
       landing, and node traffic starts in the first cycle after reset.
     - Every register of the reset rule is cleared, nothing leaves in the
       first cycle, and the first flit written takes part in setup in the
       third cycle.

Each budget table can be recomputed from its gate rows in the same review.

Effects
~~~~~~~

**Zero load.** A flit from (0,0) to (5,5) still stops at (4,0), (5,0), (5,4)
and (5,5) with two cycles per stop. As in the router as built, that is 8 cycles
from its first setup cycle and 9 from its write into the source router, where
the zero-load latency is counted, and the minimum build stays at 20.

**Saturation and isolation.** A candidate that is not sent idles its output
as in the router as built, and a changed offer ranks without order for one or
two cycles. The uniform figure (0.355 now against 0.35) is measured at step 5
with a count of candidates that were not sent. The class mask keeps the
isolation figure independent of the order bits.

**Earlier builds.** The two steps of the previous plan were each built twice
on the router with the injection-time tier, and neither is in the RTL. The
figures are from the 6x6 harness at seed 1 (``make test-top
HARNESS_SIZES=6x6``, hotspot at HBM port 0) and from ``make synth-router``:

================================ ======= ======= ========= ===================
Build                            Uniform Hotspot Isolation Worst path, ps
================================ ======= ======= ========= ===================
Router as built                  0.355   6.3%    9 cycles  -520, -358 sized
Priority register, first build   0.341   49.4%   10 cycles -359, -145 sized
Priority register, second build  0.334   29.8%   10 cycles -736, -437 sized
Setup from flops, first build    0.342   not run not run   -799, -521 sized
Setup from flops, second build   0.353   3.3%    10 cycles -762, -508 sized
================================ ======= ======= ========= ===================

The priority register ranked by the wait at one router. At router (0,4) it
served row 5 and row 4 about equally (450 and 474 grants against configured
rates of 53 and 60), where the injection-time tier served the older request.
Setup from flops qualified each winner after both arbitration stages, which
lengthened allocation. This plan keeps the global order with the order bits
and qualifies in the setup cycle from registers, so nothing follows the
output pick but the candidate register.

First build
~~~~~~~~~~~

Steps 3 to 5 were built together as one attempt and measured on the 6x6
harness at seed 1 and with ``make synth-router``, ``make synth-router_min``
and ``make synth-bypass`` at 2,222 ps. Figures are of the default build
unless the minimum build is named.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Zero load, (0,0) to (5,5), counted from the first setup cycle
     - at most 8 cycles, 20 in the minimum build
     - 8 cycles, 20 in the minimum build
     - ``make test-mesh`` (``zero_load_6x6``)
   * - One VC streaming
     - 1.000 flit per cycle
     - 1.000 in both builds
     - ``make test-mesh`` (``chain_stream``)
   * - Uniform saturation throughput
     - at least 0.35 flits per node per cycle
     - 0.348 (0.370 in the minimum build)
     - ``make test-top HARNESS_SIZES=6x6``
   * - Hotspot, worst deviation from the configured share
     - at most 10%
     - 5.7% at HBM port 0 (6.2% without escalation)
     - ``make test-top HARNESS_SIZES=6x6``
   * - Isolation, 99th percentile over unloaded
     - at most 16 cycles
     - 10 cycles (10 regulated, 5 in the minimum build)
     - ``make test-top HARNESS_SIZES=6x6``
   * - Router, worst slack as synthesized and sized
     - no negative slack
     - -877 ps, -620 ps
     - ``make synth-router``
   * - Setup request output, sized
     - no negative slack
     - -254 ps
     - ``make synth-router``
   * - Flit launch and feedthrough, sized
     - no negative slack
     - -3 ps and -1 ps
     - ``make synth-router``
   * - Router of the minimum build, as synthesized and sized
     - no negative slack
     - -559 ps, -396 ps
     - ``make synth-router_min``
   * - Setup path across three and four links, as synthesized
     - no negative slack
     - -234 ps, -236 ps (launch 1,187 ps)
     - ``make synth-bypass``
   * - Four-link traversal with the link wires
     - no negative slack
     - +158 ps, as synthesized
     - ``make synth-bypass``

Uniform throughput misses its target by 0.002. Leaving the straight-back
token out of the due returns of the view lowered it to 0.339, so that rule
stays as planned. ``make synth-bypass`` ran on the synthesized router with a
pitch of 353.9 um, from the router area and the compute node area of the
synthesis document (43,131 um2), because the node blocks were not
synthesized again.

The router misses the cycle by more than the router as built. The worst path
runs from ``cand_q`` through the output VC check of setup (486 ps), the
``applies`` of the candidate, the offer select, the view and the tier code to
the input arbiter (1,645 ps), and through the output stage to the pointer of
an output arbiter at 3,063 ps, against 1,768 ps in the budget. The input
arbiter is reached at 1,645 ps against 690 ps. The RTL forms the requests
after ``applies`` in series, where the plan forms them for both of its values
and selects at the end, and the output VC check alone takes 486 ps where the
budget gives the whole of ``applies`` 243 ps.

The cells per unit (``make synth-router`` and ``make synth-router_min``)
grew against the router as built:

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Planned
   * - Input units of the four mesh ports
     - 55,070
     - 58,013
     - 44,800
   * - Input unit of the local port
     - 14,023
     - 15,221
     - 11,500
   * - Allocator with its arbiters
     - 19,729
     - 30,643
     - 17,200
   * - Setup
     - 3,557
     - 2,952
     - 3,400
   * - Bypass control
     - 2,746
     - 2,729
     - 2,750
   * - Credits and landing tokens
     - 882
     - 990
     - 950
   * - Crossbar with link buffers, write buffers
     - 6,727
     - 6,727
     - 6,650
   * - Router
     - 102,735
     - 117,276
     - about 87,300
   * - Router of the minimum build
     - 94,659
     - 106,752
     -

The input units grew by the offer registers and the flit two places behind
the front, and kept the injection time in every entry, because step 6 is not
built. The allocator grew by the urgency compare of every pair, the order
registers and the pair order of the input picks.

Second build
~~~~~~~~~~~~

The second build keeps the stages, tiers and rules of the first and changes
where the late bits enter allocation. It was measured with ``make
synth-router``, ``make synth-router_min`` and ``make synth-bypass`` at 2,222
ps and on the 6x6 harness at seed 1. The changes against the first build:

* **Requests for both values.** Every input VC forms its request, tier code
  and aged rotation request for both of its offers (the front or landing
  flit, and the flit behind its candidate) and for both views of its output
  VC (without and with the candidate of that output). ``applies`` and the
  candidate's VC then select one of the four results in one AND-OR before the
  tier logic of the input arbiter. Only the VC of an input's own candidate can
  offer the flit behind it.
* **Output VC check with the candidate.** The check (free for a head, held by
  its own input for a body) is registered with the candidate from the output
  VC state that the setup cycle leaves, after its grants and the claims of
  passing heads. The releases of passing tails and unused grants come from
  the link late in the cycle, so a head is checked without them and a body
  fails its check on any release of its VC. A release only frees an output
  VC, so the registered check can be false where the state is free but never
  the reverse. The checker of the build asserts this and covers the false case.
* **Urgency in the order bits.** ``order_q`` ranks by urgency and then by
  injection time, and a flit without a time (a landing flit) ranks after the
  flits of its urgency that have one. A landing offer therefore keeps its
  order in the next cycle. Two VCs with order are ranked by ``order_q``
  alone.
* **Codes before the output pick.** The pick of an input always has the
  highest code of that input, so the output stage compares the codes of every
  two inputs before the picks and needs only the route of each pick after
  them. Every arbiter moves its pointer on its requests, not on its grant.
* **Injection time out of the buffer.** A buffer entry no longer holds the
  time. A head carries it in its payload, and a body flit has the time of the
  flit ahead of it in its VC, which ``front_q`` or ``next_q`` already holds.

The build departs from the plan in one point. A pair of VCs of which either
has no order is ranked by urgency first, and only then is the VC with order
put first. The plan ranks a VC without order after every VC of its code with
order, whatever its urgency. Built that way, ``router_aged_clear`` failed: a
stream of single-flit packets of urgency 3 has no order in any cycle, so a
waiting head of urgency 0 won after one lost cycle, where it must lose until
it ages. The urgency of both offers of every VC is therefore compared from
registers (the front or landing flit of every VC, and the flit behind the
candidate of every input), 630 compares of two bits, and the late bits only
select the result. The landing urgency comes from the registered decision,
never from the link.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Zero load, (0,0) to (5,5), counted from the first setup cycle
     - at most 8 cycles, 20 in the minimum build
     - 8 cycles, minimum build not run
     - ``make test-mesh`` (``zero_load_6x6``)
   * - One VC streaming
     - 1.000 flit per cycle
     - 1.000, minimum build not run
     - ``make test-mesh`` (``chain_stream``)
   * - Uniform saturation throughput
     - at least 0.35 flits per node per cycle
     - 0.348
     - ``make test-top HARNESS_SIZES=6x6``
   * - Hotspot, worst deviation from the configured share
     - at most 10%
     - 5.7% at HBM port 0 (6.2% without escalation)
     - ``make test-top HARNESS_SIZES=6x6``
   * - Isolation, 99th percentile over unloaded
     - at most 16 cycles
     - 10 cycles (10 regulated)
     - ``make test-top HARNESS_SIZES=6x6``
   * - Router, worst slack as synthesized and sized
     - no negative slack
     - -196 ps, -161 ps
     - ``make synth-router``
   * - Allocation (flop to flop), as synthesized and sized
     - no negative slack
     - -86 ps, -57 ps
     - ``make synth-router``
   * - Setup request output, as synthesized and sized
     - no negative slack
     - -196 ps, -161 ps
     - ``make synth-router``
   * - Flit launch and feedthrough, sized
     - no negative slack
     - -57 ps and -1 ps
     - ``make synth-router``
   * - Router of the minimum build, as synthesized and sized
     - no negative slack
     - -131 ps, sizing not finished
     - ``make synth-router_min``
   * - Setup path across three and four links, as synthesized
     - no negative slack
     - -136 ps, -166 ps (launch 977 ps)
     - ``make synth-bypass``
   * - Four-link traversal with the link wires
     - no negative slack
     - +157 ps, as synthesized
     - ``make synth-bypass``

``make synth-bypass`` ran on the synthesized router with a pitch of 354.5 um,
from the router area (19,722 um2) and the compute node area of the synthesis
document (43,131 um2), because the node blocks were not synthesized again.

Every router case passes in both builds (``make test-router``). Of the 51
mesh cases of the default build (``make test-mesh``), 47 passed in the run,
and four (``mesh_2x2_random`` and three starvation cases of the 1x4 row at hop
limit 1) reached the time-out of 300 s while the machine ran at a load of
about 40. Each of them passed when it was run again alone on the same
binaries, in 13 to 18 s. ``pipe_withheld_head_pass`` of the 1x6 row at hop
limit 3 fails at seed 5 as on the first build, because its stimulus never
forms the scenario, and no router check fires. The mesh run was made before the last three changes (codes before
the output pick, pointers moved on the requests, and the releases left out of
the output VC check), and the router cases were run again after them. The
mesh cases of the minimum build and the 2x2 top-level cases of both builds
were not run on this build. The 6x6 figures were measured with ``make test-top HARNESS_SIZES=6x6`` on the
last commit of the build at seed 1, without coverage. Every case passed but
``figure_uniform``, whose 0.348 misses its target as in the first build, and
the slow-target case gave 689 cycles. The minimum build's 6x6 cases were not
run.

The worst path of each stage after sizing:

.. list-table::
   :header-rows: 1

   * - Stage
     - Worst path
     - Slack, sized
   * - Allocation
     - Credit counter of the candidate's VC, ``applies``, the select of the
       variants, input tiers and round robin, output tiers and round robin,
       winner select of the output VC check
     - -57 ps
   * - Setup request
     - Credit return at 378 ps, the credit select of the candidate's VC,
       qualification, the buffer of the qualified bit and the gate of every
       request field
     - -161 ps
   * - Flit launch
     - Grant register, buffer read, crossbar, link driver
     - -57 ps
   * - Feedthrough
     - Passing flit through the bypass multiplexer and link driver
     - -1 ps
   * - Setup across four links
     - Request wire, distance ranking, claim of the output VC, output VC
       check of the candidate
     - -166 ps, as synthesized

After sizing, allocation reaches the input arbiter at about 1,080 ps
against 690 ps in the budget and the output pick at about 2,000 ps against
1,623 ps, and the output VC check of the next candidate closes 57 ps late. The buffer trees of the late selects, which drive four variants
in every input VC and the urgency selects of every pair, take about 150 ps of
it. The setup request still gates every field with the qualified bit, where
only ``valid`` and ``hops`` need the return of the cycle. The four-link setup
path ends at the registered output VC check, which the claims of passing heads
now reach.

Cells per unit (``make synth-router``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Router as built
     - First build
     - Second build
   * - Input units of the four mesh ports
     - 55,070
     - 58,013
     - 57,548
   * - Input unit of the local port
     - 14,023
     - 15,221
     - 14,746
   * - Allocator with its arbiters
     - 19,729
     - 30,643
     - 37,243
   * - Setup
     - 3,557
     - 2,952
     - 2,926
   * - Bypass control
     - 2,746
     - 2,729
     - 2,750
   * - Credits and landing tokens
     - 882
     - 990
     - 990
   * - Crossbar with link buffers, write buffers
     - 6,727
     - 6,727
     - 6,727
   * - Router
     - 102,735
     - 117,276
     - 122,931
   * - Router of the minimum build
     - 94,659
     - 106,752
     - 109,697

The buffer entries lost 1,280 flops, and the input units gained the time
select of the flit two places behind the front. The allocator grew by the
four variants of every request and the urgency compares and selects of every
pair. The router stays about twice the 60,000 cells of the architecture.

The checker of that build counts, for every router, the setup cycles lost to candidates
that are not sent (not the front flit, without resource or output VC) and the
input arbitrations decided among offers without order, and prints them at the
end of a run with ``+router_probe``. In ``router_random`` (``make test-router``) 1,305 of the 5,635
input arbitrations with more than one top request had an offer without order,
and 1,882 candidates were not sent, 275 of them because they were no longer
the front flit. The probe was not run on the 6x6 uniform case, so which of
the lost cycles costs uniform throughput is still not separated.

RTL changes
~~~~~~~~~~~

Steps 3 to 5 are built together and measured as one attempt.

#. Model. The Murphi bypass model takes the changes above, and each new
   counterexample becomes a mesh case.
#. Link drivers and the router constraints. Built.
#. Order bits and masked tiers (``wp_router_alloc``, ``wp_router_prio_arb``,
   ``wp_router_input``, ``wp_pkg``), in both builds. The uniform, hotspot and
   isolation figures and the cells are measured.
#. Offer registers, ``own`` and ``applies`` (``wp_router_input``,
   ``wp_router_alloc``, ``wp_router_credit``). The proofs of the minimum
   build are rerun.
#. Setup from ``cand_q`` with its qualification from registers, the front
   condition and the select copies (``wp_router_setup``, ``wp_router_bypass``,
   ``wp_router_credit``, checker), with the worked cases above and the hol
   tasks at hop limit 3 with the ranking invariant. Every formal task is
   rerun on the new router. ``make synth-router``, ``make synth-router_min``
   and ``make synth-bypass`` measure every stage.
#. Circular input buffers (``wp_router_input``), when the traversal keeps
   its margin after step 5.

Open points
~~~~~~~~~~~

* Every budget table is a level count with measured median delays. The
  second build forms the requests for both values of ``applies`` and still
  reaches the input arbiter about 390 ps after the budget (Second build).
  The buffer trees of the late selects are not in the budget.
* The setup request misses its output budget by 161 ps after sizing, on the
  path from a return through the credit select and the gate of every request
  field by the qualified bit.
* The four-link setup path keeps no margin beyond the wire share, and only
  while the returns arrive by 378 ps. A later return moves it one for one.
  In the second build it ends at the registered output VC check.
* Uniform throughput misses by 0.002 on both builds (0.348). The probe of the checker separates the unsent
  candidates from the decisions among offers without order, and must be run
  on the 6x6 uniform case.
* The cell estimate does not reach 60,000, and the second build is 122,931
  cells.

Timing
------

``make synth-router`` synthesizes and times the router block, and ``make
synth-bypass`` times the bypass paths of a row of routers with link wires at
the node pitch. The synthesis document gives the method.

With a hop limit above one, no path from a port input runs through allocation.
Allocation is a flop-to-flop path from the buffer state, the credit counters,
the output VC state and the candidate register to the candidate register. The
setup path starts at the candidate register and the returns, which arrive by
17 percent of the cycle, and runs through qualification to the setup request,
which leaves by 25 percent. It then crosses up to ``HOP_LIMIT`` links of
setup-request wire, the distance ranking of the downstream routers and their
decision registers. The plan of a landing or passing head is computed beside
the ranking. Hints leave the candidate register. The router constraints carry
these budgets, with the arrivals by distance of the pipeline plan (Pipeline
for the network clock, Timing budget), as the synthesis document
(Constraints) lists them.

Every mesh output is driven through ``wp_link_buf``, which is a plain
connection in simulation and one ``BUFx12f_ASAP7_75t_R`` per bit in synthesis.
The bypass multiplexer of the output sits in the crossbar in front of this
buffer and drives nothing else. A second ``wp_link_buf`` on every mesh input
takes the write fan-out of the link (input unit, fill copy of the allocator and
bypass control), so the link wire sees only that buffer and the bypass
multiplexer of the opposite output. The minimum build has no bypass and keeps
only the output buffers. The local port connects to the node without a
buffer.

Allocation is arranged so that little logic follows the input picks:

* The order of every pair of offered flits, including the compare of their
  injection times, is formed before either stage, and the input picks only
  select it for the output stage.
* Each arbiter runs its round robin on the time tier and on the tier above it
  from one pointer, and takes the time tier result when that tier has a
  request.
* The allocator keeps its own copy of the fill and read position of every
  input VC, updated from the input links and the grant register. The check
  that a VC's front flit is its candidate therefore reads flops instead of the
  front flit of the input unit, which lies behind the grant fanout there.
* Whether a candidate will be the front flit of its VC is registered with its
  input pick as two bits: the pick stands behind its VC's own candidate, and
  the pick is stored or lands at the end of the cycle. In the setup cycle the
  candidate is the front flit when the second bit is set and either the first
  is clear or its input was granted. The gate on the candidate's spend, claim
  and release therefore reads the grant register through a four-input OR and
  a 5:1 select, with no position compare.
* The decision to keep the rotation pick is the last result of allocation. It
  is registered alone and applied to the pick and its pointer at the start of
  the next cycle, instead of enabling their registers at the end of this one.

None of these changes which request wins in any cycle. The input links reach
allocation only at the fill copy, which is a register.

The block figures below come from ``make synth-router`` at the ASAP7 slow
corner and 2,222 ps, as synthesized and after gate sizing without placement.
They were measured on the router as built, and the figures of the pipeline
builds are in Pipeline for the network clock (First build, Second build).
The front condition of the candidate's effects and the stop for passing heads
cost 57 ps as synthesized and 76 ps after sizing, on the same worst path.

.. list-table::
   :header-rows: 1

   * - Router
     - Cells
     - Worst path
     - Slack, synthesized and sized
   * - Link drivers and write buffers of the mesh inputs
     - 102,735
     - the same as the row below
     - -520 ps, -358 ps
   * - Allocation as arranged above, front condition of the candidate's
       effects, stop for passing heads where an aged head waits
     - 100,647
     - the same as the row below
     - -520 ps, -358 ps
   * - Allocation as arranged above, clock-gated input buffers
     - 100,192
     - Grant register, candidate check, offered flit, pair order, input
       arbitration, output arbitration, rotation keep register
     - -463 ps, -282 ps
   * - Allocation as arranged above, buffers with enables
     - 151,771
     - the same
     - -434 ps, not finished
   * - Injection-time tier compared after the input pick
     - 153,532
     - Grant register, front flit, offered flit, input arbitration, time
       compare of the picked flits, output arbitration, rotation pointer
     - -1,578 ps, -1,033 ps

The worst endpoints are the rotation keep register and the pointers of the
output and input arbiters, and the next path is the setup request
(``rtr_link_ssr``), which leaves qualification at 910 ps against its budget of
556 ps as synthesized. A credit or token that arrives at 378 ps reaches the
same output at 894 ps. With the link drivers the flit launch leaves at 597 ps
against 555 ps and a passing flit crosses the router in 171 ps against 170 ps,
with the link load and the slew at the end of the wire. After sizing the flit
launch meets its budget by 1 ps, the feedthrough misses by 1 ps, and the setup
request misses by 239 ps on the path from an incoming token. The synthesis document
(Results) lists every link path group of ``make synth-router``.

The link paths below were measured with ``make synth-bypass`` on the
synthesized netlists before and after the link drivers, with link wires at
the node pitch (346 and 348 um, from the router and compute node areas).

.. list-table::
   :header-rows: 1

   * - Path
     - Without link drivers
     - With link drivers
   * - Setup across three links: candidate register, qualification, setup
       request wires, distance ranking, decision register
     - -467 ps
     - -474 ps
   * - Setup across four links
     - -555 ps
     - -563 ps
   * - Traversal across four links: grant register, crossbar, three bypass
       multiplexers and link buffers, write buffer, buffer write
     - -568 ps
     - +246 ps

The link buffer takes the feedthrough of a bypassed router from 330 ps to
153 ps and the launch from 733 ps to 568 ps, and the write buffer cuts the
pins at the end of each link from 12.2 fF to 3.3 fF, which takes the wire from
175 ps to 140 ps. The setup paths fail by the time that qualification takes
before the setup request leaves (1,538 ps against 556 ps).
