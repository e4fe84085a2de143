Router design
=============

The router (``wp_router``) moves flits through a setup cycle and a traversal
cycle. In the setup cycle the allocator picks at most one flit per output and
per input and registers the grant with every reservation it implies. In the
traversal cycle the granted flit is read from its head register, crosses the
crossbar and the link, and is written into the next input buffer at the end of
the cycle. The ports are listed in the microarchitecture specification (Router
pipeline). This page describes the units behind them and the rules that you
need to verify them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wp_router_input``
     - Four VC buffers of one input port, lookahead route, VC read multiplexer
   * - ``wp_router_alloc``
     - Eligibility, aging, input and output arbitration, distance arbitration,
       output VC ownership, grant registers
   * - ``wp_router_prio_arb``
     - Tiered round-robin arbiter used by both allocation stages
   * - ``wp_router_credit``
     - Credit counters per output and VC, credit returns of the inputs
   * - ``wp_router_xbar``
     - 5x5 crossbar on ``flit_t``, driven by the registered grant
   * - ``wp_mesh``
     - ``MESH_X`` by ``MESH_Y`` routers, links, credit wiring and edge tie-offs

In this version the router runs with a hop limit of one for every value of
``HOP_LIMIT``. The only effect of ``HOP_LIMIT`` above one is that the counters
toward mesh neighbours start at ``mesh_credits(HOP_LIMIT)`` (three), because the
fourth slot of every mesh input is held back as the landing slot.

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

The XY route is computed as the flit is written. For a head flit the input unit
looks up the column and row of ``dst`` in a constant table and compares them
with the router's own coordinates: east or west until the column matches, then
north or south, then local. A destination outside the mesh is sent to the local
port. The route is stored with the flit as a one-hot port mask, so the
allocator reads it directly in the next cycle. A head that is not also a tail
sets the held route and urgency of its VC, body flits take both from there,
and the tail clears them.

Allocation
----------

A flit at the head of a VC requests its output when it has a credit for that
output VC and, for a head flit, the output VC is not held. A body flit always
finds the output VC held by its own packet. Allocation is separable and takes
one cycle. First every input picks one of its requesting VCs, then every
output picks one of the inputs whose pick routes to it. Both stages use the
same order:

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

Waiting age enters the order through the aged bit and the rotation pick. Below
them the order is plain round robin.

The output winner then goes through the distance arbitration, which compares
candidates aged first and nearest first. The local winner is the candidate at
distance 0, and with a hop limit of one it is the only candidate, so it always
wins. The setup requests of the bypass control join this stage as candidates at
distance 1 to 3.

When the grant is registered, the credit of the output VC is spent, a head
that is not a tail claims the output VC, a tail releases it, and the input's
buffer head advances. A new head can claim a released output VC in the setup
cycle after the tail's grant, while the tail is still crossing the link. The
registered grant drives the VC multiplexers, the crossbar and the credit
returns of the router's inputs.

Aging
-----

Every input VC has a wait counter and an aged bit. The counter counts the
cycles in which the flit at the head of the VC requested and was not granted.
Cycles without a credit, or with the output VC held by another packet, do not
count, so bulk flits held back by credits do not age. The aged bit is set at
the end of the cycle in which the counter reaches the class threshold and the
flit loses again, which is the cycle of its ``T + 1``-th loss, where ``T`` is
``regs_rtr_cfg.aging_threshold[class]``. Counter and aged bit clear when the
flit is granted.

Head-of-line bound
------------------

Let ``T(c)`` be the aging threshold of class ``c``, ``P = 5`` the number of
input ports and ``V = 4`` the number of VCs per input. A flit at the head of its
VC that is eligible (it has a credit, and its output VC is free or held by its
own packet) in ``N(c)`` consecutive cycles is granted in one of them, with

.. math::

   N(c) = T(c) + 2 + P \cdot V = T(c) + 22

so it loses at most ``T(c) + 21`` consecutive eligible cycles. The bound is
``T(0) + 22`` cycles for the latency class and ``T(1) + 22`` cycles for the bulk
class.

The bound follows from three steps. After ``T(c) + 1`` lost eligible cycles the
flit is aged. The pick registered in its first aged cycle was made without it
and can move the pointer past it, which costs one cycle. From then on every
pick is made while the flit is an aged request, so the pick lies between the
pointer and the flit, and the pointer moves past one input VC per cycle. A
pick that is still an aged request is granted, because it is the only request
of the top tier at its input and at its output, and an aged local candidate
wins the distance arbitration. The flit is therefore picked, and granted,
within ``P · V`` further eligible cycles.

The bound assumes the following:

* The threshold does not decrease while the flit waits. The checker uses the
  largest threshold seen during the wait.
* Eligibility is unbroken in the last ``P · V + 1`` cycles. Aging itself
  counts every lost eligible cycle, consecutive or not, but a gap in
  eligibility after aging lets the rotation pointer pass the flit, and the
  window starts again.
* A head flit can lose eligibility only when another input's head claims the
  same output VC, and a body flit never loses it, because only its own packet
  spends the credits of a held output VC.

Credits
-------

``wp_router_credit`` keeps one counter per output and VC. It resets to
``mesh_credits(HOP_LIMIT)`` toward a mesh neighbour and to ``EJECT_DEPTH``
toward the local output. A credit pulse on ``link_rtr_credit`` is counted in
the cycle it arrives, and the allocator sees the combined value in that cycle's
setup. The counter spends when the grant is registered.

The credit returns of the router's own inputs (``rtr_link_credit``) are the
registered setup grants, one pulse per flit in the traversal cycle in which it
leaves its buffer. The credit loop closes in three cycles:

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
(hop limit one) leave one cycle of slack. Edge links of the mesh are tied off
with no flit and no credit, and XY routing never selects them.

Checker
-------

``wp_router_checker`` is bound into every ``wp_router``. It rebuilds the
buffer occupancy, the outstanding credits and the packet state of every port
from the router's ports, and it compares them with the allocator's view. The
candidates offered by the input units, the registered grants and the credit
counters are read from inside the router.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Outputs known
     - ``valid`` of every output link and every credit return is never X or Z
       after reset
   * - One grant per port
     - at most one VC per input and one input per output is granted, an input
       is granted exactly when a crossbar output selects it, and the flit sent
       carries the granted VC
   * - No write into a full buffer
     - an arriving flit finds fewer than ``VC_DEPTH`` flits in its VC after the
       credit returned in the same cycle, and a credit is never returned for an
       empty VC
   * - No flit without a credit
     - a flit leaves only while fewer than the advertised number of its flits
       are outstanding, and no credit returns that was not lent
   * - Credit counters
     - every counter stays at or below the advertised count, is never spent at
       zero without an arriving pulse, and equals the advertised count minus
       the flits outstanding and in traversal
   * - Contiguous packets
     - on every input and output VC a head arrives only after the previous tail,
       and the body flits of a packet leave from the input that sent its head
   * - Eligible grants
     - a VC is granted only in a cycle in which it was eligible
   * - Head-of-line bound
     - a flit loses at most ``T(c) + 21`` consecutive eligible cycles

Timing
------

The router block is synthesized alone with the configuration in ``syn/router``
(node 14 of the 6x6 mesh, ASAP7 slow corner, 2,222 ps clock, no wires). Input
flits are constrained to arrive after 55 percent of the cycle and output flits
must leave 40 percent of the cycle before its end, which splits one link
traversal between two routers. The worst paths after synthesis are listed
below.

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival
     - Slack
   * - Setup: VC slot pointer, eligibility, input and output arbitration,
       grant, wait counter
     - 1,413 ps
     - 774 ps
   * - Traversal out: grant register, VC multiplexer select, crossbar, link
     - 507 ps
     - 826 ps
   * - Traversal out: head register, VC multiplexer, crossbar, link
     - 299 ps
     - 1,034 ps
   * - Traversal in: link, lookahead route, buffer write
     - 381 ps after the 1,222 ps input delay
     - 599 ps

The block has 109,511 cells, of which 21,360 are flit storage flops and 690
are control flops.
