Woodpecker-NoC microarchitecture
================================

This page fixes the units of the block and what passes between them. It is
binding for the RTL: where a unit and this page disagree, the page decides which
one is fixed. What is visible at the top-level ports and registers is specified
in the interface specification (Woodpecker-NoC interface specification), which
takes precedence over this page.

Types and widths come from the packages ``wp_pkg`` and ``wp_axi_pkg``. Every
unit names them through its package, and no unit defines its own copy of a
shared structure.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Role
     - Clock
   * - ``wp_noc``
     - Top level: mesh, one ``wp_node`` per node, register block
     - all
   * - ``wp_mesh``
     - Routers, links, credit and setup-request wiring
     - network
   * - ``wp_router``
     - Five-port router: ``wp_router_input``, ``wp_router_alloc``,
       ``wp_router_setup``, ``wp_router_credit``, ``wp_router_xbar`` and,
       with a hop limit above one, ``wp_router_bypass``
     - network
   * - ``wp_node``
     - Node attachment: ejection split, injection arbiter, network
       interfaces, width converter and clock crossing of its kind
     - network and tile
   * - ``wp_ni_init``
     - Initiator network interface with the reorder buffer and firewall
     - network
   * - ``wp_ni_targ``
     - Target network interface
     - network
   * - ``wp_axi_dwc``
     - 256-bit to 64-bit width converter of peripheral nodes
     - network
   * - ``wp_axi_cdc``
     - Clock crossing of one AXI4 port (five asynchronous FIFOs)
     - network and tile
   * - ``wp_node_ini_port``
     - Initiator port of a node: the clock crossing or the direct path
     - network and tile
   * - ``wp_node_tgt_port``
     - Target port of a node: the clock crossing or the direct path, the port
       fence and its synchronizers
     - network and tile
   * - ``wp_axi_port_fence``
     - Target fence at the subordinate port of a target node
     - tile (network in the minimum build)
   * - ``wp_port_fence_sync``
     - Clock, reset release and handshake synchronizers of the port fence
     - network and tile
   * - ``wp_async_fifo``, ``wp_sync``, ``wp_rst_sync``, ``wp_rst_stage``
     - Gray-code FIFO, two-flop synchronizer wrapper, reset synchronizer, block
       reset stage
     - any
   * - ``wp_ram_1r1w``
     - One-read one-write RAM wrapper (reorder buffer data array, read chunk
       requests and write buffer data of the initiator, target response
       assembly buffers)
     - network
   * - ``wp_ram_1p``
     - Single-port RAM wrapper, tested with ``make test-ram`` but not used by
       any unit
     - any
   * - ``wp_reg_array``
     - Register array wrapper with one write enable per entry (router input
       buffers), clock-gated per entry in ASAP7 synthesis
     - network
   * - ``wp_regs``
     - APB4 register block
     - network
   * - ``wp_qos_reg``
     - Token-bucket regulators of one initiator
     - network

Build options are top-level parameters of ``wp_noc``: ``HOP_LIMIT`` (4, or 1 in
the minimum build), ``HAS_REGULATORS`` (1, or 0) and ``HAS_CDC`` (1, or 0). The
Makefile selects the minimum build with ``BUILD=min``, which sets all three.
Mesh size and the node table are the parameters ``MESH_X``, ``MESH_Y`` and
``NODE_TABLE``. ``wp_pkg::default_node_table`` gives the 6x6, 3x3 and 2x2
tables and the routers-only meshes.

Node numbers and the port groups
--------------------------------

Node ``n`` is at column ``n % MESH_X`` and row ``n / MESH_X``. Row 0 is the
south edge and column 0 the west edge, so north is increasing ``y`` and east is
increasing ``x``. The 2x2 table holds the host at node 0, an HBM port at node
1, a compute tile at node 2 and a peripheral tile at node 3. The 3x3 table is
host, compute, peripheral in row 0, HBM, compute, HBM in row 1 and three compute
tiles in row 2.

The top-level AXI ports form four groups, each an array numbered in node order
(``wp_pkg::group_index``):

.. list-table::
   :header-rows: 1

   * - Group
     - Kinds
     - Types
   * - ``GROUP_SUB_WIDE``
     - compute, host (initiators attach)
     - ``ini256_req_t``, ``ini256_rsp_t``
   * - ``GROUP_SUB_NARROW``
     - peripheral (initiators attach)
     - ``ini64_req_t``, ``ini64_rsp_t``
   * - ``GROUP_MGR_WIDE``
     - compute, HBM, host (subordinates attach)
     - ``tgt256_req_t``, ``tgt256_rsp_t``
   * - ``GROUP_MGR_NARROW``
     - peripheral (subordinates attach)
     - ``tgt64_req_t``, ``tgt64_rsp_t``

Per-node settings and status in the register block are indexed by node number.

Links and credits
-----------------

A link carries one ``wp_pkg::link_t`` per cycle: a valid bit and a flit with its
VC, head and tail bits and payload. Beside every link runs a credit return of
``NUM_VCS`` bits in the opposite direction. A credit bit is a one-cycle pulse
for one freed slot of that VC. It is driven from a flop, and the receiver may
count it in the same cycle it arrives: the setup cycle's qualification and
grants see it, and so does the allocation that runs in that cycle.

The sender keeps one counter per VC of the receiving input. Counters reset to
the number of slots the receiver advertises: ``wp_pkg::mesh_credits(HOP_LIMIT)``
on a mesh input (three with landing slots, four in the minimum build),
``VC_DEPTH`` on a router's local input and ``EJECT_DEPTH`` on a node's ejection
buffers. A sender never sends a flit without a credit, so a flit never arrives
at a full buffer. A credit is spent when the setup decision that sends the flit
is registered.

The receiver returns the credit of a slot from its own registered setup grant
of the flit that frees the slot, not from the buffer read in the traversal
cycle. Counting from the setup cycle in which the upstream router spends the
credit, the credit returns at the start of the fourth cycle, so three credits
carry one flit per cycle on one VC (design review R3). With allocation one
cycle ahead, the candidate for that fourth cycle is picked before its credit
returns. It is picked in the credit-pending rank and qualifies on the return
that arrives in its setup cycle, so the rate of one flit per cycle is kept.

Links on the mesh edge are tied off: inputs invalid, credit returns zero.

Router pipeline
---------------

The router has two stages per stop, setup and traversal. Routing is XY: a flit
moves in X until its column matches, then in Y, then leaves on the local port.

* Setup: every output has at most one local request, and every input offers at
  most one flit. The grant is registered with every reservation it implies:
  credit or landing token spent, output VC claimed by a head and released after
  the tail, buffer head advanced (design review R1).
* Traversal: the granted flit is read from its buffer (each VC keeps its head
  flit in a register), crosses the crossbar and up to ``HOP_LIMIT`` links and
  is written into the input buffer of the router where it stops at the end of
  the cycle.

With a hop limit of one, local allocation runs in the setup cycle itself. A
flit written into an input buffer at the end of a cycle takes part in setup in
the next cycle, so a flit takes two cycles per hop. A single-flit packet from
(0,0) to (5,5) is written into the input buffer of the destination router 20
cycles after its write into the local input buffer of the source router, which
is how the zero-load latency is counted (interface specification, Target
figures).

**Allocation one cycle ahead.** With a hop limit above one, local allocation
runs one cycle before the setup cycle that uses its result, so the setup
requests leave the router from flops and the setup cycle holds only the wires
and the distance arbitration. In every cycle ``t`` a router does three things
at once: it allocates the candidates of cycle ``t + 1``, it qualifies and
ranks the candidates of cycle ``t`` (setup), and it moves the flits granted in
cycle ``t - 1`` (traversal).

Allocation in cycle ``t`` sees every input VC as it will be at the start of
``t + 1`` if each candidate of cycle ``t`` is granted:

* The front flit of a VC is its oldest flit other than its own candidate of
  cycle ``t``. If there is none, it is the flit that the registered decision of
  cycle ``t - 1`` writes into the VC at the end of cycle ``t`` (a landing flit),
  described by its setup request: VC, head and tail bits and urgency, and for
  a head the route and planned stop that this router computes from the
  request's destination when it registers the decision. A landing body flit
  follows the held route and planned stop of its VC. A landing flit starts
  without the aged bit, because the grant that sent it cleared its wait.
* Credits and landing tokens are counted from the registered counters after
  the candidate of cycle ``t`` spends its own. Returns that arrive in cycle
  ``t`` are left to the qualification of cycle ``t + 1``, so no port input lies
  on the allocation path. A flit whose credit or token is used up is still
  offered (resource pending), because a return can arrive in the setup cycle.
  It ranks with the flits that hold their resource when its output VC spent a
  credit or token in cycle ``t - 2``, whose return is then due in cycle
  ``t + 1`` on an unloaded link. Otherwise it ranks below every other flit,
  aged or not, so a VC that waits for a congested router never holds back one
  that can leave.
* An output VC is held as it will be after the candidate of cycle ``t``: a head
  claims it and a tail releases it.
* Allocation applies each of these effects of the candidate of cycle ``t``
  only where the candidate passes the matching qualification check on the
  registered state: the front advances only if the candidate names the VC's
  read position, and the output VC is claimed or released only if the
  registered owner is the one the candidate needs (free for a head, its own
  input for a body). The credit or landing token is spent and the output VC
  claimed or released only where the candidate is also the front flit of its
  VC in cycle ``t`` and finds its output VC as it needs it. Otherwise
  allocation uses the registered value. A candidate behind another flit of its
  VC cannot qualify, and counting its spend would show the credit of an
  eligible flit as taken, so that flit would rank as waiting for its resource
  in every cycle and never reach the rotation. Without
  this condition a candidate that can never qualify keeps the forecast of its
  output VC alternating between claimed and free, so the body flit of the
  packet that really holds the VC is never offered (Murphi models document,
  counterexamples).
* At most one candidate is picked per input port and per output, by the order
  of the allocation rules (Router design, Allocation), and registered with its
  ``ssr_t`` fields, aged bit and urgency. The setup request and the distance
  ranking at both ends of a link use this registered copy.

The local input has no setup request, so a flit from the node joins allocation
in the cycle after its write and takes part in setup one cycle later. Flits
that land on a mesh input are allocated during their traversal cycle and keep
two cycles per stop. A single-flit packet from (0,0) to (5,5) makes four stops
at a hop limit of four and arrives 8 cycles after its first setup cycle at the
source router. Counted from its write into the local input buffer of the source
router, as the zero-load latency is, it takes 9 cycles, one more than the
target of 8, because of the allocation cycle at the source router.

In the setup cycle a candidate is qualified from flops and from the returns
that arrive in that cycle. It qualifies when all of the following hold:

* its flit is at the front of its VC (the VC's read position is the one the
  candidate names and the entry holds a flit, so a landing flit that did not
  arrive fails),
* it holds a credit of the output VC, or the landing token when its ``hops``
  exceed 1 (without the token but with a credit it is sent with ``hops`` of 1),
* a head finds the output VC free, a body flit finds it held by its own input.

A qualified candidate drives the setup request of its output and is the local
request at distance 0. A candidate that does not qualify sends no request, and
the output is left to the passing requests of that cycle. A candidate that is
not granted costs its VC two setup cycles, because the allocation that ran
beside it assumed it left and offered the flit behind it, which then fails
qualification. Speculation never spends a resource twice, because every
reservation is still made only when the setup decision is registered.

**Setup timing.** Qualification reads only flops and the credit and token
returns, which leave flops in the receiver and arrive after one link. The
setup path is therefore the candidate register, qualification, up to
``HOP_LIMIT`` links of setup-request wire with a repeater at every router, the
distance ranking and the decision register. The route and planned stop of a
landing or passing head are computed from ``dst_x`` and ``dst_y`` for every
distance in parallel with the ranking and selected by it. The router
constraints give returns until 15 percent of the cycle to arrive, and setup
requests until 25 percent to leave.

``wp_router`` ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_noc``, ``rst_noc_n``
     - in
     - logic
     - network clock and reset
   * - ``router_x``, ``router_y``
     - in
     - ``coord_t``
     - constant column and row of the router
   * - ``regs_rtr_cfg``
     - in
     - ``rtr_cfg_t``
     - aging threshold per class
   * - ``link_rtr_flit``
     - in
     - ``link_t [NUM_PORTS-1:0]``
     - arriving flit per input port (``port_e`` order)
   * - ``rtr_link_credit``
     - out
     - ``logic [NUM_PORTS-1:0][NUM_VCS-1:0]``
     - credit returns to the upstream sender of each input
   * - ``rtr_link_flit``
     - out
     - ``link_t [NUM_PORTS-1:0]``
     - leaving flit per output port
   * - ``link_rtr_credit``
     - in
     - ``logic [NUM_PORTS-1:0][NUM_VCS-1:0]``
     - credit returns from the receiver of each output
   * - ``rtr_link_ssr``
     - out
     - ``ssr_t [NUM_DIRS-1:0]``
     - setup request of the local winner of each mesh output
   * - ``link_rtr_ssr``
     - in
     - ``ssr_t [NUM_DIRS-1:0][HOP_LIMIT-1:0]``
     - setup requests arriving on each mesh input, index ``d - 1`` from the
       router ``d`` hops upstream
   * - ``rtr_link_token``
     - out
     - ``logic [NUM_DIRS-1:0][NUM_VCS-1:0]``
     - landing-token returns to the upstream sender of each mesh input
   * - ``link_rtr_token``
     - in
     - ``logic [NUM_DIRS-1:0][NUM_VCS-1:0]``
     - landing-token returns from the receiver of each mesh output
   * - ``rtr_link_hint``
     - out
     - ``hint_t [NUM_DIRS-1:0]``
     - latency hint on each mesh output
   * - ``link_rtr_hint``
     - in
     - ``hint_t [NUM_DIRS-1:0][HOP_LIMIT-1:0]``
     - latency hints arriving on each mesh input, index ``d - 1`` from the
       router ``d`` hops upstream

Parameters: ``MESH_X``, ``MESH_Y`` and ``HOP_LIMIT``. The coordinates are
inputs, so every router of a mesh is one module in simulation and synthesis. Direction ``d`` of the ``NUM_DIRS`` arrays is the
``port_e`` value of the mesh port (north, east, south, west). With a hop limit
of one the setup-request, token and hint ports are tied off inside the router
and in ``wp_mesh``, and no bypass logic is elaborated.

``wp_mesh`` has the parameters ``MESH_X``, ``MESH_Y``, ``NODE_TABLE`` and
``HOP_LIMIT`` and exposes, per node, the router's local port:
``node_rtr_flit``, ``rtr_node_credit``, ``rtr_node_flit`` and
``node_rtr_credit``, with the types above indexed by node, and takes
``regs_rtr_cfg`` for all its routers. It wires every router's setup request
and hint on an output to the next ``HOP_LIMIT`` routers in that direction, and
ties off what would cross the mesh edge.

Node attachment
---------------

``wp_node`` connects a router's local port to the interfaces of its node. At a
target node it places ``wp_axi_port_fence`` at the subordinate port, behind the
crossing and the width converter. Its
parameters are the mesh size, ``NODE_TABLE``, ``NODE_KIND`` and the build
options, and its node number is the constant input ``node_id``.

* Ejection: the router's local output writes into four ejection FIFOs of
  ``EJECT_DEPTH`` flits, one per VC. The router holds credits for them. The
  request VCs (0, 2) go to the target interface and the response VCs (1, 3) to
  the initiator interface as valid-ready streams. A FIFO returns a credit when a
  flit is popped.
* Injection: each interface offers one valid-ready flit stream per traffic
  class. The node keeps a credit counter per VC of the router's local input and
  picks, each cycle, one stream whose VC has a credit, by round robin over the
  four VCs. The chosen flit is registered onto the local link. A stream without
  a credit never blocks another, so a blocked request never holds back a
  response.

Flit streams between the node and an interface use index 0 for the latency
class and index 1 for the bulk class. The sender keeps ``valid`` and the flit
stable until ``ready``. ``ready`` may depend on ``valid``. The flits of one
packet are sent in order on one stream, so they stay contiguous per VC.

Packets
-------

A packet is a head flit followed by zero to four data flits. The tail bit marks
the last flit, and a single-flit packet has head and tail set. The head payload
is ``wp_pkg::head_t`` in the low bits, zero above. Its fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``dst``, ``src``
     - destination and source node
   * - ``mtype``
     - read request, write request, read response, write response
   * - ``tclass``
     - traffic class, which also selects the VC with the message class
   * - ``urgency``
     - regulator urgency, used by local allocation (0 without regulators)
   * - ``tenant``
     - tenant of the initiator
   * - ``tag``
     - initiator's handle, returned unchanged in the response: the data slot of
       a read chunk, the write-table entry of a write chunk
   * - ``axi_id``
     - initiator's AXI ID
   * - ``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``,
       ``qos``
     - AXI attributes of the chunk as the target issues it (address of its first
       beat, beats minus one)
   * - ``data_flits``
     - number of data flits that follow, or that the response carries
   * - ``inject_time``
     - network cycle counter when the head was injected
   * - ``side``
     - write request: byte strobes indexed by (data flit, byte lane); read
       response: a 2-bit response code per (data flit, 4-byte word); write
       response: the code in bits 1:0

The data flits of an INCR or WRAP chunk carry the 32-byte aligned windows that
the chunk touches, in ascending address order: data flit ``k`` holds window
``w0 + k``, where ``w0`` is the window of the start address for INCR and the
window of the wrap container's base for WRAP. Narrow beats in one window share a
flit, each on its own byte lanes. A FIXED chunk carries one data flit per beat,
in beat order. So both interfaces map beat ``j`` to its data flit by address
(INCR, WRAP) or by ``j`` (FIXED), and ``data_flits`` is the number of windows
from ``w0`` to the last window touched, or the beat count of a FIXED chunk. A
read request and a write response have no data flits. A read response has the
data flits of its chunk. Byte strobes and response codes are indexed by the same
data flit number.

Chunking rules (initiator interface): a burst is split at 128-byte aligned
boundaries into INCR chunks. An exclusive access is never split. A WRAP burst of
at most 128 bytes travels whole as WRAP, and a longer one is split into INCR
chunks in wrap order. A FIXED burst is split into chunks of at most four beats.
A chunk of narrow beats keeps the burst's ``size``, so a target interface issues
at most 128 bytes and at most 128 beats per chunk.

Initiator network interface
---------------------------

``wp_ni_init`` runs on the network clock. It sees the tile's AXI port after the
clock crossing (or directly in the minimum build).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``clk_noc``, ``rst_noc_n``
     - in
     - logic
   * - ``node_id``
     - in
     - ``node_t``, constant node number
   * - ``tile_rst_sync_n``
     - in
     - logic, tile reset synchronized to the network clock, low in reset
   * - ``tile_ni_axi_req``, ``ni_tile_axi_rsp``
     - in, out
     - ``ini256_req_t``, ``ini256_rsp_t``
   * - ``ni_node_req_valid``, ``ni_node_req_flit``, ``node_ni_req_ready``
     - out, out, in
     - ``logic [1:0]``, ``flit_t [1:0]``, ``logic [1:0]``
   * - ``node_ni_rsp_valid``, ``node_ni_rsp_flit``, ``ni_node_rsp_ready``
     - in, in, out
     - ``logic [1:0]``, ``flit_t [1:0]``, ``logic [1:0]``
   * - ``regs_ni_cfg``
     - in
     - ``ini_cfg_t`` (tenant, class threshold, regulator settings)
   * - ``regs_ni_fw``, ``regs_ni_fw_written``
     - in
     - ``fw_cfg_t``, a pulse on every write to a firewall register
   * - ``ni_regs_drain_busy``
     - out
     - logic
   * - ``ni_regs_err``
     - out
     - ``err_event_t``, one cycle per logged error
   * - ``ni_regs_stat``
     - out
     - ``ini_stat_t``, per class: a completion pulse with its latency, and a
       stall pulse

Parameters: ``MESH_X``, ``MESH_Y``, ``NODE_TABLE``, ``HAS_REGULATORS``. The
node number is a constant input rather than a parameter, so that every node of
one kind shares one module in simulation and synthesis.

The read table has 64 entries, one per accepted AR. The data array has 64 slots
of 128 bytes in ``wp_ram_1r1w`` (256 words of 256 bits), one slot per read chunk,
allocated before the chunk's request leaves. Each traffic class walks its own
reads in AR acceptance order and starts a new read only when every chunk of
its previous reads has left, so a class held by its regulator holds the slots
of at most one read and never holds back the other class. Reads of one ID are always in one class (Ordering in
the interface specification), so same-ID reads are still served in acceptance
order. A read starts on R only after all of its chunks have left. The
write table has 32 entries, one per accepted AW. A write chunk is built in the
write buffer and injected only when complete. Completion for the statistics is
the last R beat or the B handshake, and latency counts network cycles from the
AR or AW handshake.

Target network interface
------------------------

``wp_ni_targ`` runs on the network clock and drives the tile's subordinate port
through the clock crossing.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``clk_noc``, ``rst_noc_n``
     - in
     - logic
   * - ``node_id``
     - in
     - ``node_t``, constant node number
   * - ``tile_rst_sync_n``
     - in
     - logic, tile reset synchronized to the network clock, low in reset
   * - ``ni_tile_axi_req``, ``tile_ni_axi_rsp``
     - out, in
     - ``tgt256_req_t``, ``tgt256_rsp_t``
   * - ``node_ni_count_port``
     - in
     - ``handshake_t``, handshakes of the port where the fence counts look
   * - ``node_ni_req_valid``, ``node_ni_req_flit``, ``ni_node_req_ready``
     - in, in, out
     - ``logic [1:0]``, ``flit_t [1:0]``, ``logic [1:0]``
   * - ``ni_node_rsp_valid``, ``ni_node_rsp_flit``, ``node_ni_rsp_ready``
     - out, out, in
     - ``logic [1:0]``, ``flit_t [1:0]``, ``logic [1:0]``
   * - ``regs_ni_cfg``
     - in
     - ``tgt_cfg_t`` (stall limit)
   * - ``regs_ni_fence_clear``
     - in
     - logic, one-cycle pulse
   * - ``ni_regs_fenced``
     - out
     - logic
   * - ``ni_port_fence``
     - out
     - logic, port fence request (target interface design, Port fence)
   * - ``port_ni_fenced``
     - in
     - logic, fence state of the port, synchronized to the network clock
   * - ``port_ni_idle``
     - in
     - logic, the width converter and the crossing hold no request

Parameters: ``MESH_X``, ``MESH_Y``, ``NODE_TABLE``, ``RD_ENTRIES`` and
``WR_ENTRIES`` (64 and 32 at HBM ports, 16 and 16 elsewhere), with ``node_id`` a
constant input as above.

The AXI ID at the subordinate is ``{src, axi_id}`` of the request head.

Clock crossing and resets
-------------------------

``wp_axi_cdc`` is parameterized by the port's request and response bundle types
(``req_t``, ``rsp_t``) and by the FIFO depths, and carries the five channels
through ``wp_async_fifo`` instances. Its manager side faces the AXI manager (the
tile for an initiator port, the network for a target port).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``mgr_clk``, ``mgr_rst_n``
     - in
     - manager-side clock and asynchronous reset
   * - ``mgr_req``, ``mgr_rsp``
     - in, out
     - manager-side bundles
   * - ``mgr_peer_rst_n``
     - out
     - low while the subordinate side is in reset or the crossing is not yet
       open, synchronized to ``mgr_clk``
   * - ``mgr_empty``
     - out
     - the AW, W and AR FIFOs are empty as the manager side sees them
   * - ``sub_clk``, ``sub_rst_n``
     - in
     - subordinate-side clock and asynchronous reset
   * - ``sub_req``, ``sub_rsp``
     - out, in
     - subordinate-side bundles
   * - ``sub_peer_rst_n``
     - out
     - low while the manager side is in reset or the crossing is not yet open,
       synchronized to ``sub_clk``

A network-side unit takes its ``tile_rst_sync_n`` from the peer reset output of
its side. Each reset resets only its own domain. The other side learns of it
through a synchronizer, blocks its interface, and the crossing pointers are
cleared only after both sides have blocked. The clock-crossing document gives
the handshake and its requirements.

``wp_rst_sync`` (``clk``, ``rst_async_n``, ``rst_sync_n``, parameter
``STAGES``) asserts asynchronously and releases after ``STAGES`` clock edges.
``wp_noc`` passes ``rst_noc_n`` through one such synchronizer (``u_rst_sync``)
and feeds its output to the ``rst_noc_n`` input of every router, node and the
register block. Each of these blocks releases its own flops from a
``wp_rst_stage`` (``u_rst_stage``), one flop that asserts with its input and
releases one edge after it. Every block therefore leaves reset at the same
edge, the third ``clk_noc`` edge after ``rst_noc_n`` rises, and no reset
release path runs from one block into another.

In the minimum build the tile port connects directly to the network side and
the tile runs on the network clock. ``tile_rst_n`` passes through
``wp_rst_sync`` and then through a ``wp_sync`` of two flops, which synchronizes
its assertion as well as its release. The output of that ``wp_sync``
(``direct_tile_live``) is the ``tile_rst_sync_n`` of both interfaces, resets the
width converter and gates every VALID and READY that enters the network side
from the tile. The VALID and READY outputs toward the tile are also gated by
the ``wp_rst_sync`` output, so they fall at once when ``tile_rst_n`` falls. The
interfaces see the reset from the second ``clk_noc`` edge after ``tile_rst_n``
falls, and the ports open again at the fourth edge after it rises if the
interfaces have finished their flush.

Width converter
---------------

``wp_axi_dwc`` sits on the network side of the crossings of a peripheral node.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk_noc``
     - in
     - network clock
   * - ``rst_ini_n``, ``rst_tgt_n``
     - in
     - reset of the initiator and target directions
   * - ``tile_dwc_ini_req``, ``dwc_tile_ini_rsp``
     - in, out
     - 64-bit initiator side (``ini64``)
   * - ``dwc_ni_ini_req``, ``ni_dwc_ini_rsp``
     - out, in
     - 256-bit side toward ``wp_ni_init`` (``ini256``)
   * - ``ni_dwc_tgt_req``, ``dwc_ni_tgt_rsp``
     - in, out
     - 256-bit side from ``wp_ni_targ`` (``tgt256``)
   * - ``dwc_tile_tgt_req``, ``tile_dwc_tgt_rsp``
     - out, in
     - 64-bit subordinate side (``tgt64``)

Toward the initiator interface, addresses and AxSIZE pass unchanged and write
data and strobes are steered onto the lanes of each beat's address. Read data is
folded from the four 64-bit lanes by OR, which relies on the initiator interface
returning zero outside each beat's lanes. Toward the subordinate, each 256-bit
beat becomes up to four 64-bit beats, and a FIXED burst wider than 8 bytes
becomes one INCR burst per beat with its write responses merged. Such a split
FIXED read waits until no other read is outstanding, so its bursts never
interleave with another ID. At most ``TRACK_DEPTH`` (4) reads and 4 writes are
outstanding in each direction. The target direction is reset by the network reset and
by the tile reset as the target interface sees it (``rst_tgt_n``), the initiator
direction likewise (``rst_ini_n``).

The node passes the handshakes of the 64-bit subordinate side to the target
interface on ``node_ni_count_port``, so that its fence counts see every 64-bit
beat. An AR or AW appears on that side one cycle after its 256-bit handshake,
and R and B pass back in the cycle in which they arrive.

Bypass control
--------------

The bypass control (``wp_router_bypass``) lets a flit cross up to
``HOP_LIMIT`` links in its traversal cycle. It follows the rules settled with
the Murphi model of the protocol (Murphi models document, Bypass rules).

In the setup cycle the qualified candidate of every mesh output drives an
``ssr_t`` on that output. The fields are listed below. The planned stop is the
nearest of the hop limit, the router where XY routing turns, and the
destination router. A candidate whose planned stop lies beyond the next router
needs the landing token of the next router's input VC. Without the token but
with a credit it is sent with ``hops`` of 1. The wires of an output reach the
next ``HOP_LIMIT`` routers in its direction, so a router sees, on each mesh
input, the requests of the ``HOP_LIMIT`` routers upstream.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - a request is sent
   * - ``hops``
     - links to the router where the flit plans to stop (1 to ``HOP_LIMIT``)
   * - ``vc``, ``head``, ``tail``
     - VC and position in the packet of the flit
   * - ``aged``
     - aged bit of the flit
   * - ``urgency``
     - urgency of the packet (``URGENCY_W`` bits)
   * - ``dst_x``, ``dst_y``
     - column and row of the packet's destination, valid with ``head``

A router that registers a head flit stopping, cut short or passing at one of
its inputs computes the flit's route and planned stop there from ``dst_x`` and
``dst_y`` (straight through wherever it is cut short before its planned stop),
and registers them with the decision and the request's urgency. The input unit
writes the route with a landing flit, so the write path of a flit that arrives
on a mesh input holds no route logic. When a head is seen on the input link in
the traversal cycle, it sets the held route, planned stop and urgency of its
input VC from these registered values (the straight-through output for a
passing head), and body flits take all three from there. A head that was
expected but does not arrive changes nothing.

* Both ends of a link see exactly the same setup requests for it, including
  those that stop at the receiver, and rank them by one order: aged first, then
  nearer source, with the local request at distance 0. A request from ``d``
  hops upstream wants the outgoing link of a router when its ``hops`` exceed
  ``d``.
* A router grants an output only to the top-ranked request for it. A passing
  request is granted only when it is also the top request of the incoming link,
  the input buffer of its VC is empty with no write registered this cycle, the
  router holds a credit (the flit stops at the next router) or the landing
  token (it passes the next router), and the output VC is free for a head or
  held by that input for a body flit. Otherwise the link stays idle for the
  cycle, and a lower-ranked request is never promoted.
* The receiver of a link takes the top request of that link: if it stops
  here, or if this router did not grant its output to it, the flit is written
  into the input buffer (on the landing slot when it was cut short). If it
  passes, the bypass multiplexer of the output is set for the traversal cycle.
* Every reservation is made when the setup decision is registered. A router
  whose registered bypass sees no flit gives back its own credit, or its token
  unless it has already come back, and frees any output VC it claimed. A landing
  token comes straight back when the next router's registered decision lets the
  same request pass. The sender counts a token return only against its own
  registered token grant.
* A passing head records the straight-through output as the held route of its
  input VC, and a passing tail clears it and frees the output VC.
* Only a qualified candidate (Router pipeline) is a local request. With a hop
  limit of one, local allocation offers only flits that hold their credit and
  their output VC.

The traversal cycle reads the registered decisions: the crossbar output of a
bypassing router selects its input link instead of its own buffers, and the
input unit writes an arriving flit only where a stop or cut was registered.

**Landing slots.** Of the four slots of a VC on a mesh input, three are
advertised as credits and one as the landing token. A freed slot refills the
landing reserve before it returns a credit. Token returns run beside the credit
returns on ``rtr_link_token``, one-cycle pulses from a flop.

**Latency hints.** A registered latency-class candidate (VC 0 or 1) of a mesh
output drives ``rtr_link_hint`` on that output in its setup cycle, with its
``hops`` (``hint_t``), straight from the candidate register. A candidate that
then fails qualification still hints, which costs downstream bulk flits one
cycle that their aging counts. A router ``d`` hops downstream registers the hint when
``d`` is below its ``hops`` and, in the next cycle, leaves non-aged bulk flits
of its output in the same direction out of that cycle's allocation, so no bulk
candidate is offered there for the setup cycle after it. A bulk candidate that
was already picked is not withdrawn, because a withdrawn candidate has used
the only pick of its input and output for the cycle and makes the flit behind
it fail qualification in the next, which cost more throughput than the hint
saves. Routers where the flit turns or stops are not affected. A cycle
in which a hint keeps a flit out counts as a lost eligible cycle for its aging,
so it ages and the head-of-line bound holds. Hints change only which flit a
router offers, never the order in which setup requests are ranked, and no hint
wire lies on the setup path of the cycle in which it arrives.

**Aging.** A cycle counts toward the aging of the front flit of a VC when, in
the setup cycle, the flit held its credit or token and its output VC (from the
registered state and the returns of that cycle) and was not granted, whether
it was not picked, did not qualify or was outranked.

The rotation pick among aged flits (Router design, Allocation) moves past a
flit only when that flit became a candidate, so a pick that the allocation
could not offer, because the candidate beside it was assumed to claim the same
output VC, keeps its turn. The head-of-line bound of the router design counts
the cycle that allocation runs ahead and the two cycles that a candidate that
is not granted costs.

Regulators
----------

``wp_qos_reg`` sits in every initiator interface when ``HAS_REGULATORS`` is 1
and holds one token bucket per traffic class. The interface offers it the
packet at the head of each class's injection path. The regulator answers with
a pass bit and the urgency the head flit carries, and it is told the byte count
of every packet that enters the mesh.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``clk_noc``, ``rst_noc_n``
     - in
     - logic
   * - ``regs_reg_cfg``
     - in
     - ``bucket_cfg_t [NUM_CLASSES-1:0]``
   * - ``ni_reg_wait``
     - in
     - ``logic [NUM_CLASSES-1:0]``, a packet of the class is ready at the head
       of its injection path
   * - ``ni_reg_spend``
     - in
     - ``logic [NUM_CLASSES-1:0]``, the packet enters the mesh this cycle
   * - ``ni_reg_bytes``
     - in
     - ``logic [NUM_CLASSES-1:0][BYTES_W-1:0]``, bytes it moves
   * - ``reg_ni_pass``
     - out
     - ``logic [NUM_CLASSES-1:0]``, the packet may enter the mesh
   * - ``reg_ni_urgency``
     - out
     - ``logic [NUM_CLASSES-1:0][URGENCY_W-1:0]``

The interface specification (Regulators) fixes the bucket arithmetic and the
urgency. A packet enters the mesh, and spends, when its head is loaded into the
interface's output register, because from there it is always sent. ``pass`` and ``urgency`` come from flops, so the regulator adds no
logic to the injection path. With ``HAS_REGULATORS`` 0 no regulator is
elaborated, ``pass`` is 1 and urgency is 0.

Urgency reaches the routers in the head flit. Local allocation ranks it below
the aged bit and the traffic class, as listed in the router document. A target
interface copies a request's urgency into its response head and issues
requests of one class in order of urgency, oldest first among equals. Urgency
never lets a request pass an older waiting request with the same subordinate
ID, so it chooses only among the oldest waiting request of each ID.

Register block
--------------

``wp_regs`` decodes APB4 on the network clock and drives the settings of every
node, indexed by node number. Its outputs are registered.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
   * - ``clk_noc``, ``rst_noc_n``
     - in
     - logic
   * - ``apb_regs_req``, ``regs_apb_rsp``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
   * - ``regs_fw_cfg``, ``regs_fw_written``
     - out
     - ``fw_cfg_t``, logic pulse
   * - ``regs_rtr_cfg``
     - out
     - ``rtr_cfg_t``
   * - ``regs_ini_cfg``
     - out
     - ``ini_cfg_t [NUM_NODES-1:0]``
   * - ``regs_tgt_cfg``
     - out
     - ``tgt_cfg_t``
   * - ``regs_tgt_fence_clear``
     - out
     - ``logic [NUM_NODES-1:0]``
   * - ``ni_regs_drain_busy``
     - in
     - ``logic [NUM_NODES-1:0]``
   * - ``ni_regs_err``
     - in
     - ``err_event_t [NUM_NODES-1:0]``
   * - ``ni_regs_stat``
     - in
     - ``ini_stat_t [NUM_NODES-1:0]``
   * - ``tgt_regs_fenced``
     - in
     - ``logic [NUM_NODES-1:0]``
   * - ``irq_error``
     - out
     - logic

Parameters: ``MESH_X``, ``MESH_Y``, ``NODE_TABLE``, ``HOP_LIMIT``,
``HAS_REGULATORS``, ``HAS_CDC``. Inputs of nodes without an initiator are tied
to zero at the top.

A ``FENCED`` bit is set on the rise of the registered ``tgt_regs_fenced``. A
rise seen in the cycle of a clear write or in the two cycles after it is
dropped, because it belongs to a fence that the clear pulse has already ended
in the target interface.
