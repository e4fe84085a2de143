Synthesis and timing
====================

The 6x6 mesh holds about 17.5 million cells, which is past what one flat
synthesis run can handle on the ASAP7 flow, so ``make synth`` synthesizes every
distinct block once and assembles the mesh from the block results. The routers
take their coordinates as inputs, so one router netlist serves all 36
positions. Each node kind is synthesized once with its network interfaces,
clock crossings and, at peripheral nodes, the width converter. The register
block is synthesized once. ``wp_mesh`` and ``wp_noc`` contain only wiring, tie
offs and one reset synchronizer, and are not synthesized on their own.

Every block runs through the stock OpenROAD flow scripts (Yosys with the slang
frontend, ABC speed script, slow corner libraries) and is then timed by
OpenSTA at the slow corner on the synthesized netlist with its own SDC. The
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
     - Synthesizes and times every block, two at a time, prints the mesh totals
       (``build/syn/synth_summary.txt``) and runs ``synth-bypass``
   * - ``make synth-router``
     - Router block only (also ``synth-node_compute``, ``synth-node_hbm``,
       ``synth-node_host``, ``synth-node_periph``, ``synth-regs``)
   * - ``make synth-bypass``
     - Four-link traversal and setup paths of a row of routers, from the
       router and node results already in ``build/syn``

The timing report of each block is ``build/syn/logs/<block>_timing.log``. It
lists the worst setup path of every clock, the worst path between flops, the
worst endpoints and the worst hold path.

Flow settings
-------------

The blocks are synthesized hierarchically with every module kept
(``SYNTH_HIERARCHICAL``), so the cell report gives a count per unit and ABC
maps one unit at a time. Timing is taken on the netlist as synthesized, with
ideal clocks, no wires and no gate sizing, so it is somewhat pessimistic
against the floorplan stage, which resizes cells.

The reorder buffer data array (256 x 256 bits) is the only RAM. In synthesis
``syn/asap7/wp_ram_1r1w.sv`` takes the place of the behavioural model and
builds it from eight ``fakeregfile_128x64`` macros (two banks of 128 words,
four 64-bit slices). The flow refuses inferred arrays above
``SYNTH_MEMORY_MAX_BITS``, which is raised to 32,768 bits because the write
buffer, the read table and the response assembly buffers are flop arrays by
design. The largest of these is the response assembly buffer of an HBM node
(32 x 1,024 bits).

Constraints
-----------

The network clock is 2,222 ps and every tile clock 3,333 ps. The two are
asynchronous and meet only in the clock crossing FIFOs, so the node SDC
declares them as asynchronous clock groups. The resets are asynchronous and
are not timed before the reset tree exists, and recovery and removal checks
are switched off for the same reason.

A signal that crosses a block boundary gets a maximum output delay at its
source and a maximum input delay at its sink that add up to one cycle plus a
wire allowance. The wire allowance is 5 percent of the network cycle
(111 ps) for a link to a neighbour and 10 percent (222 ps) for a register
block signal that crosses the die. Setup requests and hints may travel the hop
limit of links and get four link allowances. Every port also has a minimum
delay of 20 ps, so a source must hold its output for 20 ps after the edge and a
sink can rely on that.

.. list-table::
   :header-rows: 1

   * - Signals
     - Source must drive by
     - Sink sees it at
   * - Flits (``rtr_link_flit``, ``node_rtr_flit``)
     - 30% (667 ps)
     - 35% (778 ps)
   * - Credits and landing tokens
     - 15% (333 ps)
     - 20% (444 ps)
   * - Setup requests (``rtr_link_ssr``)
     - 55% (1,222 ps)
     - 75% (1,667 ps)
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

A flit that bypasses a router enters on one link and leaves on another in the
same cycle. The router SDC gives this path a feedthrough budget of 10 percent
of the cycle (222 ps) with ``set_max_delay`` between the flit ports, in place
of the two link budgets, which leave no time for it. The node number and the
router coordinates are tied off at the top level and are constrained as
arriving at the clock edge.

Results
-------

The figures below come from ``make synth`` on the default build. The router
is the multi-hop bypass version at a hop limit of four with its coordinates as
inputs. Worst slack is the worst setup slack of any path of the clock,
including the I/O budgets, and the column beside it is the worst path that
starts and ends at flops inside the block. Cells include the eight
``fakeregfile_128x64`` macros of every initiator node, and area includes their
2,202 um2.

.. list-table::
   :header-rows: 1

   * - Block
     - Instances
     - Cells
     - Area (um2)
     - ``clk_noc`` worst slack (ps)
     - ``clk_noc`` flop to flop (ps)
     - ``tile_clk`` worst slack (ps)
   * - Router
     - 36
     - 115,061
     - 16,765
     - -1,222
     - -614
     -
   * - Compute node
     - 24
     - 348,907
     - 49,746
     - +244
     - +649
     - +1,556
   * - HBM node
     - 8
     - 438,145
     - 55,042
     - +244
     - +776
     - +1,565
   * - PCIe host node
     - 1
     - 363,482
     - 51,552
     - -97
     - +234
     - +1,565
   * - Peripheral node
     - 3
     - 335,901
     - 47,582
     - -97
     - +234
     - +1,594
   * - Register block
     - 1
     - 88,236
     - 12,916
     - +108
     - +1,015
     -

Assembled, the 6x6 mesh has 17,480,545 cells and 2,444,977 um2 of cell area
(``build/syn/synth_summary.txt``). The 36 routers take 4,142,196 cells and the
24 compute nodes 8,373,768.

The compute node figures come from a flat run and the others from
hierarchical runs. The host node is nearly the same
logic as the compute node and shows what the kept unit boundaries cost: 4
percent more cells and about 400 ps less slack between flops.

Most of a node is flop storage with its hold multiplexers. In the host node
the response assembly buffers of the target interface take 68,804 cells, the
reorder buffer slot logic 43,455, the pending-chunk FIFO of the read path
30,236, the four 256-bit clock crossing FIFOs about 49,000 and the four eject
FIFOs 21,712. At an HBM node the response assembly buffers are four times as
large (32 x 1,024 bits), which makes it the largest node.

The following paths fail and must be fixed in the RTL. The constraints stay as
they are.

.. list-table::
   :header-rows: 1

   * - Block
     - Path
     - Slack (ps)
   * - Router
     - ``link_rtr_token`` input through local allocation to ``rtr_link_ssr``
       (setup request out)
     - -1,222
   * - Router
     - ``read_ptr_q`` of a VC, head route, input and output arbitration,
       credit spend, ``credit_count_q``
     - -614
   * - PCIe host node, peripheral node
     - ``rtr_node_credit`` input, inject arbiter, initiator inject and firewall,
       write table ``chunks_left_q``
     - -97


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
     - Value
   * - Node pitch (router 16,765 um2, HBM node 55,042 um2)
     - 379 um
   * - Link wire delay, load per link bit
     - 184 ps, 74.4 fF (7.6 fF of it receiver pins)
   * - Launch (grant register, VC multiplexer, crossbar, bypass multiplexer)
     - 665 ps
   * - Feedthrough (bypass multiplexer)
     - 336 ps
   * - Capture (lookahead route, slot write)
     - 658 ps
   * - Four-link traversal (launch, four wires, three feedthroughs, capture)
     - 3,068 ps, slack -846 ps
   * - Setup launch (local allocation to setup request output)
     - 2,657 ps
   * - Setup path over three links (launch, wire, distance arbitration)
     - 3,904 ps (174 ps of wire per pitch, 726 ps of arbitration), slack -1,682 ps
   * - Setup path over four links
     - 4,034 ps, slack -1,812 ps

Both paths fail. The traversal loses most of its time in the small gates that
drive the links (the bypass multiplexer alone takes 336 ps into 74 fF) and in
the route computation in front of the slot write. The setup path fails before
it leaves the router, because local allocation takes 2,657 ps to the setup
request output.


What was not run
----------------

* Floorplan, placement, gate sizing and wires inside a block. Every block
  figure is taken on the synthesized netlist, and only the bypass paths
  include link wires.
* Hold timing. Each report lists the worst hold path, but hold is not
  meaningful before the clock tree exists.
* Recovery and removal of the resets, and the paths between the network clock
  and a tile clock, which the clock crossing handles by design.
* The top level itself. ``wp_noc`` and ``wp_mesh`` add only wiring, tie offs
  and one reset synchronizer, and the wires between blocks are covered by the
  budget allowances only.
* The node figures are for the network interfaces without the QoS regulators.
* The minimum build.
* Removal of the input units that face the mesh edge. One router netlist
  serves every position, so the 24 edge-facing input units of the 6x6 mesh are
  counted although their inputs are tied off.

