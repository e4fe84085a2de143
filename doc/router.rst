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

This section is the planned pipeline for 2,222 ps at the ASAP7 slow corner. It
is a design for review and is not yet the RTL, which still works as the
sections above describe. The plan keeps two cycles per stop, so the zero-load
figures do not change, and it keeps every rule of allocation, bypass, credits,
landing slots and aging that verification checks now. What changes is which
register each decision leaves from. Setup requests leave from a register loaded
at the end of allocation, the injection-time tier gives way to a priority
register per VC, and the link drivers are sized for the wire.

Stages
~~~~~~

Every router runs three stages in every cycle ``t``. Allocation (A) picks and
qualifies the candidates of cycle ``t + 1``. Setup (S) sends the setup requests
of the candidates of cycle ``t``, ranks them at every router on their paths and
registers the grants. Traversal (T) moves the flits granted in cycle ``t - 1``.
A flit that lands is allocated in its traversal cycle, as it is now.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Stage
     - Work
     - Registered at the end of the cycle
   * - A
     - Offer one flit per input VC, rank by the priority registers, pick one VC
       per input and one input per output, qualify the winner against
       registered credit, token and output VC state
     - Candidate register (``cand_q``), setup request register (``ssr_q``),
       front bits of each candidate, rotation pick, arbiter pointers
   * - S
     - Drive ``rtr_link_ssr`` and ``rtr_link_hint`` from flops, rank requests
       by distance at every router, check the local candidate against the
       registered state and the returns of this cycle, grant
     - Grant register and its copies, crossbar and bypass selects and their
       copies, bypass decisions, credit and token counters, output VC owners,
       front and priority registers of every VC, wait counters, returns
   * - T
     - Read the head register, cross the crossbar and up to ``HOP_LIMIT``
       links, write the flit where it stops
     - Input buffer entries, held plans, fill of every VC

The outputs that cross the router boundary or drive wide multiplexers are
taken straight from flops:

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven by
     - Loaded in
   * - ``rtr_link_ssr`` (every field but ``valid``)
     - ``ssr_q`` of the mesh output
     - A
   * - ``rtr_link_ssr.valid``
     - ``ssr_q.valid`` and the front condition, two gates after flops
     - A and S
   * - ``rtr_link_hint``
     - ``cand_q``
     - A
   * - VC read multiplexer selects
     - ``alloc_input_grant_q``, one copy per 64-bit slice of the flit
     - S
   * - Crossbar selects
     - ``alloc_xbar_select_q``, one copy per 64-bit slice
     - S
   * - Bypass multiplexer selects
     - ``expect_pass_q``, one copy per 64-bit slice
     - S
   * - ``rtr_link_credit``, ``rtr_link_token``
     - ``credit_return_q``, ``token_return_q``
     - S

The bypass multiplexer is placed at the link driver. It drives only a link
buffer of the ``wp_link_buf`` wrapper, which has a plain behavioural model and
an ASAP7 version with one ``BUFx12f_ASAP7_75t_R`` per link bit, in the same way
as the clock gates of ``wp_reg_array``. The write fan-out of an input link
gets its own buffer, so the multiplexer input sees one pin.

Allocation
~~~~~~~~~~

Allocation keeps its order of tiers: resources held or due, the rotation pick,
the aged bit, traffic class, urgency, then round robin among equals. The
injection-time tier is replaced by a wait class, and the pairwise compare of
16-bit injection times leaves the router.

**Front and priority registers.** At the end of every cycle each input VC
registers a description of its front flit for the next cycle (``front_q``)
and of the flit behind it (``next_q``). Each holds the valid, head and tail
bits, the position and the plan (route, ``hops``, urgency, ``dst_x``,
``dst_y``). Both are loaded from the head register, the slots, the registered
bypass decision and the valid bit of the arriving flit. The setup grant of the
VC selects the copy shifted by one flit, so the grant adds one multiplexer at
the end of the setup path and none to allocation. A landing flit is described
by the registered decision, as it is now.

Beside them every VC keeps a priority register (``prio_q``):

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Loaded when the flit becomes the front flit
     - Updated while it waits
   * - ``aged``
     - 1
     - 0
     - set after ``T(c) + 1`` lost eligible cycles (Aging), cleared by the
       grant
   * - Traffic class
     - 1
     - constant, from the VC number, not stored
     -
   * - ``urgency``
     - ``URGENCY_W`` (2)
     - from the plan of the flit (a body flit has its packet's)
     - not changed
   * - ``wait``
     - 3
     - 0
     - the bit length of the wait counter, capped at 7

A flit becomes the front flit when the grant of the flit ahead of it is
registered, or when it is written into an empty VC. The wait counter is the
counter of lost eligible cycles that aging already keeps, so the wait class
grows only in cycles in which the flit held its resources and lost. The class
is 0 with no loss, 1 after one, 2 after two or three, 3 after four to seven,
and so on up to 7 after 64 or more. Each class therefore stands for twice the
waiting time of the one below it, which is the coarse age that age-weighted
round robin needs. The wait class is the same for every class threshold and
needs no divider.

The key of an offered flit is ``{aged, latency class, urgency, wait}``, 7 bits.
As now, an aged flit ranks only by the rotation and round robin, so its key
is ``{1, 0, 0, 0}``. A flit offered behind its own candidate (``next_q``) and a
landing flit start with the key ``{0, class, urgency, 0}``. Among flits with
equal keys the arbiter pointers decide, so two flits in the same wait class
take turns. The wait counter is kept per VC, not per flit, and is cleared by
every grant, which is the current rule.

**Side-by-side offers.** Whether a VC offers its front flit or the flit behind
it depends on whether its front flit is this cycle's candidate. That bit
(``own``) compares the VC and position of the candidate with ``front_q``, which
already holds the grant of the cycle before, so it takes about three gates
after flops and is the latest input of allocation. Whether the candidate
applies its spend, claim and release to the allocation view (``applies``)
adds the check of its output VC on the registered owner.
Allocation therefore forms, for every VC, the request, the resource rank and
the key for both offers, and for every output VC the credit, token and owner
view with and without the candidate's effects. The late bits only select. The
order of every pair of offered flits is formed on the 7-bit keys once the
``own`` select has been made, and the two upper tiers join it last.

**Rotation keep.** The keep decision of the rotation pick is computed at the
start of the next cycle from the registered picks (input picks, outputs won
and the waiting mask), instead of at the end of allocation. The rotation pick
joins the tiers after the request and rank are formed, so the decision moves
off the worst path without changing any pick.

**Qualification.** The winner of each output is qualified in the same cycle,
and ``ssr_q`` is loaded with its request. The qualification of every input VC
is formed beside input arbitration and is selected by the input and output
picks, so it adds two gates after the output pick. A winner qualifies when its
output VC suits it in the allocation view (free for a head, held by its own
input for a body flit) and it holds its resource:

* a credit, when the registered count less the candidate's spend in the view,
  plus a credit pulse arriving in this cycle, is at least one, or when a credit
  return is due (the output VC spent a credit at the end of cycle ``t - 2``,
  and a spent token brings back no credit),
* the landing token, when its ``hops`` exceed 1 and the token is registered or
  arrives in this cycle and the candidate does not take it in the view, or
  when the candidate takes it with a planned stop beyond the next router, so
  that its straight-back return is due in cycle ``t + 1``.

A winner with the token, held or due, is sent with the ``hops`` of its plan.
A winner without a token but with a credit, held or due, is sent with a
``hops`` of 1. A winner that holds nothing is not sent and its output is left
to passing requests, as a candidate that fails qualification is now.
Returns that arrive in cycle ``t`` join the qualification after the picks and
do not reach the arbiters, so no port input lies in front of arbitration.

**Front condition.** ``ssr_q.valid`` is sent only while the candidate is still
the front flit of its VC. Each candidate is registered with two bits and one
mask. ``stored`` marks a flit that is stored or lands by the end of the cycle,
``behind`` marks a flit that stands behind the previous candidate of its VC,
and a one-hot mask names the output of that previous candidate. The setup
stage registers which outputs granted a local flit (``won_q``). The request is
valid when ``ssr_q.valid`` and ``stored`` are set and either ``behind`` is
clear or the output of the previous candidate is in ``won_q``. These are flops,
so ``valid`` leaves two gates after the clock. A candidate that fails this
condition sends nothing, which is what a candidate that fails the position
check does now.

Setup and the grant check
~~~~~~~~~~~~~~~~~~~~~~~~~

The distance ranking and the bypass rules do not change. Every router ranks the
requests of its links as the Bypass control section describes, with the
local request now taken from ``ssr_q`` and the front condition.

The local candidate is granted when it is the top request of its outgoing link
(on the local output it always is) and passes the grant check. The grant check
is the current qualification on registered state. It needs the front
condition, a credit (registered count or a pulse arriving now) or the token
(registered or arriving now) as the request's ``hops`` requires, and the
output VC free for a head or held by its own input for a body flit. All of
these are ready by about a quarter of the cycle and meet the ranking result in
the last gate before the grant register.

A sent request whose candidate fails the grant check is **withheld**. The
router sends no flit, spends nothing, claims nothing and does not advance the
buffer. It gives its outgoing link to no other request, because a lower-ranked
request is never promoted. The routers downstream saw the request and ranked it,
so for them it is a granted request whose flit does not come, the case that the
bypass rules already handle. A router that let it pass hands back its credit or
token and releases a claimed output VC at the end of the traversal cycle
(Murphi models document, Bypass rules, rule 9), and a router that expected to
write it writes nothing. A withheld candidate costs its VC two setup cycles,
like a candidate that is not granted.

Every reservation is still made when the setup decision is registered, and
every spend is checked against the state of its own setup cycle. The rule "no
flit arrives at a full buffer" therefore rests on the grant check exactly as
it rests on qualification now. The qualification in allocation only decides
which requests are sent.

Returns between qualification and setup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Between the qualification of a candidate in cycle ``t`` and its grant check in
cycle ``t + 1``, resources can come back or be taken. The table gives the rule
for each.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Resource
     - Counted by qualification in ``t``
     - Change before the grant check
     - Rule
   * - Credit
     - registered count, less the candidate of ``t`` if it applies, plus a
       pulse arriving in ``t``, or a return due in ``t + 1``
     - a pulse arriving in ``t + 1``, a hand-back at the end of ``t``, a spend
       by a passing grant at the end of ``t``
     - A pulse or hand-back that the request did not count is counted by the
       grant check or by the next qualification. A spend by a passing grant is
       seen by the grant check, which withholds.
   * - Landing token
     - registered bit or a pulse arriving in ``t``, unless the candidate of
       ``t`` takes it, or the straight-back return of that candidate, due in
       ``t + 1``
     - a straight-back or refill pulse in ``t + 1``, a hand-back at the end of
       ``t``, a spend by a passing grant at the end of ``t``
     - As for credits. A pulse for a request that was withheld is absorbed, as
       shown below.
   * - Output VC
     - registered owner, claimed or released by the candidate of ``t`` if it
       applies
     - a release by a passing tail or a hand-back at the end of ``t``, a claim
       by a passing head at the end of ``t``
     - A release is used by the next qualification. A claim is seen by the
       grant check, which withholds.

The rule is conservative because every spend, claim and buffer advance is made
only on the registered state of the setup cycle and the returns that arrive in
it. The request may run ahead of a return that is due, but the spend does
not, so a credit that comes late is used a cycle later and a credit that is
missing is never used. A return is counted once, when it is registered. The
qualification adds the pulse of its own cycle only to its decision to send,
not to the counter.

A withheld request can make the next router send a straight-back token that the
sender did not lend. This cannot create a second token. The next router lets a
request pass only when its own input VC is empty and has no write registered
for this cycle (rule 2 of the bypass rules). If the sender withholds because
the token was taken at the end of cycle ``t``, the flit that took it either
passed the next router, whose straight-back return then arrives in ``t + 1``
and passes the grant check, or was cut short there, which registers a write on
the same VC and stops the withheld request at the next router. A withheld
request with the token present returns a token to a sender that holds it, and
the return is absorbed. A candidate that fails the front condition sends
nothing. The check for a registered write in rule 2, which the Murphi models
document describes as implied by the other rules, becomes necessary with this
pipeline, and the Murphi model must show it.

The credit loop stays at three cycles. For one VC streaming one flit per cycle
on three credits from router U to router D:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Router U
     - Router D
   * - 1
     - S of flit 1, credit spent at the end (two left)
     -
   * - 2
     - S of flit 2 (one left), A qualifies flit 3 on the last credit
     - T of flit 1, allocated as a landing flit, ``ssr_q`` loaded
   * - 3
     - S of flit 3 (none left), A qualifies flit 4 on the return due from the
       spend of cycle 1
     - S of flit 1, grant registered with its credit return
   * - 4
     - the pulse arrives, the grant check of flit 4 counts it, S of flit 4
     - T of flit 1, credit pulse on ``rtr_link_credit``

From cycle 4 on every request of U is sent on a due return and granted on the
pulse of its own setup cycle, so the stream keeps 1.000 flit per cycle. A
stream that passes the next router with the landing token runs the same way
on the straight-back return, which is due one cycle after the spend. Toward
the node the router holds four credits, one more than the loop needs, so an
ejection stream keeps its rate without a due return when the node pops each
flit in the cycle after it is written.

Carried-over rules
~~~~~~~~~~~~~~~~~~

**Agreement between neighbours.** Both ends of a link see the same request
wires, now from ``ssr_q`` after the front condition, and rank them by the one
static order. The front condition is applied before the wire, so both ends
also see the same ``valid``. A withheld request is ranked like any other and
sends no flit, and the bypass agreement assertion (nothing arrives where
nothing is expected) still holds.

**Landing slots.** A flit cut short still takes the landing slot of its VC
when it arrives, on the token spent by the grant of the router that sent it. A
withheld request never arrives, so it takes no slot. A freed slot still
refills the landing reserve before it returns a credit, from the registered
grant.

**Held routes.** A head seen on an input link still sets the held plan of its
VC, and a withheld head is not seen, so it changes nothing. The registered
decision still carries the plan of a passing or landing head for ``front_q``
and ``next_q``.

**Latency hints.** A latency-class candidate still drives ``rtr_link_hint``
from ``cand_q`` in its setup cycle, whether it is sent, withheld or fails the
front condition, and the receivers apply it to the allocation of the next
cycle. Hints stay off the ranking.

**Stop for passing heads.** The mask of output VCs that an aged head waits for
is formed from ``prio_q.aged`` and ``front_q`` of every VC, which are flops, in
place of the head registers.

**Reset.** ``front_q``, ``next_q``, ``prio_q``, ``ssr_q``, ``won_q``, the
candidate front bits and every select copy are control state and reset to
empty, invalid or 0 with ``rst_noc_n``. The one reset synchronizer of
``wp_mesh`` releases every router in the same cycle, so no router sees a
request from a neighbour that is still in reset. The first allocation after
reset finds empty VCs, and a flit takes part in setup two cycles after it is
written, as it is now. A reset in mid-traffic loses the flits in flight,
as the specification states for a network reset, and no router holds a
request or select from before it.

Worked cases
~~~~~~~~~~~~

The cases use a row of routers R0 to R4 from west to east, a hop limit of four
and single-flit packets. Cycle ``t`` is the allocation cycle of the request in
question, and you can follow each case through the rules above cycle by
cycle.

**Withheld request and consensus.** R1 qualifies A (VC 2, ``hops`` 3, to R4) in
``t`` on its landing token for R2. At the end of ``t`` an aged flit P from R0,
which outranks R1's candidate of that cycle, passes R1 and takes the token. R2
cuts P short onto its west VC 2. In ``t + 1`` A's request is on the wires. R1's
grant check finds no token, because none is registered and P sent no
straight-back return, so R1 withholds A and leaves its east link idle. R2 sees
A as the top request of its west link, but a write of VC 2 is registered
there for this cycle, so A cannot pass and R2 expects to write it. R3 sees A
from distance 2 and may let it pass on its own checks, spending its credit
toward R4. In ``t + 2`` no flit comes. R2 writes nothing, R3 hands back its
credit, and R4 writes nothing. Every router ranked the same requests, and no
token came back to R1 for A.

**Cut short onto the last landing slot.** R2's west VC 3 holds three flits and
its landing slot is free, and R1 holds the token. R1 sends B (VC 3, ``hops``
2) in ``t + 1`` and spends the token when its grant is registered. R2 gives
its east link to its own aged flit, so B is cut short and lands in the fourth
slot at the end of ``t + 2``. R1 sends its next VC 3 flit C on the
straight-back return that B's spend makes due, and withholds it in ``t + 2``
because no return comes. R2 has B's write registered on VC 3, so C cannot
pass and nothing arrives, and the full VC receives no flit. The token comes
back only when R2 frees a VC 3 slot, which refills the landing reserve first.

**Return in the qualification cycle.** Head H at R0 (VC 0, to R1) has no
credit, and R1 registers a VC 0 grant at the end of ``t - 1``, so the credit
pulse reaches R0 in ``t``. H is offered at the pending rank, wins its output
and qualifies on the pulse, so its request is sent in ``t + 1`` and is granted
on the registered count. If the pulse came in ``t + 1`` instead, H would send
nothing in ``t + 1`` and would be sent in ``t + 2``. A landing token that R1
returns straight back in ``t`` is counted the same way.

**Aged head against a stream.** H waits at R1's local input for east VC 2 while
two-flit packets from R0 to R3 stream past on VC 2. Until H is aged a passing
head can claim the VC after each tail. Once ``prio_q.aged`` is set, every
passing head on that VC is cut short at R1 onto its landing slot. The rotation
pick reaches H within the bound, H is qualified on its credit, which no
passing flit can now take, and an aged local request at distance 0 wins the
ranking, so H is granted in the cycle after its allocation.

**Reset in mid-traffic.** ``rst_noc_n`` falls while A is on the wires and a
flit is crossing three links. Every ``ssr_q``, select copy, decision and
counter resets at once, so the links go idle and the flit is lost, as the
specification allows for a network reset. After the synchronized release, every
router starts with empty VCs, three credits and the token on every mesh output,
and a flit that the node writes in the first cycle takes part in setup in the
third.

Head-of-line bound
~~~~~~~~~~~~~~~~~~

The bound of unbroken eligibility stays ``N(c) = T(c) + 44`` with a hop limit
above one and ``T(c) + 22`` in the minimum build, with eligibility defined in
the setup cycle as now. Allocation still runs one cycle ahead, a pick still
stays in use for at most two allocation cycles, and a withheld candidate costs
the same two cycles as one that is not granted.

An aged pick is never withheld. It holds its resource in the allocation view,
so it qualifies. While it is aged no passing head is let through to its output
VC, and a passing body flit moves only while its own packet holds that VC, so
no flit of another packet can take its credit, token or output VC at the end
of the allocation cycle. The local candidate beside it is already in the view.
It is granted because an aged local request at distance 0 wins every ranking.
The lower tiers do not enter the argument, so the wait class leaves the bound
unchanged. The limit of four lost claims after aging holds for the same reason.

Budgets
~~~~~~~

The budgets below are estimates, and none comes from a placed netlist. Where a
part of the current allocation path stays (both arbitration stages and the
output rank), its delay is the segment of the current worst path in ``make
synth-router``, as synthesized. New parts are counted in gates with the delays
of the ASAP7 slow-corner Liberty tables at about 30 ps input slew and 2 fF of
load, which give about 30 ps for a two-input gate, 45 to 55 ps for an AND-OR
gate and 100 ps from clock to output for a flop. The link and ranking figures
are those of ``make synth-bypass``. A wire inside the router is taken as a net
across half the block (about 95 um) with the signal resistance and capacitance
of the platform's ``setRC.tcl``, which adds about 45 ps behind a buffer.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12

   * - Allocation, flop to flop
     - Gates
     - Estimate (ps)
     - Ends at (ps)
   * - Front, priority and count registers, clock to output
     - 1
     - 100
     - 100
   * - Credit, token and owner view, route select, request and rank for both
       offers
     - 8
     - 350
     - 450
   * - Select by ``own`` and ``applies``
     - 1
     - 50
     - 500
   * - Upper tiers joined to the key order
     - 3
     - 120
     - 620
   * - Input arbitration (measured segment)
     - 5
     - 235
     - 855
   * - Output rank, pair order selected by the input picks (measured segment)
     - 11
     - 460
     - 1,315
   * - Output arbitration (measured segment)
     - 6
     - 348
     - 1,663
   * - Winner and qualification select into ``cand_q`` and ``ssr_q``, setup
       time
     - 2
     - 115
     - 1,778
   * - Wire, four nets across half the block
     -
     - 180
     - 1,958

The allocation stage comes to about 1,960 ps against 2,222 ps, with about 9
percent of it in wire. In the current RTL the same stages take 2,728 ps, of
which the candidate check and offered flit take 514 ps and the pair order with
the time compare 757 ps. The returns of the allocation cycle reach the
qualification select by about 450 ps, well before the picks.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12

   * - Setup across four links
     - Gates
     - Estimate (ps)
     - Ends at (ps)
   * - ``ssr_q`` clock to output, front condition
     - 3
     - 190
     - 190
   * - Output driver into the first pitch
     - 1
     - 70
     - 260
   * - Four pitches of wire (178 ps each, measured)
     -
     - 712
     - 972
   * - Repeaters at the three routers passed
     - 3
     - 150
     - 1,122
   * - Distance ranking, pass checks, decision register (measured)
     - about 14
     - 695
     - 1,817

The setup request leaves at about 260 ps against its budget of 556 ps (now
1,364 ps), and the path across four links comes to about 1,820 ps, 39 percent
of it wire. Hints leave ``cand_q`` through the same driver at about 170 ps
against their 333 ps. The grant check is ready at about 480 ps (returns by
333 ps and three gates) and does not lengthen the path. The front and priority
registers take the grant through one more multiplexer and close at about
1,870 ps.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12

   * - Traversal across four links
     - Gates
     - Estimate (ps)
     - Ends at (ps)
   * - Select copy, clock to output, and its buffer into 64 loads
     - 2
     - 155
     - 155
   * - VC read multiplexer
     - 2
     - 110
     - 265
   * - Crossbar
     - 2
     - 120
     - 385
   * - Bypass multiplexer and link buffer into 74 fF
     - 2
     - 120
     - 505
   * - Four link wires (181 ps each, measured)
     -
     - 724
     - 1,229
   * - Three feedthroughs, bypass multiplexer and link buffer each
     - 6
     - 360
     - 1,589
   * - Capture, slot write (measured, unchanged)
     - about 8
     - 437
     - 2,026

The traversal comes to about 2,030 ps, 36 percent of it wire. The launch ends at
505 ps against the flit output budget of 667 ps, and a feedthrough takes
120 ps against its 222 ps. The current launch takes 721 ps and a feedthrough
332 ps, because the bypass multiplexer drives the 74 fF link itself.

Effects
~~~~~~~

**Zero load.** A single-flit packet from (0,0) to (5,5) still makes four
stops, at (4,0), (5,0), (5,4) and (5,5), and each stop takes a setup and a
traversal cycle:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 1
     - S at (0,0), request with ``hops`` 4 from ``ssr_q``
   * - 2
     - T to (4,0), where A qualifies the landing flit and loads ``ssr_q``
   * - 3, 4
     - S at (4,0) with ``hops`` 1, T to (5,0)
   * - 5, 6
     - S at (5,0) with ``hops`` 4, T to (5,4)
   * - 7, 8
     - S at (5,4) with ``hops`` 1, T and write at (5,5)

The default build stays at 8 cycles. The minimum build keeps allocation in the
setup cycle, with the priority register in place of the time tier, and stays
at 20 cycles.

**Credit loop.** A VC streaming one flit per cycle keeps 1.000 flit per cycle
on three credits, as the credit loop table shows.

**Saturation throughput.** The plan is expected to lower uniform saturation
slightly. Two effects cost throughput. A withheld request idles its outgoing
link and the links that routers downstream granted to it, which happens when
a passing grant takes the candidate's last credit, token or output VC in the
cycle before its setup, or when a due return is late. A return that is not due
is used one cycle later than now. The wait class changes only the order
among flits of equal rank and not how many are granted, so it is neutral to
first order. None of the changes is expected to raise it. Uniform saturation
is 0.347 now against the target of 0.35, so the target must be measured at
the step that brings the new setup, with a counter of withheld requests.

**Cells.** The current router synthesizes to 100,647 cells:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Share
   * - Input buffer arrays (20 ``wp_reg_array``, 23,200 flops, 80 clock gates)
     - 23,300
     - 23%
   * - Input units, multiplexers and control (five)
     - 45,793
     - 45%
   * - Allocation with its ten arbiters
     - 19,729
     - 20%
   * - Crossbar and bypass multiplexers
     - 4,639
     - 5%
   * - Setup
     - 3,557
     - 4%
   * - Bypass control
     - 2,746
     - 3%
   * - Credits and landing tokens
     - 882
     - 1%

The plan removes what the new pipeline does not need and adds its registers.
Flops are counted from the field widths, and logic at about four cells per
multiplexed bit, the ratio of the current input units.

.. list-table::
   :header-rows: 1

   * - Change
     - Cells (estimate)
   * - Injection time taken out of the 80 buffer entries, the 20 held
       registers and the front and behind multiplexers
     - -6,600
   * - Pairwise compare of 16-bit times (190 pairs at about 30 cells) replaced
       by 7-bit key order (about 12 cells a pair)
     - -3,400
   * - Fill and read copies of the allocator
     - -300
   * - ``front_q``, ``next_q`` and ``prio_q`` with their input multiplexers
     - +2,000
   * - ``ssr_q``, front bits, ``won_q`` and select copies
     - +300
   * - Link buffers, 261 bits on each mesh output
     - +1,040

This comes to about 93,700 cells. The head register makes every VC refill it
from the slots through a 290-bit multiplexer, which is the largest single item
of the input units. A circular buffer read through a one-hot pointer would
save about 10,000 more cells at about 60 ps on the traversal. It is left as
the last step and is taken only if the traversal keeps that margin after
placement.

RTL changes
~~~~~~~~~~~

Each step lands alone with its tests passing and its figures measured.

#. Model. The Murphi bypass model takes the request from the candidate
   register, adds the grant check, withheld requests and requests sent on a
   due return, and checks that a straight-back token arrives only for a
   sender's own grant or while the sender holds the token. Each
   counterexample becomes a mesh case.
#. Link drivers (``wp_router_xbar``, ``wp_router``, new ``wp_link_buf``).
   Bypass multiplexer at the link buffer, select copies per 64-bit slice,
   buffered write fan-out. No grant changes, so every test passes unchanged.
   ``make synth-bypass`` measures the traversal.
#. Priority register (``wp_router_input``, ``wp_router_setup``,
   ``wp_router_alloc``, ``wp_pkg``). ``front_q``, ``next_q`` and ``prio_q``,
   the wait class from the wait counter, the 7-bit key order in place of the
   time tier, the injection time removed from the entries and from
   ``rtr_front_t``. The minimum build takes the same key. The router
   testbench and the head-of-line checkers run unchanged, the proofs of the
   minimum build are rerun, and the isolation and saturation figures are
   measured.
#. Side-by-side allocation (``wp_router_alloc``). Offers and views formed for
   both cases and selected by ``own`` and ``applies``, rotation keep from the
   registered picks. No grant changes. A lockstep run against the previous
   RTL compares every candidate, and ``make synth-router`` measures the
   allocation stage.
#. Setup from flops (``wp_router_alloc``, ``wp_router_setup``,
   ``wp_router_credit``, ``wp_router_bypass``, checker). Qualification moves
   into allocation, ``ssr_q`` drives ``rtr_link_ssr``, the grant check and
   withheld requests go into setup, and the token due rule into the credit
   unit. New directed cases cover a credit taken by a passing flit between
   qualification and setup, a due token whose flit was cut short at the next
   router, a withheld head that a neighbour let pass, and the stream of one
   flit per cycle. The checker gains the withheld-request and token
   assertions.
#. Circular input buffers (``wp_router_input``), only if the margin allows.

Open questions
~~~~~~~~~~~~~~

* The withheld rate under uniform traffic is not known, and saturation,
  already below its target, may fall further.
* The wait class counts waiting at one router. Whether the isolation figure
  moves from its 11 cycles is measured in step 3.
* The minimum build has never been timed. Its allocation stays in the setup
  cycle, with returns from the ports in front of it.
* The SDC lets a setup request reach its sink by 45 percent of the cycle.
  Across four measured pitches it arrives at about 1,120 ps, after that
  budget but within the cycle. The budget is kept, and both methods pass.
* The wire figures inside the router are estimates until the router block is
  placed.
* If withheld requests on late due returns cost too much throughput, the
  ``valid`` of a request sent on a due return can be gated by the pulse of its
  own setup cycle. The request would then leave at about 570 ps, 15 ps past
  its output budget, and the setup path across four links would grow by about
  190 ps (estimates from the same gate delays).

Timing
------

``make synth-router`` synthesizes and times the router block, and ``make
synth-bypass`` times the bypass paths of a row of routers with link wires at
the node pitch. The synthesis document gives the method.

With a hop limit above one, no path from a port input runs through allocation.
Allocation is a flop-to-flop path from the buffer state, the credit counters,
the output VC state and the candidate register to the candidate register. The
setup path starts at the candidate register and the returns, which arrive by
15 percent of the cycle, and runs through qualification to the setup request,
which leaves by 25 percent. It then crosses up to ``HOP_LIMIT`` links of
setup-request wire, the distance ranking of the downstream routers and their
decision registers. The plan of a landing or passing head is computed beside
the ranking. Hints leave the candidate register. The router constraints carry
these budgets.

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
The front condition of the candidate's effects and the stop for passing heads
cost 57 ps as synthesized and 76 ps after sizing, on the same worst path.

.. list-table::
   :header-rows: 1

   * - Router
     - Cells
     - Worst path
     - Slack, synthesized and sized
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
(``rtr_link_ssr``), which leaves qualification at 885 ps against its budget of
556 ps as synthesized (measured on the router with buffers with enables).

The link paths below were measured with ``make synth-bypass`` on the
synthesized netlist with link wires at a node pitch of 384 um, before the
injection-time tier and the allocation-only hint rule were added.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - Setup across three links: candidate register, qualification, setup
       request wires, distance ranking, decision register
     - -372 ps
   * - Setup across four links
     - -539 ps
   * - Traversal across four links: grant register, crossbar, three bypass
       multiplexers, buffer write
     - -657 ps

A bypass multiplexer needs 332 ps to drive one link, so the traversal needs
stronger drivers than the unsized netlist has.
