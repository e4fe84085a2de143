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
built, and the rest of the RTL still works as the sections above describe.
The plan keeps two cycles per stop and every rule of allocation, bypass,
credits, landing slots and aging that verification checks now. What changes is
the register that each decision leaves from. Setup requests leave from a
register loaded at the end of allocation, the injection-time tier gives way to
a priority register per VC, and the link drivers are sized for the wire.

Stages
~~~~~~

In every cycle ``t`` a router allocates and qualifies the candidates of
``t + 1`` (A), sends, ranks and grants the setup requests of the candidates of
``t`` (S), and moves the flits granted in ``t - 1`` (T). A landing flit is
allocated in its traversal cycle, as now.

===== ============================================= ===============================================
Stage Work                                          Registered at the end of the cycle
===== ============================================= ===============================================
A     Offer one flit per input VC, rank by the      ``cand_q``, ``ssr_q``, front bits of each
      priority registers, pick one VC per input and candidate, rotation pick, arbiter pointers
      one input per output, qualify the winner
S     Drive ``rtr_link_ssr`` and ``rtr_link_hint``  Grant register and its copies, selects, bypass
      from flops, rank by distance, run the grant   decisions, credit and token state, output VC
      check, grant                                  owners, ``front_q``, ``next_q``, ``prio_q``,
                                                    wait counters, returns
T     Read the head register, cross the crossbar    Buffer entries, held plans, fill of every VC
      and up to ``HOP_LIMIT`` links, write the flit
      where it stops
===== ============================================= ===============================================

============================================ =================================================
Signal                                       Driven by
============================================ =================================================
``rtr_link_ssr``                             ``ssr_q``, ``valid`` gated by the front condition
``rtr_link_hint``                            ``cand_q``
VC read, crossbar and bypass selects         ``alloc_input_grant_q``, ``alloc_xbar_select_q``,
                                             ``expect_pass_q``, one copy per 64-bit slice
``rtr_link_credit``, ``rtr_link_token``      ``credit_return_q``, ``token_return_q``
============================================ =================================================

The bypass multiplexer is placed at the link driver and drives only the link
buffer of ``wp_link_buf`` (one ``BUFx12f_ASAP7_75t_R`` per bit in ASAP7). The
write fan-out of an input link gets its own buffer.

Allocation
~~~~~~~~~~

Allocation keeps its tiers (resources held or due, rotation pick, aged bit,
traffic class, urgency, round robin), with a wait class in place of the
injection time.

At the end of every cycle each input VC registers its front flit for the next
cycle (``front_q``) and the flit behind it (``next_q``), loaded from the head
register, the slots and the registered bypass decision. The setup grant
selects the copy shifted by one flit, which adds one multiplexer to the setup
path and none to allocation. Beside them each VC keeps ``prio_q``:

=========== ==== ===============================================================
Field       Bits Value
=========== ==== ===============================================================
``aged``    1    set after ``T(c) + 1`` lost eligible cycles, cleared by the grant
``urgency`` 2    from the plan of the front flit (a body flit has its packet's)
``wait``    3    bit length of the wait counter, capped at 7
=========== ==== ===============================================================

The wait class is 0 with no loss, 1 after one, 2 after two or three and so on,
up to 7 after 64 or more, and is 0 for a new front flit. The key of an offered
flit is ``{aged, latency class, urgency, wait}``, 7 bits. An aged flit has the
key ``{1, 0, 0, 0}``, and a flit offered from ``next_q`` or a landing flit
starts with a wait class of 0. Equal keys go to the arbiter pointers.

A VC offers ``front_q`` or ``next_q`` depending on whether its front flit is
this cycle's candidate (``own``), and the candidate's effects apply to the
view only where it is the front flit of its VC, passes its output VC check
and was sent with a valid ``ssr_q`` (``applies``, Murphi models document,
Bypass rules, rule 5). Both bits come late, so the requests, ranks, keys and
views are formed for both values and the bits only select. The rotation keep
is decided at the start of the next cycle from the registered picks.

**Qualification.** The winner of each output is qualified in the same cycle
and ``ssr_q`` is loaded with its request. A winner qualifies when its output
VC suits it in the view (free for a head, held by its input for a body flit)
and it has one of these resources:

======== ====================================== ===========================================
Resource Held                                   Due
======== ====================================== ===========================================
Credit   registered count less the view's       the output VC spent a credit at the end of
         spend, plus a pulse arriving in ``t``, ``t - 2`` and that grant was not handed back
         is at least one
Token    registered or arriving in ``t``, and   taken in the view by the candidate of ``t``
         not taken in the view                  with a stop beyond the next router, so its
                                                straight-back return is due in ``t + 1``
======== ====================================== ===========================================

The request is sent with these ``hops``:

======== ============================================ ===================================================
Winner   Planned ``hops``                             ``hops`` of 1
======== ============================================ ===================================================
Not aged token held or due                            otherwise, with a credit held or due
Aged     token held, or token due and no credit held  credit held and token not held, or credit due only
======== ============================================ ===================================================

A winner with no resource is not sent. Returns of cycle ``t`` join after the
picks and never reach the arbiters.

**Front condition.** Each candidate is registered with ``stored`` (the flit is
stored or lands by the end of the cycle), ``behind`` (it stands behind the
previous candidate of its VC) and a one-hot mask of that candidate's output.
Setup registers which outputs granted a local flit (``won_q``). The request is
valid when ``ssr_q.valid`` and ``stored`` are set and ``behind`` is clear or
the masked output is in ``won_q``. A candidate that fails sends nothing.

Setup and the grant check
~~~~~~~~~~~~~~~~~~~~~~~~~

The distance ranking and the bypass rules are unchanged, with the local
request taken from ``ssr_q``. The local candidate is granted when it is the
top request of its outgoing link (always on the local output) and passes the
grant check, which is today's qualification on the registered state: the front
condition, a credit or the token as its ``hops`` need (registered or arriving
now), and its output VC free for a head or held by its input for a body flit.

A sent request that fails the grant check is withheld. The router sends no
flit, reserves nothing and gives its link to no other request, and the routers
downstream treat it as a granted request whose flit does not come (Murphi
models document, Bypass rules, rule 9). A withheld candidate costs its VC two
setup cycles. Every reservation is still made at registration, so the rule
that no flit arrives at a full buffer rests on the grant check.

============= ================================================= =========================================
Resource      Change between qualification and setup            Effect
============= ================================================= =========================================
Credit        pulse in ``t + 1``, hand-back at the end of ``t`` counted by the grant check or the next
                                                                qualification
Credit, token spend by a passing grant at the end of ``t``      the grant check withholds
Token         straight-back or refill pulse in ``t + 1``        counted by the grant check, absorbed if
                                                                the request was withheld
Output VC     release by a passing tail or a hand-back          used by the next qualification
Output VC     claim by a passing head                           the grant check withholds
============= ================================================= =========================================

A withheld request can make the next router send a straight-back token that
the sender did not lend, but never a second token. The next router lets a
request pass only when its input VC is empty and has no write registered for
the cycle (rule 2 of the bypass rules). If the token was taken at the end of
``t``, the flit that took it either passed the next router, whose return
arrives in ``t + 1``, or was cut short there, which registers a write on that
VC and stops the withheld request. A return to a sender that holds the token
is absorbed. The check for a registered write is necessary here and in the
router as built, which has it. The Murphi model shows both (Murphi models
document, planted fault B4).

The spend history behind the due rule is two stages per output VC. A bypass
grant that is handed back clears its history bit at the end of the traversal
cycle. For example, R1 lets X (R0 to R2, VC 1) pass on its last credit in
``s``, X never comes, and R1 hands the credit back at the end of ``s + 1``.
Allocation in ``s + 2`` then counts no return due in ``s + 3``.

The credit loop stays at three cycles:

===== ================================================================ ======================================================
Cycle Router U                                                         Router D
===== ================================================================ ======================================================
1     S of flit 1, credit spent (two left)
2     S of flit 2 (one left), A qualifies flit 3 on the last credit     T of flit 1, allocated as a landing flit
3     S of flit 3 (none left), A qualifies flit 4 on the due return     S of flit 1, grant registered with its credit return
4     the pulse arrives, the grant check of flit 4 counts it           T of flit 1, credit pulse on ``rtr_link_credit``
===== ================================================================ ======================================================

One VC therefore streams 1.000 flit per cycle on three credits, and a stream
that passes the next router runs the same way on straight-back tokens.

Both ends of a link see the same request wires, ``valid`` included, and rank
them by the one static order. A withheld request never arrives, so it takes no
landing slot and sets no held plan. Hints still leave ``cand_q`` whether the
request is sent, withheld or fails the front condition. The stop for passing
heads reads ``prio_q.aged`` and ``front_q``. The new registers and every select
copy reset with ``rst_noc_n``, and a flit written in the first cycle after
reset takes part in setup in the third.

Worked cases
~~~~~~~~~~~~

The cases use a row R0 to R4 from west to east and a hop limit of four.

**Cut short onto the last landing slot.** R2's west VC 3 holds three flits and
its landing slot is free. R1 sends B (VC 3, ``hops`` 2) on the token. R2 cannot
let B pass, because its buffer of VC 3 is not empty, so B lands in the fourth
slot. R1's next VC 3 flit C is sent on the straight-back return that B made
due and is withheld, and R2 stops it too, because B's write is registered.

**Aged head behind a tail cut short downstream.** Head H (VC 2, to R3) waits
at R1's local input and is aged. R1 holds three credits and the token, and
R1's west VC 2 holds K0 and K (to R3), which stopped there earlier. K0 is
granted in ``t - 1`` and passes R2 on the token. In ``t`` K is granted on
K0's straight-back return, and H, offered once K releases VC 2 in the view,
qualifies. The token is only due, and H holds a credit, so H is sent with
``hops`` of 1. In ``t`` R2's own local flit outranks K, so K is cut short at
R2 and no token comes back. H passes its grant check on the credit in
``t + 1``. Sent with ``hops`` of 2 it would be withheld while eligible and
lose its rotation turn.

Head-of-line bound
~~~~~~~~~~~~~~~~~~

The bound stays ``N(c) = T(c) + 44`` with a hop limit above one and
``T(c) + 22`` in the minimum build, with eligibility defined in the setup
cycle as now. A withheld candidate costs the two cycles of one that is not
granted.

An aged pick that is eligible in its setup cycle is not withheld. It is sent
on a credit or token it holds whenever it holds one, and no flit of another
packet can take these between qualification and setup, because no head passes
to its output VC while it is aged and a passing body flit moves only while its
own packet holds that VC. The candidate of the allocation cycle is already in
the view, and an aged local request at distance 0 wins every ranking. An aged
pick that holds nothing is sent on a due return. If that return does not
come, the pick is withheld and loses its rotation turn, which costs an
eligible cycle only when a different return arrives in that setup cycle. This
case joins the assumptions of the bound and is not proved. The wait class is
below the tiers that the argument uses, so it leaves the bound unchanged.

Timing
~~~~~~

The budgets are estimates, none from a placed netlist. Measured rows are
segments of ``make synth-router`` and ``make synth-bypass``. New gates take
the slow-corner Liberty delays at 30 ps slew and 2 fF (30 ps for a two-input
gate, 50 ps for an AND-OR gate, 100 ps from clock to output), and a net across
half the router adds 45 ps. Every stage carries 100 ps of clock uncertainty.

================================================================== ===== ========== ============
Allocation, flop to flop                                           Gates Delay (ps) Ends at (ps)
================================================================== ===== ========== ============
Front, priority and count registers, clock to output               1     100        100
Views, route select, request and rank of both offers               8     350        450
Select by ``own`` and ``applies``, upper tiers                     4     170        620
Input arbitration, output rank, output arbitration (measured)      22    1,043      1,663
Winner and qualification select, setup time                        2     115        1,778
Wire, four nets across half the block                                    180        1,958
Clock uncertainty                                                        100        2,058
================================================================== ===== ========== ============

================================================================== ===== ========== ============
Setup, four links and the grant endpoints                          Gates Delay (ps) Ends at (ps)
================================================================== ===== ========== ============
``ssr_q`` clock to output, front condition, output driver          4     260        260
Four pitches of wire (178 ps each) and three repeaters             3     862        1,122
Distance ranking and pass checks to the local grant (measured)     13    668        1,790
Grant decode to the advance of each VC                             2     100        1,890
Buffering to about 44 selects                                      1     50         1,940
Net into the input unit, ``front_q`` multiplexer, setup time       1     120        2,060
Clock uncertainty                                                        100        2,160
================================================================== ===== ========== ============

================================================================== ===== ========== ============
Traversal, four links                                              Gates Delay (ps) Ends at (ps)
================================================================== ===== ========== ============
Select copy and its buffer, VC multiplexer, crossbar               6     385        385
Bypass multiplexer and link buffer into 74 fF                      2     120        505
Four link wires (181 ps each) and three feedthroughs               6     1,084      1,589
Capture and slot write (measured)                                  8     437        2,026
Clock uncertainty                                                        100        2,126
================================================================== ===== ========== ============

The grant check is ready at about 525 ps (returns by 378 ps and three gates)
and does not lengthen the setup path. The decision registers close at about
1,820 ps, and hints leave ``cand_q`` at about 170 ps. A request arrives from distance ``d`` at about ``260 + 178·d + 50·(d - 1)``
ps and a flit at about ``505 + 181·d + 120·(d - 1)`` ps. The router
constraints take these arrivals plus 50 ps:

============================== ========== ========== ========== ==========
Input delay (ps)               Distance 1 Distance 2 Distance 3 Distance 4
============================== ========== ========== ========== ==========
``link_rtr_ssr``               488        716        944        1,172
``link_rtr_flit``              736        1,037      1,338      1,639
============================== ========== ========== ========== ==========

The flit feedthrough from ``link_rtr_flit`` to ``rtr_link_flit`` gets at most
170 ps. ``rtr_link_ssr`` leaves by 556 ps (25 percent), hints by 333 ps, and
credits and tokens arrive by 378 ps (17 percent, up from 15). The 3x3 mesh of
``make pnr`` has no straight path over two links, so the three- and four-link
paths are signed off only against these constraints and the row of ``make
synth-bypass``.

Effects
~~~~~~~

**Zero load.** A flit from (0,0) to (5,5) still stops at (4,0), (5,0), (5,4)
and (5,5) with two cycles per stop, 8 cycles in all. The minimum build keeps
allocation in the setup cycle and stays at 20.

**Saturation.** Uniform saturation is expected to fall slightly, because a
withheld request idles its link and those granted to it downstream, and a
return that is not due is used a cycle later. It is 0.355 now against 0.35
(``make test``, test-top), so it is measured with a counter of withheld
requests at the setup step. If
withheld requests cost too much, ``valid`` of a request sent on a due return
can be gated by the pulse of its setup cycle, at about 190 ps more on the
four-link setup path.

**Hotspot share.** The wait class counts waiting at one router only. At a
merge where a west VC and a local VC of equal class and urgency are eligible
in every cycle, the order alternates whatever their injection times, where the
time tier favoured the older packet. The hotspot share is measured at the
priority register step. If it falls, the wait tier takes a coarse age carried
in the head flit instead, a 3-bit log2 of the cycles since injection.

**Builds of steps 3 and 5.** Each step was built twice, apart from the other
and on the router with the injection-time tier, and neither is in the RTL,
because each misses a figure that the router as built meets. The figures are
from the 6x6 harness at seed 1 (``make test-top HARNESS_SIZES=6x6``) and from
``make synth-router``:

================================ ======= ======= ========= ===================
Build                            Uniform Hotspot Isolation Worst path, ps
================================ ======= ======= ========= ===================
Router as built                  0.355   6.3%    9 cycles  -520, -358 sized
Priority register, first build   0.341   49.4%   10 cycles -359, -145 sized
Priority register, second build  0.334   29.8%   10 cycles -736, -437 sized
Setup from flops, first build    0.342   not run not run   -799, -521 sized
Setup from flops, second build   0.353   3.3%    10 cycles -762, -508 sized
================================ ======= ======= ========= ===================

The idle candidates that both first builds seemed to add were a misreading of
the probe of ``figure_uniform``. The router as built also leaves its east and
west links idle with a candidate that lacks its credit or token, in 10.8% and
12.9% of their setup cycles. The 0.8% quoted for it was only the part in which
an eligible flit waited at another input without a candidate.

The priority register loses the age order at merges. In its first build a
candidate without its credit made its VC offer the flit behind it, which then
failed the front check, so at router (0,1) the east input qualified in 94 of
its 2,761 candidate cycles against 710 of 2,495 for the north input, and the
initiators of row 1 fell short. The second build offers the front flit again
while the candidate lacks its resource, counting the returns of its setup
cycle. That brought row 1 within 5.8% of its share but put the credit return
on the allocation path (allocation -502 ps synthesized and -210 ps sized,
against -272 ps and -76 ps in the first build). The remaining shortfall is at
the far end of rows 4 and 5, because every router of column 0 splits its
output evenly between its two inputs (router (0,4) served row 5 450 times and
row 4 474 times, against configured rates of 53 and 60), where the
injection-time tier served the older request. The 99th-percentile latency of
the uniform case rose from 648 to 740 cycles in the latency class. In that
build ``router_single_flit_pass`` also lost its purpose at hop limit 4, because
the local head was granted on the first credit back and never aged. An age
since injection in the key on top of the second build is the remedy that
follows, and it has not been built.

Setup from flops first dropped a winner that held no credit or token at
qualification, so a return that arrived in its setup cycle went unused (0.93%
and 1.01% of the east and west setup cycles). The second build registers every
winner with its planned ``hops``, sends it when a return comes in its setup
cycle and takes a token that arrives then, otherwise falling back to one hop on
a credit. It meets the uniform, hotspot and isolation figures and passes every
router and mesh case that was run on it, and ``mesh_pass_two_stream_starve``
sees 24 stream passes against 40 on the router as built. Its setup-request
output leaves at 738 ps against 556 ps (910 ps as built), but qualification in
the allocation cycle lengthens the worst path, which runs from the candidate
position register through both arbitration stages and qualification into the
setup-request register. Without the priority register to shorten allocation,
setup from flops alone makes the router slower, so it is not kept. Its timing
was taken one RTL change before its last build, ``make synth-bypass`` was not
run on it, and its mesh testbench accepted a withheld request wherever the
grant check failed, a weaker check than the one of the router as built.

**Cells.** The router synthesized to 100,647 cells before the link drivers
(``make synth-router``). Logic is counted at four cells per multiplexed bit,
the ratio of the input units, and the link buffers row is measured.

=============================================================================== ======
Change                                                                          Cells
=============================================================================== ======
Injection time out of the buffer entries, held registers and multiplexers       -6,600
7-bit key order for the 16-bit time compare (190 pairs)                         -3,400
Fill and read copies of the allocator                                           -300
``front_q`` and ``next_q`` (19 bits each), ``prio_q`` (6 bits), 880 flops       +4,400
``ssr_q``, front bits, ``won_q`` and select copies                              +300
Link buffers, 261 bits per mesh output and per mesh input (measured)            +2,088
=============================================================================== ======

The router comes to about 97,150 cells. A circular input buffer read through a
one-hot pointer would save about 10,000 more for about 60 ps on the traversal.

RTL changes
~~~~~~~~~~~

Each step lands alone with its tests passing and its figures measured.

#. Model. The Murphi bypass model gains the candidate register, the grant
   check, withheld requests and both rows of the ``hops`` rule, and checks
   that a straight-back token comes only for the sender's own grant or while
   the sender holds it. Each counterexample becomes a mesh case. Done: the
   rules pass, and the trace of planted fault B4 is ``pipe_due_token_cut``
   (Murphi models document).
#. Link drivers (``wp_router_xbar``, ``wp_router``, ``wp_link_buf``) and the
   router constraints above. ``make synth-bypass`` measures the traversal.
#. Priority register (``wp_router_input``, ``wp_router_setup``,
   ``wp_router_alloc``, ``wp_pkg``), also in the minimum build, whose proofs
   are rerun. The isolation, saturation and hotspot figures and the cells are
   measured.
#. Side-by-side allocation (``wp_router_alloc``), compared candidate by
   candidate with the previous RTL in lockstep. ``make synth-router``
   measures the allocation stage.
#. Setup from flops (``wp_router_alloc``, ``wp_router_setup``,
   ``wp_router_credit``, ``wp_router_bypass``, checker). Qualification moves
   into allocation, the grant check and withheld requests into setup, and the
   due rules with the history clear into the credit unit. The checker asserts
   that an aged candidate holding a credit or token at qualification is never
   withheld and that no return is due for a handed-back grant. New mesh cases
   cover a credit taken between qualification and setup, a due token whose
   flit was cut short at the next router and a withheld head that a neighbour
   let pass (``pipe_credit_setup``, ``pipe_due_token_cut`` and
   ``pipe_withheld_head_pass``, which already run on the router as built),
   and the setup figures count withheld requests. ``make
   synth-router`` reports the grant endpoints.
#. Circular input buffers (``wp_router_input``), only if the traversal keeps
   its margin after placement.

The router of the minimum build misses by 389 ps as synthesized and 202 ps
after sizing (``make synth-router_min``, 94,659 cells), on the path from the grant register to the
credit counters, because its allocation stays in the setup cycle and keeps the
returns from the ports in front of it.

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
these budgets, with the arrivals by distance of the pipeline plan (Timing
above), as the synthesis document (Constraints) lists them.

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
