Synthesis and timing
====================

The 6x6 mesh holds about 13 million cells, which is past what one flat
synthesis run can handle on the ASAP7 flow, so ``make synth`` synthesizes every
distinct block once and assembles the mesh from the block results. The routers
take their coordinates as inputs, so one router netlist serves all 36
positions. Each node kind is synthesized once with its network interfaces,
clock crossings and, at peripheral nodes, the width converter. The register
block is synthesized once. ``wp_mesh`` and ``wp_noc`` contain only wiring, tie
offs and one reset synchronizer, and are not synthesized on their own.

Every block runs through the stock OpenROAD flow scripts (Yosys with the slang
frontend, ABC speed script, slow corner libraries) and is then timed by
OpenSTA at the slow corner on the synthesized netlist with its own SDC. It is
timed a second time after OpenROAD has sized the gates of that netlist. The
mesh figures are the block figures times the instance count. Timing across a
block boundary is covered by I/O budgets that add up, so a block that meets its
own SDC also meets its share of every path that leaves it.

Running it
----------

You need the OpenROAD flow scripts in ``FLOW_HOME``. The block configurations
are in ``syn/<block>/config.mk`` and share the platform settings of
``syn/asap7.mk``. Results go to ``build/syn``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Synthesizes, times and sizes every block, two at a time, prints the
       mesh totals (``build/syn/synth_summary.txt``) and runs ``synth-bypass``
   * - ``make synth-router``
     - Router block only (also ``synth-node_compute``, ``synth-node_hbm``,
       ``synth-node_host``, ``synth-node_periph``, ``synth-regs``), followed
       by ``size-router``. ``make synth-router_min`` times the router of the
       minimum build, which the mesh totals leave out
   * - ``make size-router``
     - Sizes the gates of the router netlist already in ``build/syn`` and
       times it again (also ``size-node_compute`` and the other blocks)
   * - ``make synth-bypass``
     - Four-link traversal and setup paths of a row of routers, from the
       router and node results already in ``build/syn``

The timing report of each block is ``build/syn/logs/<block>_timing.log``, and
the report after sizing is ``build/syn/logs/<block>_sized.log``. Each lists the
worst setup path of every clock, the worst path between flops, the worst
endpoints, the worst hold path, the worst recovery and removal paths, the
clock crossing paths with the skew of every pointer bus, and the uncertainty
that the slacks are taken against. You can point a run at other results with
``SYN_WORK``, for example ``make size-node_host SYN_WORK=<folder>``.

Flow settings
-------------

The blocks are synthesized hierarchically with every module kept
(``SYNTH_HIERARCHICAL``), so the cell report gives a count per unit and ABC
maps one unit at a time.

Arrays of more than 4,096 bits are placed in RAM macros. The flow refuses an
inferred array above ``SYNTH_MEMORY_MAX_BITS``, and the configuration keeps
the flow's default of 4,096 bits. A RAM sits behind ``wp_ram_1r1w`` (one read
and one write port) or ``wp_ram_1p`` (one port). In synthesis
``syn/asap7/wp_ram_1r1w.sv`` and ``syn/asap7/wp_ram_1p.sv`` take the place of
the behavioural models and tile the array onto the platform macros, as
described in RAM wrappers below. ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
list every macro that the wrappers can choose, and a block holds only those
that its shapes select. Every node passes the check at the default limit.

The router input buffers are register arrays (``wp_reg_array``) of four
entries per VC, 20 arrays per router. An entry holds a flit without its VC
field, its plan and its injection time (290 bits). ASAP7 has no flop with an
enable, so the enable of the behavioural model would be built as a hold
multiplexer in front of every bit. In synthesis ``syn/asap7/wp_reg_array.sv``
takes the place of the model and clocks every entry through its own
integrated clock gate (``ICGx1_ASAP7_75t_R``), which gives 80 gates and 23,200
gated flops per router. The platform lists its clock gates in
``DONT_USE_CELLS``. This keeps Yosys and the resizer from choosing or resizing
them, but an instance written in the RTL stays in the netlist. The Liberty file
gives the enable of the gate a setup and a hold check against the rising
clock, so OpenSTA reports each enable as a clock-gating check endpoint of
``clk_noc`` and times it like the data input of a flop. The flops behind a
gate are clocked by ``clk_noc``. Each gate drives 290 clock pins (about
130 fF), far more than its own limit of 46 fF, which is left to clock tree
synthesis because the clock is ideal before layout. Because every module is
kept, an array stores every bit it is given, so the input unit leaves out the
bits that it never reads.

RAM wrappers
------------

Each ASAP7 wrapper picks, for its depth and width, the macro that covers the
array in the least macro area. It banks the array in depth, slices it in
width and pads the last slice where the width does not divide the macro's.
Only the bank that an access addresses is enabled, and the bank of a read is
registered to select the read data one cycle later.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros it can choose
   * - ``wp_ram_1r1w``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
   * - ``wp_ram_1p``
     - ``fakeram7_64x21``, ``_64x25``, ``_64x28``, ``_64x256``, ``_128x64``,
       ``_256x32``, ``_256x34``, ``_256x256``, ``_2048x39``

The behavioural models and the macros agree on the read timing. Read data is
valid only in the cycle after a read enable, and ``wp_ram_1r1w`` returns no
valid data for a row that is written in the same cycle. The models return
unknown data in every other cycle, so a design that relies on held data fails
its tests. A macro has no reset, so no array may be relied on before it has
been written.

``make test-ram`` checks both wrappers against a reference memory of the
testbench at ten shapes, among them both target buffer shapes, the reorder
buffer, banks in a count that is not a power of two and padding in depth and
width. It runs once on the behavioural models and once on the ASAP7 wrappers
over simulation models of the macros in ``dv/ram``, which follow the same read
rules.

Arrays of a node
----------------

The table lists every array of a node of more than 1,000 bits. Accesses are
per network cycle, and a read counts every port that can select a different
entry in the same cycle. Entries marked flops are below the size limit or
need more reads per cycle than a macro has ports. The macros of the RAM rows
are those that the ASAP7 wrapper selects for the shape, and every node kind
has been synthesized with them.

.. list-table::
   :header-rows: 1

   * - Array
     - Unit
     - Shape (bits)
     - Accesses per cycle
     - Maps to
   * - Reorder buffer data
     - ``wp_ni_init``
     - 256 x 256 (65,536)
     - 1 write, 1 read
     - 8 ``fakeregfile_128x64``
   * - Response assembly data, HBM node
     - ``wp_ni_targ_rdata``
     - 128 x 256 (32,768)
     - 1 write, 1 read shared by both class sequencers
     - 4 ``fakeregfile_128x64``
   * - Response assembly data, other nodes
     - ``wp_ni_targ_rdata``
     - 32 x 256 (8,192)
     - 1 write, 1 read
     - 6 ``fakeregfile_32x46`` (20 bits of padding)
   * - Read chunk requests
     - ``wp_ni_rob_rd_chunk``
     - 64 x 81 (5,184)
     - 1 write, 1 read shared by the two chunk walks
     - 4 ``fakeregfile_32x46`` (11 bits of padding)
   * - Reorder slot descriptors
     - ``wp_ni_rob_slots``
     - 64 x 64 (4,096)
     - 2 writes (allocation, link), 1 read
     - flops
   * - Reorder slot codes
     - ``wp_ni_rob_slots``
     - 64 x 64 (4,096)
     - 1 write, 1 read
     - flops
   * - Target read table
     - ``wp_ni_targ_table``
     - 64 x 54 plus links, HBM node (3,456); 16 x 54 elsewhere (864)
     - 1 write, 3 reads (beat match, two sequencers), ID compare on every entry
     - flops
   * - Write buffer pending queue
     - ``wp_ni_init_wbuf``
     - 32 x 86 (2,752)
     - 1 write, 1 read
     - flops
   * - W and R clock-crossing FIFOs, per port
     - ``wp_async_fifo``
     - 8 x 289, 8 x 273 (2,312, 2,184)
     - 1 write on the tile clock, 1 read on the other clock
     - flops
   * - Target write slots, per class
     - ``wp_ni_targ_intake``
     - 2 x 1,024 data, 2 x 128 strobes, 2 x 107 request (2,518)
     - 1 write (flit), 1 read (W beat)
     - flops
   * - Write buffer data
     - ``wp_ni_init_wbuf``
     - 8 x 256 (2,048)
     - 1 write (flit), 1 read (flit)
     - 6 ``fakeregfile_32x46`` (20 bits of padding)
   * - Response codes, HBM node
     - ``wp_ni_targ_rdata``
     - 32 x 64 (2,048); 8 x 64 elsewhere (512)
     - 1 write, 2 reads (head flit of each class)
     - clock-gated register array
   * - Target write table
     - ``wp_ni_targ_table``
     - 32 x 54 plus links, HBM node (1,728); 16 x 54 elsewhere (864)
     - 1 write, 2 reads, ID compare on every entry
     - flops
   * - R queue of the initiator
     - ``wp_ni_rob_rpath``
     - 4 x 284 (1,136)
     - 1 write, 1 read
     - flops
   * - Eject FIFOs, one per VC
     - ``wp_node_eject``
     - 4 x 260 (1,040)
     - 1 write, 1 read
     - flops

The macros of a node add up as follows. The 6x6 mesh holds 24 compute nodes,
eight HBM nodes, one host node and three peripheral nodes.

.. list-table::
   :header-rows: 1

   * - Node
     - ``fakeregfile_128x64``
     - ``fakeregfile_32x46``
   * - Compute, host or peripheral
     - 8 (reorder buffer data)
     - 16 (4 read chunk requests, 6 write buffer data, 6 response assembly
       data)
   * - HBM
     - 4 (response assembly data)
     - none
   * - 6x6 mesh
     - 256
     - 448

The read table of the initiator is split into several arrays of 64 entries
(ID, class, time, head slot, successor), each of at most 1,024 bits. The
router input buffers are outside the nodes and are described below.

Sized timing
------------

The first timing is taken on the netlist exactly as synthesized, with the
drive strengths that ABC chose. ``syn/size.tcl`` then loads the same netlist
into OpenROAD and runs the stock ``repair_design`` and ``repair_timing -setup``
commands of the flow before it repeats the same reports. The repair works as
follows:

* ``repair_design`` fixes the slew, capacitance and fanout limits of the
  Liberty files.
* ``repair_timing`` works only on endpoints with negative setup slack, with a
  margin of zero. It upsizes gates, swaps pins, clones drivers and removes
  buffers. Buffer insertion needs cell locations and mostly fails without them
  (``RSZ-0075`` in the log). The last-gasp pass is skipped.
* The repair stops after 2,000 iterations. The router reached its final worst
  slack within about 550 and spent the rest on other endpoints.

A block that already meets timing is left as it is, so its sized figures
equal the synthesized ones apart from the few slew fixes.

The sized figures model the gates only. The netlist is not floorplanned or
placed, so there are no wires inside a block and every net is loaded by its
pins alone (OpenROAD warns that it has no parasitics, and the ASAP7 Liberty
files define no wire load model). The clocks are ideal, with no tree, skew or
latency, and hold is not repaired. Sized slack is therefore optimistic on any
path with long nets. A path that fails after sizing has to be fixed in the
RTL, and a path that passes by less than the wire delay of its nets can fail
after placement.

Constraints
-----------

The network clock is 2,222 ps and every tile clock 3,333 ps. Every block SDC
sets a clock uncertainty of 100 ps for setup and 50 ps for hold, the skew and
jitter of the Router design page (Timing budget), so every slack that the
reports give is taken against it. The two clocks are asynchronous and meet
only in the clock crossing, and the release of the network reset is timed as
recovery and removal (Clock crossing paths and Reset release below).

Every router, node and the register block releases its flops from a reset
stage of its own on ``clk_noc``. The stage is the instance ``u_rst_stage`` of
``wp_rst_stage``, whose single flop ``u_rst_stage.stage_q`` is cleared by the
block's ``rst_noc_n`` input and releases one cycle after it. Its output net is
``rst_router_n`` in ``wp_router``, ``rst_node_n`` in ``wp_node`` and
``rst_regs_n`` in ``wp_regs``. It drives the reset pins of the block's flops,
apart from the flops of a node that the synchronizers of its clock crossings
release. Those synchronizers, and the flops that carry the tile reset to the
interfaces in the minimum build (``u_tile_live_sync``), are themselves reset by
the stage. The synchronizer
of ``wp_noc`` (``u_rst_sync``, net ``rst_noc_sync_n``) drives only the stage
flops, so the recovery and removal of every network flop can be timed inside
its block from ``u_rst_stage.stage_q``.

A signal that crosses a block boundary gets a maximum output delay at its
source and a maximum input delay at its sink that add up to one cycle plus a
wire allowance. The wire allowance is 5 percent of the network cycle
(111 ps) for a link to a neighbour and 10 percent (222 ps) for a register
block signal that crosses the die. Hints may travel the hop limit of links and
get four link allowances. Flits on the mesh links and setup requests arrive
at a time that depends on the distance they have come, as described below the
table. Every port also has a minimum delay of 20 ps, so a source must hold its
output for 20 ps after the edge and a sink can rely on that.

.. list-table::
   :header-rows: 1

   * - Signals
     - Source must drive by
     - Sink sees it at
   * - Flits on a mesh link (``rtr_link_flit``)
     - 25% (555 ps)
     - 736, 1,037, 1,338 or 1,639 ps from distance 1, 2, 3 or 4
   * - Flits between router and node (``node_rtr_flit``, the router's local
       port)
     - 30% (667 ps)
     - 35% (778 ps)
   * - Credits and landing tokens toward a router
     - 10% (222 ps)
     - 17% (378 ps)
   * - Credits toward a node
     - 10% (222 ps)
     - 15% (333 ps)
   * - Setup requests (``rtr_link_ssr``)
     - 25% (556 ps)
     - 488, 716, 944 or 1,172 ps from distance 1, 2, 3 or 4
   * - Latency hints
     - 15% (333 ps)
     - 35% (778 ps)
   * - Register block settings
     - 10% (222 ps)
     - 20% (444 ps)
   * - Status toward the register block
     - 50% (1,111 ps)
     - 60% (1,333 ps)
   * - Tile AXI ports, toward the block (tile clock)
     - 40% of 3,333 ps
     - 40% of 3,333 ps
   * - Tile AXI ports, toward the tile (tile clock)
     - 60% of 3,333 ps
     - 60% of 3,333 ps
   * - APB requests toward the register block
     - 40%
     - 40%
   * - APB responses and ``irq_error``
     - 60%
     - 60%
   * - Network reset (``rst_noc_n`` of every block)
     - 10% (222 ps)
     - 20% (444 ps)

The arrivals by distance are the estimates of the Router design page
(Timing) plus 50 ps. A flit leaves its launch router at about 505 ps, and each
link adds 181 ps of wire and each router it passes 120 ps. A setup request
leaves its register at about 260 ps, and each link adds 178 ps of wire and
each repeater 50 ps. These inputs therefore do not add up with the output
budgets of the same ports. The output budget of the setup requests stays at
25 percent while qualification still drives them, and the paths over more
than one link are checked as a whole by ``make synth-bypass`` below. The
router SDC gives each distance of a mesh flit input its own virtual clock, so
that the capture of a flit from each distance is timed on its own. It loads
each mesh flit output with 74 fF, one node pitch of M6 wire and the pins of
the next router at the pitch of 384 um that the estimates assume, and gives
each mesh flit input the slew at the far end of that wire (398 ps).

A flit that bypasses a router enters on one link and leaves on another in the
same cycle. The router SDC gives this path a feedthrough budget of 170 ps
(the 120 ps estimate plus the 50 ps margin) with ``set_max_delay`` from the
virtual clocks of distances 1 to 3 to the mesh flit outputs, in place of the
two link budgets, which leave no time for it. A flit from distance 4 has
reached the hop limit and always stops, so its paths to the mesh flit outputs
are false paths. The node number and the router coordinates are tied off at
the top level and are constrained as arriving at the clock edge.

Clock crossing paths
~~~~~~~~~~~~~~~~~~~~

Three kinds of path cross between the network clock and a tile clock, all of
them inside ``wp_async_fifo`` (Clock crossing and reset handshake):

* a Gray pointer flop into the first flop of its ``wp_sync`` synchronizer,
* a phase flop of one half into the first synchronizer flop of the other half,
* the FIFO storage, written on the push clock, through the read multiplexer to
  the flops and ports of the pop side.

The node SDC and the layout SDC bound every path between the two clocks with
``set_max_delay -ignore_clock_latency`` of 2,222 ps, one period of the faster
clock, in both directions, and set a false path for hold between them. A
pointer path that meets this bound keeps the skew of its bus below a cycle of
either clock, so the synchronizer never sees two steps of the pointer at once.
It also lets a pointer cleared one cycle before its half enters SETTLE reach
the other side before the phase that follows it. A storage entry is read at
least two cycles of the pop clock after its pointer step was launched, so one
period of the faster clock leaves it a margin of at least a cycle. The tile reset
is raw and a false path from its port. The network reset reaches the tile half
of a crossing from the node's reset stage on ``clk_noc``, through the tile
reset of the crossing (``tile_side_rst_n``, the tile reset and the stage
output). That reset asserts the tile half at once, and its release reaches the tile
flops only through the crossing's own reset synchronizer, so its paths to their
asynchronous pins need no recovery check. They stay under the same bound and
are reported as a fourth kind.

``syn/checks.tcl`` reports these paths with OpenSTA after every timing of a
block and a layout. It sorts the endpoints of the paths between the clocks by
the pin and the synchronizer they end in (an asynchronous set or reset pin
for a reset, ``u_*_ptr_sync`` for a pointer, ``u_peer_sync`` for a phase, any
other for a storage read) and prints the count and the worst
slack of each kind in each direction. For every pointer bus it takes the
latest arrival of any bit on its slowest path and the earliest arrival of any
bit on its fastest path, and prints their difference as the skew of the bus
with its bound of 2,222 ps. ``make pnr`` fails a block on a negative crossing
slack or a skew at or above the bound.

Reset release
~~~~~~~~~~~~~

The reset port of the router, every node and the register block
(``rst_noc_n``) is driven by one flop on the network clock in the top level.
The blocks do not depend on whether that flop is the synchronizer of
``wp_noc`` or a stage of the reset distribution between it and the block. The
port therefore has an input delay of 20 percent of the cycle, 10 percent for
that flop and 10 percent for the wire across the die, like the register block
settings, and a minimum delay of 20 ps. ``syn/sta.tcl``, ``syn/size.tcl`` and
the layout timing switch recovery and removal checks on, so the release is
timed on every flop that the reset clears, from the port or from a reset flop
inside the block. Only the raw reset inputs of the clock crossing (and the
tile reset of a node) are false paths, because they enter reset synchronizers.

Before placement the reset net is neither buffered nor loaded by wires, and
the input port drives it as an ideal source. The recovery figures of a
synthesized block therefore leave out the reset tree. Removal is a hold check
on the reset pin and, like hold, is meaningful only once the clock and reset
trees are built. Both are measured on every routed block
(Layout, Constraints).

Results
-------

The figures below are for the default build at the slow corner. Worst slack
is the worst setup slack of any path of the clock, including the I/O budgets.
The router and node rows were measured with the clock uncertainty, the
crossing bounds and the reset timing of the constraints above, so their slack
is taken against 100 ps of setup uncertainty, the node rows on the RTL of
commit 45ee2e9 with the port fence and the reset stage. The register block row
was measured before those constraints, without uncertainty.
The flop-to-flop column is the worst path that starts and ends at flops inside
the block. Each slack cell gives the figure as synthesized and after sizing,
and the last column gives the targets that measured them. Cells include the
RAM macros of each node (Arrays of a node), and area includes theirs. Every
node row was measured with the arrays above the flow's memory limit in RAM
macros. Before the move a compute or host node had 387,654 cells, an HBM node
438,207 and a peripheral node 359,460.

.. list-table::
   :header-rows: 1

   * - Block
     - Instances
     - Cells
     - Area (um2)
     - ``clk_noc`` worst slack (ps)
     - ``clk_noc`` flop to flop (ps)
     - ``tile_clk`` worst slack (ps)
     - Measured by
   * - Router
     - 36
     - 102,735
     - 17,419
     - -620, -458
     - -620, -458
     -
     - ``synth-router``, ``size-router``
   * - Compute node
     - 24
     - 296,179
     - 43,875
     - +33, +33
     - +322, +322
     - +1,444, +1,444
     - ``synth-node_compute``, ``size-node_compute``
   * - HBM node
     - 8
     - 159,457
     - 23,773
     - +33, +33
     - +589, +589
     - +1,444, +1,444
     - ``synth-node_hbm``, ``size-node_hbm``
   * - PCIe host node
     - 1
     - 296,179
     - 43,875
     - +33, +33
     - +322, +322
     - +1,444, +1,444
     - ``synth-node_host``, ``size-node_host``
   * - Peripheral node
     - 3
     - 266,717
     - 39,833
     - +33, +33
     - +322, +322
     - +1,397, +1,397
     - ``synth-node_periph``, ``size-node_periph``
   * - Register block
     - 1
     - 97,130
     - 13,898
     - +108, not sized
     - not reported
     -
     - ``synth-regs``

The worst path of every node runs from the flop that drives
``node_rtr_credit`` to that port, with the credit budget of 10 percent. As
synthesized, the reset stage of a node drives every network flop through one
unbuffered net, so recovery misses by up to 5,497 ps and the bounded crossing
paths by up to 4,640 ps (``make synth-node_periph``). After sizing the reset
net is buffered, recovery is met by +67 to +685 ps and every crossing path by
+129 ps or more. Removal at the stage flop itself misses by 58.2 ps with the
ideal clock of the netlist (Reset release).

The router row is the router with the multi-hop bypass at a hop limit of four,
its coordinates as inputs, allocation one cycle ahead of setup, the
injection-time tier of local allocation, the pair-ordered allocation of the
Router design page (Timing), clock-gated input buffers and the link drivers.
Sized with the link drivers, it keeps -458 ps on the same path (-520 ps and
-358 ps without the uncertainty). Before them it
had 100,647 cells, 16,871 um2 and the same slack as synthesized and sized. The
gates take an
input unit from 24,051 cells to 13,612 (four arrays of 1,165 cells, 1,160 of
them flops, and 8,952 cells of multiplexers and control) with the same 4,640
flops. Measured on the allocation before it was pair-ordered, they took the
router from 153,532 cells and 21,551 um2 to 101,799 cells and 17,094 um2.

The worst path starts at the grant register, goes through the candidate check,
the offered flit, the pair order and both arbitration stages of allocation, and
ends at the rotation keep register. The clock gates are not on it. Every clock
gate enable meets its setup check by 139 ps at the slow corner, with ideal
clocks and the uncertainty. The worst enable follows the valid and VC bits of
a flit from distance 4, which arrive at 1,639 ps (1,191 ps of slack with the
earlier flit budget of 778 ps). ``make synth-router`` reports these checks under "clock gate enable
checks", and its worst slack covers them. Before allocation was pair-ordered
the router missed by 1,578 ps as synthesized and 1,033 ps after sizing, with the
16-bit time compare of the injection-time tier after the input picks.

Before the injection-time tier the router had 124,829 cells, 18,274 um2 and
-871 ps (-465 ps sized) on this path. Before allocation moved ahead it had
114,636 cells and -979 ps (-775 ps sized) at its setup-request outputs, and
-447 ps (-243 ps sized) between flops. The move removed the port paths, and the
allocation stage, now a full cycle from flops to flops, is the worst path.

The table gives the router's cells per unit with its submodules, from the
hierarchical report of ``make synth-router`` (``synth_stat.txt``), before and
after the link drivers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Without link drivers
     - With link drivers
   * - Input units of the four mesh ports (``wp_router_input`` with four
       register arrays each)
     - 55,070
     - 55,070
   * - Input unit of the local port
     - 14,023
     - 14,023
   * - Allocator with its arbiters (``wp_router_alloc``)
     - 19,729
     - 19,729
   * - Crossbar and bypass multiplexers (``wp_router_xbar``)
     - 4,639
     - 5,683 (1,044 of them link buffers)
   * - Write buffers of the mesh inputs (``wp_link_buf``)
     -
     - 1,044
   * - Setup (``wp_router_setup``)
     - 3,557
     - 3,557
   * - Bypass control (``wp_router_bypass``)
     - 2,746
     - 2,746
   * - Credits and landing tokens (``wp_router_credit``)
     - 882
     - 882
   * - Router top level
     - 1
     - 1
   * - Router
     - 100,647
     - 102,735

The input units hold about two thirds of the router. Each holds 4,660 cells in
its register arrays, and the 8,900 to 9,400 cells beside them are the slot
read selects, the selects of the front and following flit, the write steering
of every VC and the read multiplexer of the head registers. No cell of the crossbar or of the link wiring could be removed. The
crossbar selects only the inputs that XY routing can send to each output, and
every output bit is read by the next router or the node.

``make synth-router`` also reports the worst path of every group of router
link ports against the router constraints. The table compares the netlist
with the link drivers to the netlist before them, timed with the same
constraints.

.. list-table::
   :header-rows: 1

   * - Link path (budget)
     - Without link drivers (ps)
     - With link drivers (ps)
   * - Flit launch into 74 fF, grant register to a mesh flit output (leaves by
       555 ps)
     - -202
     - -42
   * - Flit feedthrough, mesh flit input to output (170 ps)
     - -164
     - -1
   * - Flit capture from distance 4 (arrives at 1,639 ps)
     - +215
     - +183
   * - Setup request output (leaves by 556 ps)
     - -354
     - -354
   * - Credit or token input (arrives at 378 ps) to a setup request output
     - -338
     - -338
   * - Setup request input to a flop (arrives at 488 to 1,172 ps)
     - +421
     - +421
   * - Hint output (leaves by 333 ps)
     - +3
     - +3
   * - Credit and token outputs (leave by 222 ps)
     - +86
     - +86

Both columns were measured before the clock uncertainty, which takes 100 ps
from every row. With it and after sizing, the flit launch misses by 96 ps, the
feedthrough by 101 ps, the setup request output and its path from an incoming
token by 339 ps, the hint output by 91 ps and the credit and token outputs by
18 ps, and the capture from distance 4 meets with 83 ps (``make size-router``).

The link buffer takes the feedthrough from 334 ps to 171 ps. It is measured
with the slew of 398 ps at the end of the link wire on the multiplexer input,
and the multiplexer and buffer need 1 ps more than the budget. The write
buffer adds 32 ps to the capture. The setup request output and its path from
the returns miss by the same amount as before, because qualification still
drives the request. Both move to flops with the setup register of the
pipeline plan.

The node rows were measured after the change to the initiator's injection
described below. The compute node was measured with credits leaving the node
by 10 percent of the cycle, the budget that the router now needs. The HBM,
host and peripheral rows were measured with the earlier 15 percent, and at 10
percent their worst path, the flop that drives ``node_rtr_credit``, has 111 ps
less, as the compute row shows.
The HBM node has no initiator interface, so the change does not touch it. The
register block row was synthesized with the regulator registers, and its
sized timing was not run.

Before the change the nodes with an initiator failed on two paths that meet
in the class injector of the initiator interface. The first starts at the
router's credit input (``rtr_node_credit``), goes through the credit check and
grant of the node's injection arbiter, the slot and candidate choice of the
class injector, the firewall check and the spend of the regulator, and ends at
the regulator's ``urgency_q``. At the compute node it missed by 316 ps as
synthesized and 99 ps after sizing, and its branch into ``chunks_left_q`` of
the write table missed by 217 ps. The second starts at the write buffer's
``drain_sel_q`` and reaches the same register through the write chunk at the
buffer head and the firewall (-96 ps as synthesized, +48 ps after sizing).

The class injector now checks the read and the write candidate each with its
own firewall instance, so neither the grant nor the choice between the
candidates lies in front of a firewall. The choice is made without the output
slot, and the grant only qualifies it. The write table forms both next chunk
counts ahead and lets a dropped chunk select between them. The behaviour at
the interface ports does not change, and each class injector has one more
firewall of about 3,600 cells. With the change the host and peripheral nodes meet timing. The worst path of
the host node is the flop that drives ``node_rtr_credit``, whose slack is set
by the output budget, and at both nodes every endpoint of the two former paths
has more than 300 ps of slack as synthesized.

Most of a node was flop storage with its hold multiplexers. In the host node
the response assembly buffers of the target interface took 68,790 cells, the
reorder buffer slot logic 43,592, the read chunk unit 40,244, the four 256-bit
clock crossing FIFOs 48,810 and the four eject FIFOs 21,712. At an HBM node
the response assembly buffers were four times as large (32 x 1,024 bits),
which made it the largest node. With the buffers in four register files the
HBM node shrinks from 438,207 cells and 55,128 um2 to 156,284 cells and
23,243 um2. The table gives the cells per unit with its submodules, both
measured by ``make synth-node_hbm``, the first on the design before the move
with ``SYNTH_MEMORY_MAX_BITS`` raised and the second at the default limit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Buffers in flops
     - Buffers in RAM
   * - Response read path and buffers (``wp_ni_targ_rdata``)
     - 303,720
     - 17,042 (4 macros)
   * - Response sequencers (``wp_ni_targ_inject``, both classes)
     - 11,572
     - 16,250
   * - Request intake (``wp_ni_targ_intake``, both classes)
     - 31,073
     - 31,238
   * - Read and write tracking tables
     - 34,019
     - 33,923
   * - Rest of the target interface
     - 4,467
     - 4,481
   * - Clock crossing
     - 28,995
     - 28,995
   * - Eject FIFOs and injection arbiter
     - 23,659
     - 23,653
   * - Node top level
     - 702
     - 702
   * - HBM node
     - 438,207
     - 156,284

The sequencers grow by their fetch registers and two-flit output queues. The
clock-gated codes array takes 2,081 cells of the read path.

The compute node shrinks from 387,654 cells to 289,414, both measured by
``make synth-node_compute``, the first on the design before any array moved
with ``SYNTH_MEMORY_MAX_BITS`` raised. The table gives its largest units with
their submodules. The host node has the same units and figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - Arrays in flops
     - Arrays in RAM
   * - Response assembly buffers (``wp_ni_targ_rdata``)
     - 69,100
     - 8,569 (6 macros)
   * - Read chunk requests (``wp_ni_rob_rd_chunk``)
     - 40,244
     - 2,600 (4 macros)
   * - Write buffer (``wp_ni_init_wbuf``)
     - 13,291
     - 6,909 (6 macros)
   * - Write injection (``wp_ni_init_inject``)
     - 6,606
     - 3,479
   * - Read table (``wp_ni_rob_rd_table``)
     - 15,583
     - 17,457
   * - Reorder slots (``wp_ni_rob_slots``)
     - 43,592
     - 43,138
   * - Request intake of the target (``wp_ni_targ_intake``)
     - 26,716
     - 26,764
   * - Eject FIFOs
     - 21,712
     - 21,712
   * - Clock crossing W and R FIFOs, both ports
     - 48,810
     - 48,810
   * - Compute node
     - 387,654
     - 289,414

The largest units left are the reorder slot logic, whose descriptors need two
writes a cycle, and the clock crossing FIFOs, whose eight entries stay below
the flow's memory limit.

The following paths fail and must be fixed in the RTL. The constraints stay as
they are.

.. list-table::
   :header-rows: 1

   * - Block
     - Path
     - Slack, synthesized and sized (ps)
   * - Router
     - Grant register, candidate check, offered flit, pair order, input and
       output arbitration of allocation, rotation keep register
     - -520, -358
   * - Compute node, before the injection change
     - ``rtr_node_credit`` input, injection arbiter grant, class injector
       choice, firewall, regulator spend, ``urgency_q``
     - -316, -99
   * - Compute node, before the injection change
     - The same path into ``chunks_left_q`` of the write table
     - -217, -68
   * - Compute node, before the injection change
     - Write buffer ``drain_sel_q``, write chunk, firewall, regulator spend,
       ``urgency_q``
     - -96, +48

The injection change removes the node paths. With it the compute node meets
timing by 133 ps without the clock uncertainty and by 33 ps with it, set by
the output budget of ``node_rtr_credit``.

Reset release and clock crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the reset and crossing figures of the router and the
peripheral node, which holds a narrow initiator crossing, a narrow target
crossing and the width converter, on the RTL of commit 45ee2e9 with the reset
stage of each block. Slack is in ps at the slow corner, as synthesized and
after sizing. The crossing rows are from the sizing run, and the skew is that
of the worst pointer bus, with its bound of 2,222 ps.

.. list-table::
   :header-rows: 1

   * - Check
     - Router
     - Peripheral node
   * - Recovery
     - -1,803, +887
     - -5,497, +67
   * - Removal
     - -58, -58
     - -58, -58
   * - Pointer paths, each way (count, slack)
     - none
     - 34, +2,075
   * - Phase paths, each way
     - none
     - 20, +2,034
   * - Storage reads, tile clock to network clock
     - none
     - 2,257, +911
   * - Storage reads, network clock to tile clock
     - none
     - 465, +622
   * - Reset paths, network clock to tile clock
     - none
     - 226, +708
   * - Pointer skew, worst bus
     - none
     - 63
   * - Measured by
     - ``synth-router``, ``size-router``
     - ``synth-node_periph``, ``size-node_periph``

Every removal figure is the input port ``rst_noc_n`` straight into the reset
pin of the stage flop, with its minimum delay of 20 ps against a removal time
of 28 ps and the hold uncertainty of 50 ps, and it stands until the clock tree
is built (Reset release). As synthesized, the stage flop drives every reset
pin of the block through one unbuffered net (1,864 pins in the router), which
sizing buffers. A storage read into the network clock ends at a flop of the
target interface, and one into the tile clock at a tile port with its output
budget. A reset path runs from the node's stage flop to an asynchronous pin on
the tile side of a crossing (Clock crossing paths). The skew of every pointer
bus is at most 63 ps, taken over both transitions of every bit on the netlist
without wires.

Four-link traversal and setup paths
-----------------------------------

``make synth-bypass`` times the longest traversal of the bypass, from the
launch flop of one router through the crossbar, the links and bypass
multiplexers of three bypassed routers, to the capture flop of the fifth
router in a row, at the slow corner and 2,222 ps. The path is composed from
three pieces that OpenSTA measures on the router netlist with zero external
delays, and the wire delays between them:

* launch, from any flop to an east link output (``rtr_link_flit``),
* feedthrough, from a west link input (``link_rtr_flit``) to an east link
  output, through the bypass multiplexer,
* capture, from a west link input to any flop, setup time included.

The link is one node pitch of the 3x3 layout mesh long. The pitch is the
square root of the synthesized area of a router plus that of the largest node
kind, divided by the core utilization of the flow (50 percent). The wire is on
M6 with the resistance (0.01186 kohm/um) and capacitance (0.1761 fF/um) of the
platform's ``setRC.tcl``. Each link output is loaded with the wire
capacitance plus the input pins that one link bit drives in the receiving
router, each link input gets the slew at the far end of the wire (2.2 times
its Elmore delay), and each link adds the Elmore delay of a uniform line with
that pin load at its end.

The setup path is composed the same way: from a flop through local allocation
to the setup request output (``rtr_link_ssr``), over one to four pitches of
wire, and from the setup request input of that distance through the distance
arbitration to a flop. A setup request wire spans up to the hop limit of
pitches, which is too long to leave unbuffered, so it is modelled as repeated
at every router. The repeater delays are not counted, and the setup figures
are therefore a lower bound.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Without link drivers
     - With link drivers
   * - Node pitch (router area, compute node 43,131 um2)
     - 346.4 um (16,871 um2)
     - 348.0 um (17,419 um2)
   * - Link wire delay, load per link bit (receiver pins)
     - 175 ps, 73.2 fF (12.2 fF)
     - 140 ps, 64.5 fF (3.3 fF)
   * - Launch (grant register, VC multiplexer, crossbar, bypass multiplexer,
       link buffer)
     - 733 ps
     - 568 ps
   * - Feedthrough (bypass multiplexer, link buffer)
     - 330 ps
     - 153 ps
   * - Capture (write buffer, slot write)
     - 366 ps
     - 389 ps
   * - Four-link traversal (launch, four wires, three feedthroughs, capture)
     - 2,790 ps, slack -568 ps
     - 1,976 ps, slack +246 ps
   * - Setup launch (candidate register, qualification, setup request output)
     - 1,535 ps
     - 1,538 ps
   * - Setup path over three links (launch, wire, distance ranking)
     - 2,689 ps, slack -467 ps
     - 2,696 ps (148 ps of wire per pitch, 716 ps of ranking), slack -474 ps
   * - Setup path over four links
     - 2,777 ps, slack -555 ps
     - 2,785 ps, slack -563 ps

Both columns were measured on the synthesized netlists without sizing, with
``syn/bypass.tcl`` of ``make synth-bypass``. The pitch was taken from the
router area of each netlist and the compute node area of the Results table
(``make synth-node_compute``), the largest node since the node arrays moved
into RAM macros, and passed to the script as ``NODE_PITCH``, because the
compute node was not synthesized again for this run. The write buffer on each
mesh input leaves 3.3 fF of pins at the end of a link instead of 12.2 fF, which
shortens the wire. Before the injection-time tier and the allocation-only hint
rule, with a pitch of 384 um from the HBM node before its buffers moved into
RAM macros, the traversal missed by 657 ps and the setup path over three links
by 372 ps. Before allocation moved ahead the traversal missed by 846 ps and the
setup path over three links by 1,682 ps, because local allocation took
2,657 ps to the setup request output.

The four-link traversal now meets the cycle with 246 ps of slack on the
unsized netlist. The 100 ps of clock uncertainty of the pipeline plan and the
wires inside the routers must still come out of that slack. The setup path
still fails, because the setup request leaves qualification at 1,538 ps
against its budget of 556 ps. The setup register of the pipeline plan moves it
to flops.


What was not run
----------------

* The whole ``make synth`` run, which also times the bypass paths of a row of
  routers.
* The compute node was not synthesized again for the pitch of
  ``make synth-bypass``. Each block was synthesized on its own after the node arrays moved
  into RAM macros, and the mesh total is the sum of those runs.
* Wires inside a block for the figures of this section. Every block figure
  here is taken on the synthesized netlist, before or after sizing, and only
  the bypass paths include link wires. Only ``router_credit`` has been
  placed and routed to the end, and the layout of ``rob_ram`` has not
  finished (Layout below).
* Hold timing of the synthesized blocks. Each report lists the worst hold
  path, but hold is not meaningful before the clock tree exists. Hold after
  layout is measured only for the routed ``router_credit``.
* Recovery and removal of the resets with a built reset tree, outside the
  routed blocks of the Layout section. The figures of ``make synth`` take the
  reset net without buffers or wires.
* The top level itself. ``wp_noc`` and ``wp_mesh`` add only wiring, tie offs
  and one reset synchronizer, and the wires between blocks are covered by the
  budget allowances only.
* The minimum build, apart from its router (``make synth-router_min``: 94,659
  cells, -489 ps as synthesized and -307 ps sized with the uncertainty, from
  the grant register to the credit counters as synthesized and to the wait
  counters of the setup unit after sizing).
* Removal of the input units that face the mesh edge. One router netlist
  serves every position, so the 24 edge-facing input units of the 6x6 mesh are
  counted although their inputs are tied off.


Layout
------

``make pnr`` places and routes the blocks of a 3x3 mesh with one network
interface of each kind through the stock OpenROAD flow scripts on ASAP7. A
router is about 100,000 cells and a node between 360,000 and 440,000, while
the flow on this platform takes about 18 GB of memory at 60,000 cells and an
hour to route 30,000. The mesh is therefore laid out unit by unit, and no
block is meant to exceed 40,000 synthesized cells. Where a unit has a size
parameter and exceeds that at its full size, it is laid out at a reduced size.

Every block comes from ``syn/pnr/config.mk``, selected by ``PNR_BLOCK``, and
is constrained by ``syn/pnr/constraint.sdc``. Both use the platform settings of
``syn/asap7.mk`` (the slang frontend, ``-noabc``, the WC and BC corners with
the macro Liberty files, a macro halo of 2 um and the register file macros of
the reorder buffer). Each block is synthesized flat, because it is a single
unit. The core utilization is 50 percent. The setup, bypass and crossbar units
of the router carry whole links and setup requests on their ports, so their
size is set by the pins, and they start at 15 percent (``router_credit`` at 20
and ``rob_ram`` at 25). Pins are placed one track apart, twice as dense as the
flow default, on M4 at the sides and M5 at the top and bottom. The 6,136 pins
of ``tgt_inject`` would need a die perimeter of 295 um on those two layers,
which the unit reaches only at 12 percent. Its layout at 12 percent was still
buffering its long pin-to-pin wires after placement (``3_4_place_resized``)
when it was stopped after 72 minutes, so ``tgt_inject`` places its pins on M4
and M6 and on M5 and M7 (``IO_PLACER_H`` and ``IO_PLACER_V``) and starts at 35
percent. The first layout of ``router_setup`` at 30 percent stopped in pin
placement with 2,046 pins for 1,660 positions (``PPL-0024``).

Every block repairs hold to a margin of 20 ps (``HOLD_SLACK_MARGIN``) after
clock tree synthesis and global route. A repair to zero on the estimated wires
of global route left paths at -1.6 to -16.9 ps at the BC corner once they were
detail-routed, among them a macro address pin of ``ini_rd_chunk`` that comes
straight from the block inputs and the valid outputs of ``tgt_issue`` and
``tgt_wgen``. The units put no buffer on their ports (``DONT_BUFFER_PORTS``),
because in the layout of a whole node or router their ports are nets between
units, where a buffer at each end would not sit. Their inputs then have no
driver resistance and their outputs no load beyond the pin, as in the netlists
that the budgets come from, and the wire between two units is left to the
margin of the budgets. The register block keeps its port buffers, because its
ports drive wires across the die.

Two settings differ by block. The link drivers of ``router_xbar``
(``u_link_driver`` in ``wp_link_buf``) are marked dont-touch before the
floorplan (``syn/pnr/dont_touch.tcl``), because the floorplan and placement
steps remove buffers and the resizer would size the drivers for the pins of the
block instead of the link wire. ``node_inject`` starts at 40 percent, because at 50 percent its hold buffers
found no legal sites in detailed placement (``DPL-0036``). The port fence is
sized by its 1,500 pins at 15 percent. At 50 percent its hold buffers found no
legal sites, and at 30 percent its global route stopped for congestion
(``GRT-0116``).

Blocks
~~~~~~

The routers and nodes use the parameters of the 3x3 mesh (``MESH_X`` and
``MESH_Y`` of 3, its node table and the default hop limit of 4). The cell
counts are from the hierarchical synthesis of the 6x6 router and HBM node
(``make synth-router``, ``make synth-node_hbm``), and of the host node for the
initiator units, which were counted before the injection change, except where a
figure names the RAM macros (``make synth-node_compute``). A dash means that
the unit was not counted.

.. list-table::
   :header-rows: 1

   * - Block (``make pnr-<block>``)
     - Unit
     - Parameters
     - Cells in the 6x6 synthesis
   * - ``router_input``
     - ``wp_router_input``, a mesh-facing input
     - ``PLAN_AHEAD`` 1
     - 13,600
   * - ``router_alloc``
     - ``wp_router_alloc`` with its arbiters
     -
     - 19,729
   * - ``router_setup``
     - ``wp_router_setup``
     -
     - 3,557
   * - ``router_bypass``
     - ``wp_router_bypass``
     -
     - 2,746
   * - ``router_credit``
     - ``wp_router_credit``
     -
     - 882
   * - ``router_xbar``
     - ``wp_router_xbar``
     -
     - 5,683 with 1,044 link buffers
   * - ``ini_rd_table``, ``ini_wr_table``
     - read and write tables of the reorder buffer, with address decode
     -
     - \-
   * - ``ini_rd_chunk``
     - ``wp_ni_rob_rd_chunk``
     -
     - 2,600 with four macros (40,244 in flops)
   * - ``ini_slots``
     - ``wp_ni_rob_slots``
     - ``SLOTS`` 48 of 64
     - 43,138 (44,619 flat, 33,220 flat at 48 slots)
   * - ``ini_wbuf``, ``ini_inject``, ``ini_qos``, ``ini_rsp``, ``ini_rpath``,
       ``ini_stat``
     - write buffer, class injector (latency class) with its firewalls,
       regulator, response and R path units, counters
     -
     - \-
   * - ``rob_ram``
     - ``wp_ram_1r1w``, the reorder buffer data array, eight
       ``fakeregfile_128x64`` macros
     - 256 x 256 bits
     - 8 macros, 2,202 um2
   * - ``tgt_intake``
     - request intake of one class, with its command queue
     -
     - 15,536
   * - ``tgt_issue``, ``tgt_wgen``
     - issue order, write generation
     - 32 buffers
     - 1,097, 2,491
   * - ``tgt_rd_table``, ``tgt_wr_table``
     - tracking tables of an HBM node
     - 64 and 32 entries
     - 22,615, 11,404
   * - ``tgt_rdata``
     - response assembly buffers, with four ``fakeregfile_128x64`` macros
     - 64 entries, 32 buffers
     - 17,042 (303,720 while its buffers were flops)
   * - ``tgt_inject``
     - response injector of one class
     - 64 read and 32 write entries, 32 buffers
     - 5,789
   * - ``node_inject``, ``node_eject``
     - node injection and ejection
     -
     - 1,927, 21,732
   * - ``cdc``
     - ``wp_axi_cdc`` of a wide port
     -
     - 28,690
   * - ``dwc``
     - ``wp_axi_dwc``
     -
     - \-
   * - ``port_fence``
     - ``wp_axi_port_fence`` of a wide subordinate port
     -
     - 2,057 with its two queues
   * - ``regs``
     - ``wp_regs`` of the 3x3 mesh
     -
     - 97,130 for the 6x6 mesh

The slot unit of the reorder buffer is the one block laid out at a reduced
size. Its flat synthesis in the layout flow gives 44,619 cells at the full 64
slots, so ``syn/pnr/config.mk`` sets its ``SLOTS`` parameter to 48, which gives
33,220 cells. Every slot is a row of the same flags, descriptor, owner and
response codes, so the unit shrinks in proportion and its logic stays the same.
48 slots keep the six-bit slot index and the six levels of the read
multiplexers of the full unit, while 32 slots would leave out one level. ``SLOTS`` defaults to
the 64 slots of the package, and only the layout block sets it. Both counts
were taken with the flow's ``synth`` target on the block configuration, and
its layout at 48 slots is in Results.

The read chunk unit has no size parameter and is laid out whole, although its
count in the hierarchical synthesis was just above the limit. It was counted
while its requests were flops, and it now holds four register file macros in
their place. ``make pnr`` reports the synthesized count of each block and fails
a block above 40,000 cells.

The logic in the unit tops (``wp_router``, ``wp_ni_init``, ``wp_ni_targ``,
``wp_node``, ``wp_mesh`` and ``wp_noc``) holds wiring, tie-offs and a few
gates between the units and is not laid out. The bulk-class injector is the
latency-class module with another class parameter, and the narrow and target
clock crossings are the same module with other AXI types, so each is laid out
once.

Running it
~~~~~~~~~~

``make pnr`` lays out every block in turn and prints the summary of all of
them. ``make pnr-<block>`` lays out one block from an empty folder and
prints its summary. Each run uses ``PNR_CORES`` cores (3 by default). The flow
writes to ``build/pnr`` (results, reports and logs under
``asap7/<block>/base``), and the output of each run is in
``build/pnr/<block>_flow.log``.

After the flow has finished, ``syn/pnr/timing.tcl`` loads the final database
with its extracted parasitics, sets the clocks propagated and prints the
cells, area, utilization, unrouted nets and the worst setup and hold slack of
every clock at both corners, each with its start and end point. For a block
with macros it prints their placement and the worst paths into and out of
their pins. ``syn/pnr/report.py`` reads this output, the router violation count
of the route step (``5_2_route.json``) and the run time and peak memory of
every step. It prints one table with a row per block and clock (cells, area,
utilization, setup and hold slack at both corners, DRC count, unrouted nets,
run time and peak memory). It fails a block that has not run, and a block
where a file or section is missing, a line does not parse, or a figure misses:

* negative setup or hold slack on any clock at either corner,
* a router DRC violation or an unrouted net,
* a macro that is not placed or has no timing,
* more than 40,000 synthesized cells, or a step above 18 GB.

The ports between units take the budgets of ``syn/pnr/budget/<block>.sdc``
(Budgets of the unit ports below). ``make pnr-budgets`` measures them again
from the hierarchical netlists of ``make synth-router`` and
``make synth-node_<kind>`` in ``build/syn`` and rewrites the fragments. Run it
after a change to the RTL of a router or node unit and commit the fragments
with the change.

``make gate`` runs the routed netlist of every block in Icarus with the ASAP7
cell models, and ``make gate-<block>`` runs one. The flops start unknown, the
clocks run, every other input is held at zero, and each reset is asserted for
five network cycles. The check fails if a control output is unknown in the
last reset cycle or in the ten cycles after the release, and a block without a
routed netlist fails. ``router_credit`` has its own testbench
(``dv/gate/tb_gate_credit.sv``), which checks every output. For every other
block ``syn/pnr/gate_bench.py`` writes the testbench from the ports of the
routed netlist. It checks every output except the payloads that a valid or a
read enable qualifies, which ``GATE_DATA_PORTS`` in ``dv/gate/test.mk`` names
by pattern (such as ``*info``, ``*flit``, ``*data`` and ``*_index``), and it
prints the payloads that stay unknown. ``router_xbar`` has no flops and no
clock, and the only output of ``rob_ram`` is read data, which the macros leave
unknown until it is written, so neither is checked.

Constraints
~~~~~~~~~~~

The network clock is 2,222 ps and the tile clock 3,333 ps. The SDC creates the
clocks that a block has (``clk_noc``, or ``clk`` of the RAM, and at the clock
crossing ``mgr_clk`` as the tile clock and ``sub_clk`` as the network clock)
and gives every data port a maximum and a minimum delay. Ports on a block
boundary of the mesh keep the budgets of the block constraints above, except
the link ports of the router units, which still take the earlier fractions
(flits by 35 percent, credits and tokens by 15 and setup requests by 45, with
no distance and no link load) and the earlier feedthrough budget of 10
percent. A port between two units takes the measured budget of its block
(below). A unit input that the node feeds straight from its register block
inputs (``class_threshold``, ``fw_cfg``, ``tenant``) has no measured budget,
because the measurement leaves out nets that reach a node port, and takes the
register block budget of the node constraints, 20 percent of the cycle.
Every minimum delay is 20 ps, except at a unit input that a flop or gate of
another layout unit drives in the netlist, which takes 70 ps as its minimum
input delay. The unit that drives it holds its output for 20 ps plus the hold
uncertainty of 50 ps in its own check, so a path between two units pays the
hold uncertainty once. The fragments list these inputs (``unit_held``). An
input from the logic of a unit top, which no layout checks, keeps 20 ps.

The port fence runs on the tile clock of its subordinate in the default build
and on the network clock in the minimum build. It is laid out on the tile
clock of the default build at 3,333 ps. Its subordinate side (``sub_req``,
``sub_rsp``) takes 40 percent of the cycle, the tile budget of the node
constraints, and its fence request, the last flop of its synchronizer, the 5
percent of a flop output. Its other ports get the default half cycle, because
the budget measurement times only the network clock. The minimum build, where the fence
faces ``tgt_issue`` and the other target units directly on the network clock,
is not laid out.

The delays of every port are taken against the clock pin of one register of
the block. After clock tree synthesis the unit on the other side of a port is
therefore taken to launch and capture with the same tree latency as the block.
Timed against the clock source, every input would arrive a full tree latency
early at its flop and need a hold buffer. With source-referenced delays the
credit unit needed more hold buffers than the flow allows (``RSZ-0060``).

The resets of the clock crossing are released by its own synchronizers and are
false paths. Every other block takes its reset from one flop on the network
clock (20 percent of the cycle, as in the block constraints) and times its
release as recovery and removal. The ``cdc`` block bounds the paths between its
two clocks as the node constraints do (Clock crossing paths). The flit
feedthrough of the router keeps its ``set_max_delay`` budget. Every clock has a
setup uncertainty of 100 ps and a hold uncertainty of 50 ps, also after clock
tree synthesis, where the propagated clocks already hold the skew of the
block. The uncertainty then stands for the skew between a unit and its
neighbours, which a unit laid out alone does not see, and for the jitter.

``syn/pnr/timing.tcl`` prints, for each corner, the uncertainty read from the
worst setup and hold paths, the worst recovery and removal slack, and the
crossing paths and pointer skew of ``syn/checks.tcl``. ``syn/pnr/report.py``
adds the recovery and removal slack and the uncertainty to its table and fails
a block on a negative recovery, removal or crossing slack, a pointer skew at or
above its bound, or a log without the uncertainty.

Budgets of the unit ports
~~~~~~~~~~~~~~~~~~~~~~~~~

A port between two units gets an input delay at the unit that receives it and
an output delay at the unit that drives it, and the two add up to the cycle
less the allowance of each side (below).
Each side gets time in proportion to the delay it has in the synthesized
block. The budgets are measured by OpenSTA on the hierarchical netlists of
``make synth``, in which every unit is a module instance, and each block has
its own fragment ``syn/pnr/budget/<block>.sdc``, which
``syn/pnr/constraint.sdc`` reads.

``syn/pnr/budget.tcl`` loads each netlist (the router and the compute, host,
peripheral and HBM nodes) with the slow corner libraries and the block SDC of
``make synth``, and sets the clock uncertainty to zero. The budgets divide the
whole cycle, and every unit layout takes the uncertainty out of its own checks,
so a path between two units pays it once in each unit, and a path from an
input to an output of one unit needs the uncertainty within its share. For every pin of an instance of a layout unit it finds the cell
that drives the net on the pin, because OpenSTA keeps no arrival or slack on a
hierarchical pin (its pin properties read -INF and INF there). It takes the
latest arrival *A* at that cell and the worst slack of the paths through it,
over both transitions and every load of the net. With *S* the worst such slack of any unit port in the netlist
and *T* the period of 2,222 ps, the budget of the port is

.. math::

   B = L + A \cdot \frac{T - L}{T - S}

with a launch allowance *L* of 100 ps. *B* is the input delay of the receiving
unit, and *T - B* the output delay of the driving unit. Every arrival of one
netlist is scaled by the same factor, so on every path through a unit the unit
gets its own delay times that factor, and while *S* is at least *L* no unit
gets less than it takes in the netlist. A factor per net would not do this. An
input and an output of one unit can lie on paths of different slack, and their
budgets would then leave the path between them less than its delay.

The launch allowance goes to the unit that drives the port and cancels on a
path through a unit. A flop that drives a unit port straight away has an
arrival of about its clock-to-output delay in the netlist, and a share in
proportion to that alone would leave its layout no room for the output load,
the clock tree and the setup uncertainty. With a share in proportion to the
arrival alone, the flops of ``tgt_issue`` that drive ``ni_tile_ar`` got 142 ps
and needed 135 ps of clock-to-output and buffer delay plus the uncertainty of
100 ps.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Worst slack of the block
     - Worst slack through a unit port (*S*)
     - Factor
   * - ``wp_router``
     - 102,735
     - -519.7
     - -519.7
     - 0.774
   * - ``wp_node_compute``, ``wp_node_host``
     - 296,179
     - +133.1
     - +339.2
     - 1.127
   * - ``wp_node_periph``
     - 266,717
     - +133.1
     - +287.9
     - 1.097
   * - ``wp_node_hbm``
     - 159,457
     - +133.1
     - +689.0
     - 1.384
   * - ``wp_node_hbm``, current RTL
     - 159,478
     - +133.1
     - +552.0
     - 1.271

The first four rows are the netlists of commit 45ee2e9, and every fragment
except those of ``tgt_intake`` and ``tgt_issue`` comes from them. The command
queue of the target interface later gained the answer mark and the port
``cmd_answer`` between those two units, so their fragments were measured again
on the last row, a netlist of the HBM node synthesized as ``make
synth-node_hbm`` synthesizes it (``make pnr-budgets BUDGET_DESIGNS=node_hbm``,
with only those two fragments kept). Its worst path through a unit port runs
from ``answer_mode`` through the command queue to ``rd_alloc_info``. Where
these two units face the other target units, the two sides of a port take
budgets of different factors, and no layout has timed such a path whole.

A few rules complete the budgets:

* A pin whose net reaches a port of the router or node is on the block
  boundary and keeps the budgets of the block constraints. Clocks and resets
  keep their own rules.
* Where a unit has several instances, in one netlist or in several node kinds,
  every budget of the unit comes from one of them. It is the instance whose
  budgets leave the unit least time, on average over the ports that every
  instance times. A port that this instance does not time takes the next
  instance in that order. The fragment names the instance and the ports taken
  from another. The target interface units take only the HBM node, whose
  parameters they are laid out with, and ``cdc`` only the wide initiator
  crossing.
* Delays are rounded up to 10 ps, which costs a path between two units at most
  20 ps.
* A unit port with no timed path in any netlist, such as an output that the
  node leaves open (``rsp_answered`` of the write table), keeps half the cycle,
  and a flop output of the neighbouring unit (a name ending in ``_q``) 5
  percent. The synthesis log of a layout (``1_synth.log``) counts the measured
  ports and names the buses that fell back to these defaults.

The instance is taken whole because budgets taken port by port let a path
through a unit take its input budget from one node kind and its output budget
from another. Taken port by port, the traffic class bit ``req[7]`` of
``ini_rd_chunk`` had its input delay of 1,030 ps from the peripheral node and
``req_ready`` its output delay of 1,220 ps from the compute and host nodes, so
the 63 ps multiplexer between them got -28 ps before the allowance below and
the layout missed by 83.2 ps. Both now come from the peripheral node, which
gives ``req_ready`` 1,110 ps and the path 82 ps.

The script counts the ports whose budget leaves a unit less time than it took
in one of its instances, and the fragment states that count. Within one
instance this cannot happen while *S* is at least *L*, so it comes only from
instances that disagree, and the fragments of the node units have none. The
router misses timing as synthesized, so *S* is below *L* and its factor below
one, and its unit fragments have 4,197 rows that leave a unit less than it
takes in the netlist, short by up to 561 ps (``router_input``). Its budgets
cannot be met until the router meets timing.

Every unit port, measured or given a default, then loses a fixed allowance of
50 ps from its input or output delay in ``syn/pnr/constraint.sdc``. The
allowance is the same for every block and is not part of the fragments. Both
layouts of a path between two units take the setup uncertainty of 100 ps out of
their checks, and the two allowances give one of them back, so the path pays
the uncertainty once and gets the cycle less the uncertainty over both
layouts. A path through a unit gets its measured share plus 100 ps, out of
which its layout pays the uncertainty. The netlists of ``make synth`` have ideal clocks, while a unit layout clocks
its flops up to about 20 ps from the register that the port delays are
referenced to (15 ps in ``tgt_issue``). That offset would not sit on the path
in a layout of the whole node either, and is left to the launch allowance and
the margin of the budgets.

The budgets come from netlists without placement, so they leave each unit the
margin of its factor (10 to 13 percent in the initiator units, 38 percent in
the target units) for the wires and buffers of the layout. The committed
fragments were measured with ``make pnr-budgets`` on netlists of the RTL of
commit 45ee2e9 (``make synth-router`` and ``make synth-node_<kind>`` of the
four node kinds), which holds the port fence and the reset stage of every
block. The same measurement brought in the launch allowance, so the change of
each fragment since the layouts of commit 2811e01 comes from both, and the
effect of each was not measured apart. The worst slack through a unit port of
the peripheral node fell from +397.0 to +287.9 ps with the RTL.

Results
~~~~~~~

The figures are from the routed database with extracted parasitics and
propagated clocks. Slack is given in ps as the worst setup and hold slack of
``clk_noc`` (of the tile clock for ``port_fence``) at the WC and BC corners,
against the setup uncertainty of 100 ps and the hold uncertainty of 50 ps.
Recovery and removal are the worst slack of both corners. The blocks below ran
with the constraints, flow settings and budget fragments of this tree. Their
RTL is that of this tree, which for every block but ``tgt_intake`` and
``tgt_issue`` is the RTL of commit 45ee2e9. The first ten rows ran on 2 cores
each (``PNR_CORES=2``) and the next five on 3, on a machine shared with up to
four other layouts, builds and tests at a load average of 6 to 14 on 8 cores.
The last nine, from ``node_eject``, ran on 4 cores (``node_eject``,
``ini_stat``, ``rob_ram``), 3 or 2 (``cdc``), two or three at a time and partly
beside a run of ``.ci/run`` on 2 cores. ``cdc`` is timed on both of its clocks,
and its row gives the worse of the two. Every block routed with no DRC
violation and no unrouted net.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells, synthesized and routed
     - Area (um2), utilization
     - Setup WC, BC
     - Hold WC, BC
     - Recovery, removal
     - Run time, peak memory
     - Measured by
   * - ``router_credit``
     - 882, 1,739
     - 191.2, 30.7%
     - -28.8, -17.8
     - -33.8, -41.6
     - +1,332.3, +49.1
     - 5.6 min, 1.3 GB
     - ``pnr-router_credit``
   * - ``ini_rd_chunk``
     - 11,122, 14,945 and 4 macros
     - 2,267.3, 58.7%
     - -52.2, -2.9
     - +29.3, -15.9
     - +1,428.3, +22.1
     - 40.3 min, 4.2 GB
     - ``pnr-ini_rd_chunk``
   * - ``ini_qos``
     - 2,874, 3,069
     - 345.8, 52.3%
     - +16.0, +91.7
     - +44.8, -14.3
     - +1,442.5, +15.3
     - 10.3 min, 1.7 GB
     - ``pnr-ini_qos``
   * - ``ini_rpath``
     - 6,843, 9,387
     - 1,160.1, 62.0%
     - -40.3, +37.5
     - +28.0, +0.3
     - +1,458.7, +28.8
     - 16.5 min, 3.8 GB
     - ``pnr-ini_rpath``
   * - ``ini_inject``
     - 8,692, 8,678
     - 1,003.5, 50.4%
     - -5.8, +12.0
     - -22.7, -37.0
     - +1,532.0, +18.1
     - 23.3 min, 2.9 GB
     - ``pnr-ini_inject``
   * - ``tgt_wgen``
     - 2,467, 3,300
     - 401.8, 60.7%
     - +1.4, +70.7
     - +36.7, -4.4
     - +1,500.1, +18.7
     - 9.9 min, 1.7 GB
     - ``pnr-tgt_wgen``
   * - ``tgt_wr_table``
     - 11,248, 15,862
     - 2,100.2, 62.0%
     - -8.7, +92.9
     - +16.5, -7.9
     - +1,165.2, +20.0
     - 50.6 min, 4.7 GB
     - ``pnr-tgt_wr_table``
   * - ``node_inject``
     - 1,935, 2,842
     - 342.7, 49.9%
     - +124.5, +289.1
     - +51.0, +16.6
     - +1,463.9, +27.8
     - 11.7 min, 2.6 GB
     - ``pnr-node_inject``
   * - ``dwc``
     - 7,687, 11,314
     - 1,285.3, 63.9%
     - -34.9, +6.9
     - -50.0, -50.0
     - +1,115.5, +28.1
     - 32.7 min, 6.4 GB
     - ``pnr-dwc``
   * - ``port_fence``
     - 1,951, 6,220
     - 543.9, 35.4%
     - +44.9, +171.5
     - +80.0, +14.2
     - +2,353.6, +28.9
     - 28.0 min, 3.9 GB
     - ``pnr-port_fence``
   * - ``tgt_issue``
     - 1,073, 1,444
     - 184.9, 59.8%
     - +7.4, +22.0
     - -24.0, -37.4
     - +1,522.1, +23.0
     - 4.4 min, 2.3 GB
     - ``pnr-tgt_issue``
   * - ``tgt_intake``
     - 15,188, 20,640
     - 2,610.5, 62.0%
     - +5.6, +131.4
     - +26.7, +15.2
     - +1,449.8, +24.5
     - 26.5 min, 5.4 GB
     - ``pnr-tgt_intake``
   * - ``tgt_inject``
     - 9,244, 11,536
     - 1,394.7, 40.9%
     - -7.9, +93.9
     - +26.3, -1.8
     - +1,209.2, +21.9
     - 50.3 min, 5.0 GB
     - ``pnr-tgt_inject``
   * - ``tgt_rdata``
     - 16,990, 22,041 and 4 macros
     - 4,170.5, 57.9%
     - -53.5, -9.9
     - +33.8, -5.0
     - +1,348.5, +31.4
     - 80.5 min, 6.9 GB
     - ``pnr-tgt_rdata``
   * - ``tgt_rd_table``
     - 22,829, 32,368
     - 4,283.4, 62.2%
     - -46.6, +89.6
     - +22.8, -4.9
     - +911.1, +20.2
     - 79.7 min, 9.6 GB
     - ``pnr-tgt_rd_table``
   * - ``node_eject``
     - 19,168, 26,681
     - 3,549.4, 61.6%
     - -0.5, +66.0
     - +27.6, -24.2
     - +1,389.5, +20.4
     - 29.9 min, 7.3 GB
     - ``pnr-node_eject``
   * - ``ini_stat``
     - 1,006, 1,349
     - 173.7, 24.6%
     - +6.2, +150.5
     - +69.3, +15.1
     - +1,480.8, +23.8
     - 3.1 min, 1.9 GB
     - ``pnr-ini_stat``
   * - ``rob_ram``
     - 586, 2,869 and 8 macros
     - 2,462.1, 26.9%
     - -48.7, +24.4
     - +59.0, +20.9
     - none, none
     - 20.0 min, 4.0 GB
     - ``pnr-rob_ram``
   * - ``ini_wbuf``
     - 22,315, 30,046 and 6 macros
     - 4,296.9, 59.3%
     - +3.5, +46.9
     - +10.1, -21.2
     - +1,076.5, +31.2
     - 43.5 min, 7.8 GB
     - ``pnr-ini_wbuf``
   * - ``ini_rsp``
     - 1,098, 1,188
     - 103.1, 55.5%
     - -321.4, -249.7
     - +21.8, +17.1
     - +1,530.1, +20.9
     - 6.9 min, 2.2 GB
     - ``pnr-ini_rsp``
   * - ``ini_rd_table``
     - 18,310, 23,972
     - 3,074.9, 59.8%
     - -62.0, +54.8
     - +28.3, -15.9
     - +1,077.5, +24.2
     - 40.4 min, 6.8 GB
     - ``pnr-ini_rd_table``
   * - ``ini_wr_table``
     - 13,241, 16,285
     - 2,101.9, 57.3%
     - -7.1, +81.0
     - +44.5, -11.1
     - +1,072.5, +29.8
     - 23.6 min, 5.0 GB
     - ``pnr-ini_wr_table``
   * - ``ini_slots`` (48 slots)
     - 33,499, 42,914
     - 5,324.6, 60.5%
     - -89.5, +29.7
     - +21.9, -28.1
     - +1,215.6, +12.3
     - 68.1 min, 10.6 GB
     - ``pnr-ini_slots``
   * - ``cdc``
     - 24,752, 35,753
     - 4,769.4, 62.6%
     - +11.8, +186.3
     - +29.2, +15.6
     - +1,727.9, +23.7
     - 59.3 min, 8.8 GB
     - ``pnr-cdc``

``node_inject``, ``port_fence``, ``tgt_intake``, ``ini_stat`` and ``cdc`` meet
every check at both corners. The crossing paths of ``cdc`` meet their bounds by
at least 170.0 ps (storage reads into the network clock at the WC corner), the
pointer paths by 2,072.6 ps and the phase paths by 1,968.0 ps, and the skew of
every Gray-coded pointer bus is at most 36.6 ps against its bound of 2,222 ps.
Its tile clock meets setup by 571.9 ps and hold by 15.7 ps. The other blocks
miss by up to 321.4 ps of setup and 50.0 ps of hold:

* ``router_credit`` misses setup at the WC corner on a token flop
  (``credit_alloc_token_q``) and at the BC corner from ``alloc_input_grant_q``
  to ``rtr_link_credit``, and hold from ``link_rtr_credit`` through one gate to
  ``credit_alloc_avail_setup``. Its budgets come from the router netlist, which
  misses timing.
* ``ini_rd_chunk`` misses setup from ``req[7]`` to ``req_ready``, a path
  through the unit between two measured budgets, and hold at the BC corner on
  a flop that drives ``chunk``.
* ``ini_rpath`` misses setup from ``state_filled`` to ``ram_read``, also a
  path through the unit. ``ini_inject`` misses setup by 5.8 ps on a flop that
  drives ``out_flit``, and hold at both corners from ``wr_valid`` to
  ``wr_data_read``, a path through the unit.
* ``tgt_issue`` meets setup and misses hold at both corners from
  ``tile_live`` through one gate to ``ni_tile_aw_valid`` (WC) and
  ``ni_tile_ar_valid`` (BC). ``tgt_wgen`` misses hold in the same way on
  ``ni_tile_w_valid``, and ``tgt_rdata`` by 5.0 ps from ``tile_live`` to the
  flop of its R ready.
* ``tgt_rdata`` misses setup from ``rd_buf`` to ``rd_codes`` and from
  ``buf_read_request`` to ``buf_read_grant``, and ``tgt_rd_table`` from
  ``rsp_valid`` to ``rsp_info``, all paths through the unit.
  ``tgt_inject`` misses setup by 7.9 ps and hold by 1.8 ps, and
  ``tgt_rd_table`` hold by 4.9 ps, on flops that drive their outputs.
* ``ini_qos`` misses hold at the BC corner on the urgency flops that drive
  ``reg_ni_urgency``, and ``tgt_wr_table`` misses setup and hold by under 9 ps
  on flops that drive its outputs.
* ``dwc`` misses setup on a flop that drives ``dwc_tile_tgt_req``, and hold by
  exactly the hold uncertainty on the initiator channels, which pass the unit
  from ``tile_dwc_ini_req`` to ``dwc_ni_ini_req`` as wires with no cell to
  delay.
* ``ini_rsp`` misses setup at both corners from ``rsp_valid`` to
  ``rsp_ready``, a path through the unit for which its budgets leave 22 ps
  (an input delay of 260 ps, an output delay of 1,840 ps and the uncertainty
  of 100 ps).
* ``ini_rd_table`` misses setup from ``first_filled_valid`` to the
  ``pick_valid`` flop and hold at the BC corner on the flop that drives
  ``pick_valid``. ``ini_wbuf`` misses hold at the BC corner from ``halt`` to
  ``w_ready``, a path through the unit.
* ``rob_ram`` misses setup at the WC corner from the read data of a macro to
  ``read_data``.
* ``node_eject`` misses setup by 0.5 ps on a flop that drives
  ``node_targ_req_flit`` and hold at the BC corner on the flop that drives
  ``node_rtr_credit``. ``ini_wr_table`` misses setup and hold by under 12 ps
  on flops that drive ``err_event`` and ``req``.
* ``ini_slots`` misses setup at the WC corner from ``local_slot`` to
  ``first_filled_entry``, a path through the unit, and hold at the BC corner
  on the flop that drives ``drain_busy``.

Recovery and removal are met in every block that has them. ``regs`` and the
router units other than ``router_credit`` have
not been laid out with these settings.
The layout of ``regs`` was stopped for memory in its detailed route after 45
minutes at 11 GB, beside other layouts, and its global route started again
with the hold margin of 20 ps stopped for congestion (``GRT-0232``).

``make gate-node_inject``, ``make gate-port_fence``, ``make gate-ini_qos``,
``make gate-router_credit``, ``make gate-tgt_wgen``,
``make gate-tgt_wr_table``, ``make gate-ini_rd_chunk``,
``make gate-ini_inject``, ``make gate-tgt_issue``, ``make gate-tgt_intake``,
``make gate-tgt_inject``, ``make gate-tgt_rdata``, ``make gate-tgt_rd_table``,
``make gate-node_eject``, ``make gate-ini_stat``, ``make gate-ini_wbuf``,
``make gate-ini_rsp``, ``make gate-ini_rd_table``, ``make gate-ini_wr_table``
and ``make gate-ini_slots`` pass on these netlists. ``rob_ram`` has no reset
state and is left out of ``make gate``. The payloads of the two reorder buffer
tables (``req``, ``err_event``, ``pick_id``, ``pick_class``, ``pick_time``,
``b``, ``b_class`` and ``b_time``) and the response code that the slot unit
reads for a local answer (``state_local_resp``) are taken as data, whose valids
are checked in their place. The benches of the blocks laid out before that list
grew were not run again with it, and ``err_event`` of ``ini_inject`` was
checked as a control output in its pass. ``make gate-ini_rpath`` fails, because
two of its outputs (``ram_addr`` and ``codes_slot``) are one net without port
buffers, and the netlist that the flow writes drives the net from the port that
has no driver, so the simulated net stays unknown, with unknown ``r``,
``r_class``, ``r_time`` and ``ram_addr``, which was not traced further. The
earlier netlist of ``tgt_issue`` failed in the same way (``assign wr_alloc_bulk
= job[21]``), and its layout with the answer mark writes no such assignment.
``make gate-cdc`` fails because ``mgr_rsp`` and ``sub_req`` are packed AXI
buses that hold the payloads with the valids, which the bench checks whole, and
because ``mgr_empty`` is unknown in reset and for the first five checked cycles
after it. It becomes known once the reset handshake of the FIFOs has cleared
their pointers, which the reset does not clear. ``make gate-dwc`` fails because
``dwc_tile_tgt_req`` is one bus that holds the write data with the valids,
which the bench checks as a control output.

Earlier runs
~~~~~~~~~~~~

The first layouts with the uncertainty, the crossing bounds and the reset
timing ran on the RTL of commit 2811e01, with budgets in proportion to the
arrival alone, a port buffer on every unit port, a minimum input delay of
20 ps on every unit port and a hold repair to zero. ``node_inject`` met every
check (+83.1 ps setup at WC, +16.7 ps hold at BC). ``router_credit`` missed
setup by 131.3 ps, ``ini_qos`` by 72.0 ps, ``tgt_issue`` by 44.8 ps and
``tgt_wgen`` by 39.2 ps at WC, mostly on flops that drive an output port, and
``tgt_issue`` missed hold by 50.0 ps on a wire from one port to another. Each
routed with no DRC violation.

The runs below were taken before the clock uncertainty, the crossing bounds
and the reset input delay were in the constraints, and before the node
fragments were measured again. Their slack is against an ideal clock without
uncertainty, so a figure below 100 ps does not meet the current constraints,
and a block that also appears above is superseded by its row there.

Run time is the sum of the flow steps on
3 cores (``PNR_CORES=3``) of a machine shared with other jobs at a load average
of 10 to 21 on 8 cores, so it is longer than on an idle machine. The first three
rows were laid out with the measured budgets and the 50 ps allowance, with the
budgets of ``ini_rd_chunk`` still merged port by port. The other three are from
earlier runs, two with the measured budgets before the allowance and
``router_credit`` with half the cycle on each side of a unit port. The
allowance gives every unit port more time, so it cannot make those runs worse.
Taking the budgets from one instance (Budgets of the unit ports) left the
fragments of ``tgt_issue``, ``tgt_wr_table``, ``tgt_wgen`` and
``router_credit`` unchanged. It changed those of ``ini_rd_chunk`` and
``node_inject``, and the rows of both are from their layouts with the
committed budgets. In ``node_inject`` the outputs ``node_targ_rsp_ready`` now
take 1,280 and 1,300 ps of output delay from the HBM node instead of 1,470 ps.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells, synthesized and routed
     - Area (um2), utilization
     - Setup WC, BC
     - Hold WC, BC
     - DRC, unrouted nets
     - Run time, peak memory
     - Budgets
     - Measured by
   * - ``tgt_issue``
     - 1,097, 1,712
     - 195.3, 66.9%
     - +60.1, +110.1
     - 0.0, 0.0
     - 0, 0
     - 7.5 min, 1.5 GB
     - measured, allowance
     - ``pnr-tgt_issue``
   * - ``tgt_wr_table``
     - 11,248, 13,448
     - 1,921.3, 56.8%
     - +12.7, +114.6
     - +4.9, +10.5
     - 0, 0
     - 125.0 min, 4.7 GB
     - measured, allowance
     - ``pnr-tgt_wr_table``
   * - ``node_inject``
     - 1,935, 3,066
     - 359.2, 65.9%
     - +112.5, +285.2
     - +21.9, +18.5
     - 0, 0
     - 12.3 min, 2.6 GB
     - measured, allowance, one instance
     - ``pnr-node_inject``
   * - ``tgt_wgen``
     - 2,515, 3,318
     - 404.1, 59.9%
     - +7.7, +85.4
     - +9.7, +13.1
     - 0, 0
     - 10.1 min, 1.7 GB
     - measured
     - ``pnr-tgt_wgen``
   * - ``ini_rd_chunk``
     - 11,659 and 4 macros, 11,934
     - 2,041.2, 51.9%
     - -6.1, +101.1
     - +41.6, +11.7
     - 0, 0
     - 78.5 min, 4.3 GB
     - measured, allowance, one instance
     - ``pnr-ini_rd_chunk``
   * - ``router_credit``
     - 882, 1,409
     - 165.1, 26.5%
     - +92.8, +111.1
     - 0.0, 0.0
     - 0, 0
     - 5.2 min, 1.5 GB
     - half cycle
     - ``pnr-router_credit``

``tgt_issue`` missed by 32.7 ps before the allowance, on the 65 ps path from
``cmd_req`` to ``ans_info`` that passes an input and an output buffer. It now
meets with +60.1 ps, and its worst path runs from ``tile_live`` to
``ni_tile_aw_valid``. ``tgt_wr_table`` missed by 19.5 ps on a flop that drives
an output port (``info[774]``), whose clock came late through the tree and
whose output buffer added its own delay. It now meets with +12.7 ps, and its
worst path is again a flop that drives an output port (``bulk[6]``), which the
budget gives 2,010 ps of output delay. The hold slack of zero in ``tgt_issue``
and ``router_credit`` is a wire through the unit (``buf_alloc_index`` to
``rd_alloc_info``, ``alloc_input_grant_q`` to ``rtr_link_credit``) whose
minimum input and output delays cancel.

``ini_rd_chunk`` routes whole within 4.2 GB and misses setup by 83.2 ps at WC
and 4.0 ps at BC on the path from ``req[7]`` to ``req_ready``, which its
budgets leave -28 ps before the allowance (Budgets of the unit ports). The path
takes 156 ps after clock tree synthesis, 58 ps of it in the two port buffers.
Its run before the allowance stood at -183 ps with 183 failing endpoints after
global route and was stopped for memory in detailed route. With its budgets
from the peripheral node, which give the path 82 ps before the allowance, its
next layout met setup after clock tree synthesis (+1.6 ps after repair). After
global route the path from ``req[7]`` was no longer the worst. The worst path
at the WC corner ran from the read pointer of a class queue
(``g_class[1].queue_i.read_ptr_q``) to ``chunk[108]`` at -8.6 ps on estimated
wires. That flop is a reset flop with a clock-to-output delay of 103 ps, and it
drives 40 loads through two buffers within the 332 ps that the output delay of
``chunk`` leaves. Routed, the block misses by 6.1 ps at WC on the same path to
``chunk[109]``, with no DRC violation and no unrouted net (the table above).
The fix is a copy of the read pointer for the ``chunk`` outputs in the unit's
RTL, which has not been made. The first run missed by 83.2 ps on the path from
``req[7]``.

``make gate-tgt_issue``, ``make gate-tgt_wr_table`` and
``make gate-ini_rd_chunk`` pass, and the check passed on ``router_credit``
after its earlier layout. The macros of ``ini_rd_chunk`` run on the simulation
models of ``dv/ram``. In ``tgt_wr_table`` 8 of the 10 control outputs are
unknown before the reset and all are known in the last reset cycle and the ten
cycles after it. Its ``info`` table stays unknown, because the entries have no
reset. In ``tgt_issue`` the control outputs are already known before the reset
with every input idle, and the AXI request payloads ``ni_tile_ar`` and
``ni_tile_aw`` stay unknown.

The following blocks have no final figures.

.. list-table::
   :header-rows: 1

   * - Block
     - State
   * - ``tgt_inject``
     - Queued with its pins on four layers at 35 percent. It failed pin
       placement at 50 percent (``PPL-0024``), and at 12 percent it was
       stopped in the buffering after placement.
   * - ``regs``
     - Queued again. Its layout at 50 percent (28,774 cells) met setup and hold
       after global route and was ended in the first pass of detailed route
       (30 percent done, 1,906 violations), after 63 minutes in that step, when
       the machine ran out of memory and the kernel stopped the router at
       7.5 GB. The 12 GB limit of the layout was not reached.
   * - ``tgt_rdata``
     - Not run again. Its detailed route at its full size was stopped for
       memory with the half-cycle budgets, after global route had left it at
       -487 ps (``rd_buf`` to ``rd_codes``).
   * - ``rob_ram``
     - Not run again. Its third layout repaired hold with 953 buffers and met
       setup after global route (582 ps), and its detailed route had not
       finished (second iteration, 618 violations) when the earlier results
       were taken.
   * - ``router_input``, ``router_alloc``, ``router_setup``, ``router_bypass``,
       ``router_xbar``
     - Not run with the measured budgets. The router misses timing as
       synthesized, so its budgets leave most router units less than their
       delay in the router netlist. ``router_setup`` stopped in pin placement
       at 30 percent and was stopped in global placement at 15 percent.
   * - ``ini_rd_table``, ``ini_slots``, ``ini_wr_table``, ``ini_wbuf``,
       ``ini_inject``, ``ini_qos``, ``ini_rsp``, ``ini_rpath``, ``ini_stat``,
       ``tgt_intake``, ``tgt_rd_table``, ``node_eject``, ``cdc``, ``dwc``
     - Not run, and queued.

The earlier runs of ``rob_ram`` explain two settings. The first, at 40
percent, stopped in the detailed placement of clock tree synthesis
(``DPL-0036``) because a clock buffer found no legal site between the macros,
so the block starts at 25 percent. The second stopped in the hold repair after
clock tree synthesis. The macros hold their write data and address for 50 ps,
and the write data arrive from the block inputs with a minimum delay of 20 ps,
so 273 macro pins failed hold by up to 98 ps and needed more buffers than the
stock limit of 20 percent of the cells (``RSZ-0060``). ``syn/pnr/repair.tcl``
raises the limit to 100 percent for the timing repair after clock tree
synthesis and after global route.

What was not run
~~~~~~~~~~~~~~~~

* ``make pnr`` over the whole list. The blocks were laid out one at a time
  with ``make pnr-<block>``, so the mesh has no layout figures yet.
* A layout at the 40,000-cell size. No run has shown the memory and run time
  of the largest blocks.
* KLayout DRC and LVS of the final GDS. The DRC count is that of the
  detailed router.
* A layout with the current constraints of ``regs``, the router units other
  than ``router_credit`` and the port fence of the minimum build.
* ``make gate`` on those blocks, which have no routed netlist.
* A top-level test on the netlist of the whole top. ``make gate-top`` puts
  only the routers at gate level (Top-level test on a netlist below).
* Timing between blocks. The budgets of the ports between units add up to the
  cycle less the allowance on each side, but no run times two laid-out units
  together.
* A layout of ``router_xbar`` with the link drivers. They are now marked
  dont-touch, and the block has not been laid out since.


Top-level test on a netlist
---------------------------

``make gate-top`` runs one harness case of the 2x2 minimum build with all four
routers replaced by their synthesized netlist. The router is synthesized flat
with the platform settings of ``syn/asap7.mk`` and the router SDC
(``syn/gate/config.mk``), so the netlist is one module ``wp_router`` that takes
the place of the RTL router. The nodes, the register block and the top stay
RTL, with their bound checkers, and the router checker is left out because it
names signals that synthesis removes. Verilator builds the netlist over the
combinational ASAP7 cell models of the flow (``asap7sc7p5t_*_RVT``) and
verilates it once as a hierarchical block (``dv/gate/gate_top.vlt``), which the
four routers share. The case is ``random_traffic`` with its own scoreboard and
reference model, at most 8,000 cycles of traffic (``GATE_TOP_CASE`` and
``GATE_TOP_CYCLES`` select another case or length). Every step runs under an
address space limit of 8 GB. The netlist case runs with random initial flop
values (``+verilator+rand+reset+2``), because Verilator has no unknown value.
The reset check from unknown values is ``make gate`` in Icarus.

The sequential cells of the netlist come from ``dv/gate/asap7_seq_cells.sv``
instead of the PDK file, which the build leaves out. The PDK models clock their
user-defined primitives through the delayed clock and data of ``$setuphold``.
Verilator 5.052 does not delay these signals, so in a chain of PDK flops on one
clock the second flop takes the new value of the first at the same edge, and
flop-to-flop paths lose a cycle. The replacement models clock directly on
``CLK`` with the function of the PDK cell.

.. list-table::
   :header-rows: 1

   * - Cell
     - Instances per router
     - Function
   * - ``DFFHQx4_ASAP7_75t_R``
     - 22,480
     - ``Q`` takes ``D`` at the rising edge of ``CLK``
   * - ``DFFASRHQNx1_ASAP7_75t_R``
     - 1,035
     - ``QN`` takes the inverse of ``D`` at the rising edge, goes low while
       ``SETN`` is low and high while ``RESETN`` alone is low
   * - ``ICGx1_ASAP7_75t_R``
     - 80
     - ``GCLK`` is ``CLK`` and a latch of ``ENA`` or ``SE``, open while ``CLK``
       is low

In every instance one of ``SETN`` and ``RESETN`` is tied high. The model does
not cover the release of ``SETN`` while ``RESETN`` is still low, where the PDK
cell resets, and it reports an error if both are low at a clock edge. A
netlist with any other sequential cell fails to build, because its module is
missing.

``make gate-cells`` checks the models in two testbenches. The first drives
four-flop chains of both flops, with set and reset stages and an asynchronous
reset pulse, and a flop behind a clock gate whose enable comes from a flop,
and checks every stage against the history of its inputs (4,783 checks). It
runs on the models in Verilator and on the PDK cells in Icarus, which honours
the delayed signals, and passes on both. Run by hand on the PDK cells in
Verilator, it fails 602 checks. The second runs the PDK cells and the models side by side in Icarus
for 5,000 cycles of random data, enables and set and reset pulses away from
the clock edges, and compares the outputs every 10 ps. Every sample matches
(1,109,889 samples, 1,004 set and reset pulses). In hand runs, a model with
the output not inverted, the reset value swapped, the latch open on the wrong
phase, ``SE`` left out or the wrong clock edge failed this comparison.

The 2x2 mesh is the smallest that the harness runs. The minimum build is used
because it has no clock crossings, bypass or regulators, so a node is smaller
and the router has a hop limit of one. The routers alone were taken because
the whole top could not be synthesized on this machine. Its synthesis with
the same settings (every module kept, as in ``make synth``) was stopped by the
kernel when the machine ran out of memory, after 12 min 38 s at a peak of
2.97 GB, while Yosys was still mapping the memories of the coarse pass. The
block counts of the 6x6 build suggest about a million cells for the 2x2
minimum top. A flat Verilator build of the four router netlists inside the
top was stopped the same way after 15 min 33 s at 6.5 GB, before it had
written any C++, so the router is verilated once.

.. list-table::
   :header-rows: 1

   * - Step
     - Figure
     - Wall-clock time, peak memory
   * - Router synthesis (``gate-top-synth``)
     - 80,228 cells (22,480 flops, 1,035 flops with set or reset, 80 clock
       gates, 1,044 link buffers), 14,824 um2
     - 4 min 40 s, 0.52 GB
   * - Router netlist verilated (``gate-top-build``)
     - 39.6 MB of C++ in 47 files
     - 2 min 12 s, 1.63 GB
   * - RTL of the top verilated (``gate-top-build``)
     - 22.5 MB of C++ in 34 files
     - 20 s, 0.63 GB
   * - Whole build with C++ compile and link (``gate-top-build``)
     - two fast-path groups (``-O1``) and two slow-path groups (``-O0``) per
       model, 7.8 MB executable
     - 4 min 27 s, 1.67 GB
   * - ``random_traffic``, seed 1 (``gate-top``)
     - passes, 1,156 transactions in 8,038 cycles of traffic, no scoreboard
       mismatch
     - 2.5 s, 17 MB

The case passes with no failed assertion and no scoreboard mismatch. The traffic
delivered 0.276 flits per node per cycle over 8,430 cycles, with node 1 (the
HBM node, which has no initiator) at none. Seeds 2 and 3, run with the
executable of the same build and the seed arguments of ``make gate-top``, also
pass (1,093 and 1,064 transactions). The netlist is unchanged from the
run on the PDK sequential models, which failed at network cycle 50, so that
failure came from the models.

The figures are from the router with its link drivers (``wp_link_buf``),
which in the minimum build sit only on the four mesh outputs (4 x 261
buffers). The times and memory of the table are from the first run, on the
router without them (79,403 cells, 14,578 um2), which passed the same three
seeds with the same transaction counts. A later run with the router synthesized
again from the same RTL gave the same cell count and again passed seed 1 with
1,156 transactions.

The C++ of the netlist is a fifth of its size over the PDK sequential models
(206 MB in 200 files), and the whole build took 4 min 27 s against 45 min 21 s.
The times were taken on a machine shared with other jobs at a load average of
11 to 15 on 8 cores.

