# Woodpecker-NoC

Woodpecker-NoC is a 36-node, 6x6 mesh network on chip in SystemVerilog. It
connects AXI4 initiators and subordinates at every node over 256-bit links with
four virtual channels per input in two isolated traffic classes. Initiator
network interfaces keep 64 reads and 32 writes outstanding behind a 64-entry
reorder buffer and check every packet against a partition firewall. Every tile
port runs on its own clock through asynchronous FIFOs, and an APB register
block holds the firewall, the per-node settings, error logs and counters.

```
  tile clocks                         clk_noc                          tile clocks
 +-----------+   +---------+   +--------------------+   +---------+   +-----------+
 | AXI4      |   | wp_axi_ |   | wp_ni_init         |   |         |   |           |
 | initiator |-->| cdc     |-->|  decode, firewall, |   |         |   |           |
 | (compute, |   | (async  |   |  chunking, reorder |   |         |   |           |
 | host)     |<--| FIFOs)  |<--|  buffer, regulators|<->| wp_node |<->| wp_router |
 +-----------+   +---------+   +--------------------+   | inject/ |   | 5 ports,  |
 +-----------+   +---------+   +--------------------+   | eject   |   | 4 VCs     |
 | AXI4      |<--| wp_axi_ |<--| wp_ni_targ         |<->|         |   +-----------+
 | memory or |   | cdc     |   |  tracking table,   |   |         |        |
 | device    |-->|         |-->|  response assembly |   |         |   6x6 wp_mesh
 +-----------+   +---------+   +--------------------+   +---------+
                                  peripheral nodes add wp_axi_dwc (256 to 64 bits)
                                  routers pass flits across up to four links per cycle
 APB4 ------------------------------> wp_regs (firewall, tenants, logs, counters)
```

## Status

This tree is not a release. Every feature listed below is in the RTL and
tested at the top level, and no known issue is a data corruption, a hang or a
missing feature, but two release conditions do not hold. The router misses
the 450 MHz network clock as synthesized (`make synth-router`), and of the
`make pnr` blocks only `node_inject`, `port_fence`, `tgt_intake`, `ini_stat` and `cdc`
have passed layout with the current constraints. Both, and every other missed
target, are listed under known issues with their best figures. `make pnr`
lays the 3x3 mesh out unit by unit, with the slot unit of the reorder buffer
at 48 of its 64 slots.

## Usage

| Command | What it does |
|---|---|
| `make lint test elab coverage formal-ci` | the per-landing checks on the default build and `BUILD=min` |
| `make test SEED=11` | every directed and random test at one fixed seed |
| `make test BUILDS=min` | one build only |
| `make test-top-6x6-min` | the 6x6 harness cases of the minimum build (outside CI) |
| `./build/wp_harness --pattern bit-complement --rate 0.30 --cycles 20000 --seed 3` | synthetic traffic on the 6x6 default build |
| `./build/wp_harness --scenario aggressor --victim-class latency` | the isolation scenario |
| `make model` | the Murphi models of the bypass protocol and the reorder buffer (outside CI) |
| `make formal` | every SymbiYosys task and the concurrent forms of the router rules (outside CI) |
| `make formal-ci` | the concurrent forms and the proof tasks that fit the per-landing run |
| `make coverage` | runs `make test` and reports line, branch and cover point coverage of all its runs |
| `make mutants` | runs every row of `dv/mutants.tsv` (outside CI), and `make mutant-N` runs row N |
| `make synth` | block synthesis and timing of the 6x6 default build on ASAP7, and the bypass paths with link wires (outside CI) |
| `make synth-router` | router block synthesis and timing on ASAP7 (outside CI), `make synth-router_min` for the router of the minimum build |
| `make pnr` | layout of every unit of the 3x3 mesh through the OpenROAD flow on ASAP7, one block at a time, with a report per block (outside CI) |
| `make pnr-router_credit` | layout of one block and its report (outside CI) |
| `make pnr-budgets` | the budgets of the ports between layout units, measured with OpenSTA on the netlists of `make synth-router` and `make synth-node_<kind>` and written to `syn/pnr/budget` (outside CI) |
| `make gate` | the routed netlist of every laid-out block in Icarus from unknown values, checking that every control output is known after reset, and `make gate-<block>` for one block (outside CI) |
| `make gate-cells` | the Verilator models of the netlist's flops and clock gate, in flop chains and against the PDK cells in Icarus (outside CI) |
| `make gate-top` | `random_traffic` on the 2x2 minimum build with its four routers replaced by their synthesized ASAP7 netlist, over the PDK combinational cells and those models (outside CI) |

`make test` builds `build/wp_harness` on its way and runs the targets and builds
in parallel as make jobs, each into its own log in `build/logs`. It also runs
the mutant rows of the units whose own tests pass (`test-mutants`). Every test
build but the 6x6 harness and mesh builds is instrumented for line, branch and
cover point coverage, and every simulation writes its own data file, so
`make coverage` needs no build or run of its own. The 6x6 builds are left out
because instrumenting them made the build about 30% slower and their figure
runs about twice as slow, and `COV_6X6=1` instruments them again. `COVERAGE=0`
leaves the instrumentation out of a quick local run. Each target run records
its processor time beside its log, and the summary adds them up.
The proofs of the formal subset start beside the tests on four or more cores
and after them on fewer, and the `formal-sva` wrappers are built and run as make
jobs among the tests. The minimum build (`BUILD=min`) has a hop limit of one, no regulators
and direct tile connections on the network clock.

`make pnr` lays the 3x3 mesh out unit by unit, because a router (about
100,000 cells) and a node (156,000 to 290,000) are past the 40,000 cells that
one layout run of the flow handles here. Every unit runs at its full size
except the slot unit of the reorder buffer (`ini_slots`), which is 44,619 cells
at its 64 slots and is laid out with 48 (33,220 cells). The 48 slots keep its
six-bit slot index and the depth of its read multiplexers (synthesis document,
Layout).

The tools are Verilator 5.040 or newer, slang, Yosys with `read_slang`, eqy
(for `make equiv-router`), SymbiYosys, and Rumur (Debian
package `rumur`) for `make model`. `.ci/run` checks for the tools of the
per-landing checks, installs ccache (which the builds use when it is present),
GNU time and patch, and runs `make lint test elab coverage formal-ci`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, transactions, ordering, errors, resets, registers, target figures |
| `doc/microarchitecture.rst` | units and the interfaces between them, packet format |
| `doc/router.rst`, `doc/ni_init.rst`, `doc/ni_targ.rst`, `doc/cdc.rst` | unit designs |
| `doc/models.rst`, `doc/formal.rst` | Murphi models and formal proofs |
| `doc/synthesis.rst` | block synthesis method, cells and timing |
| `doc/testplan.rst` | test cases and cover points |
| `doc/design_review.rst` | review findings and their fixes |
| `rtl/wp_regs.h` | register offsets and fields for software |

## Features

These work and are tested in `make test`:

- 6x6 mesh of five-port routers with a two-stage pipeline (setup, traversal)
  and, with the bypass, local allocation one cycle ahead of setup so that setup
  requests leave from flops. Lookahead XY routing, four VCs of four flits per
  input, separable allocation with aging, class priority, urgency, injection
  time and round robin, and credits that carry one flit per cycle on one VC.
- Single-cycle multi-hop bypass of up to four links (hop limit 4, 1 in the
  minimum build): setup requests sent ahead of the flit and ranked by one static
  order (aged, then nearer, local first), only the top request of a link
  granted, landing tokens and one reserved landing slot per mesh input and VC,
  held routes and planned stops for body flits cut short where their head
  passed, latency hints that keep non-aged bulk flits out of allocation on a
  latency flit's path, and a stop for passing heads at a router where an aged
  head waits for the same output VC. All routers of
  a mesh are one module with their coordinates as inputs.
- Initiator network interface: address decode, traffic class from AxQOS,
  chunking at 128-byte boundaries for every burst type and size, a 64-entry read
  table and 64 data slots with same-ID order across targets, a 32-entry write
  table with merged B responses, the partition firewall checked per chunk at
  injection, local DECERR and SLVERR answers at full length, drain status, error
  events and per-class counters, and the tile-reset flush.
- QoS regulators: a token bucket per initiator and class in limit or soft mode,
  urgency from the balance and from waits on the mesh carried in every head and
  used by router allocation and the target's issue order, and stall counters
  that include regulator holds.
- Target network interface: AXI bursts per chunk with the source node in the
  ID, a tracking table with a latency-class reserve, response assembly buffers
  reserved per read, latency-class requests first and then urgency among the
  oldest request of each ID, exclusive pass-through, SLVERR answers for a tile in
  reset, and the fence on no progress or on a waiting request whose count of
  cycles in which the subordinate holds the port back, less the cycles in
  which it moves, passes the stall limit. The fence acts at the subordinate
  port, behind the crossing and the width converter, where it finishes every
  burst already started and answers and drops every other fenced request.
- Clock crossing on all five channels of every port, with a reset handshake so
  that a reset of either domain alone never replays stale entries.
- 256-to-64-bit width converter at the peripheral nodes, with narrow, unaligned,
  WRAP and FIXED bursts in both directions.
- Node arrays above the flow's 4,096-bit memory limit (reorder buffer data, read
  requests and write buffer data of the initiator, response assembly buffers of
  the target) in one-read one-write RAM wrappers that map to the ASAP7
  register-file macros, with their read latency in the pipeline.
- APB4 register block with the firewall (enabled with no region at reset),
  tenants, class thresholds, regulator settings, aging thresholds, the stall
  limit, error logs with `irq_error`, and per-class counters, and the C header
  `rtl/wp_regs.h`.
- Bound checker modules on the router (with bypass agreement, landing-slot and
  token rules), node, interfaces, regulators, FIFOs and registers.

## Measured results

| Figure | Target | Default build | Minimum build | Measured by |
|---|---|---|---|---|
| Zero load, (0,0) to (5,5), router to router from the write into the source router | 8 cycles (default), 20 (min) | missed: 9 cycles against 8 | 20 cycles | `make test` (test-mesh), or `make test-mesh MESH_VARIANTS=mesh6x6 MESH_CASES_mesh6x6=zero_load_6x6` for the case alone |
| Uniform random saturation throughput | at least 0.35 flits per node per cycle | 0.352 | 0.381 (the target applies to the default build) | `make test` (test-top), and `make test-top-6x6-min` for the minimum build (last run before the restated target fence) |
| Isolation, victim 99th percentile above unloaded | at most 16 cycles | 8 cycles, 10 with regulators | 5 cycles | `make test` (test-top), and `make test-top-6x6-min` for the minimum build (last run before the restated target fence) |
| Hotspot, worst deviation from the configured share | at most 10% | missed. Over the eight HBM ports at seed 1, with RATE given by compute index modulo 3: RATE 22, 15 and 8 at DEPTH 256 (1.05 times the port) 4.7% to 9.7%, and 2.8% to 10.2% without escalation; RATE 7, 15 and 22 at DEPTH 1,024 (1.03 times) 8.8% to 16.5%; RATE 9, 18 and 27 (1.27 times) 26.7% to 35.7%. At port 0 (node 6), the port of `make test`, the four give 5.8%, 5.2%, 14.6% and 32.5% | no regulators | `make test` (test-top) for port 0, and `make test-top HARNESS_SIZES=6x6 SIM_ARGS="--hbm-port N"` for port N, cases `figure_hotspot`, `figure_hotspot_no_escalation`, `figure_hotspot_near_port` and `figure_hotspot_oversubscribed` |
| Slow target, other tenant's worst latency beside it, stall limit 300 | at most its unloaded worst plus 4 x 300 + 256 cycles (a limit of the figure; the bound that follows from the specification is the unloaded worst plus 176,484) | 683 cycles (102 alone, limit 1,558, derived bound 176,586) | 672 cycles (76 alone, limit 1,532, derived bound 176,450) | `make test` (test-top), and `make test-top-6x6-min` for the minimum build |
| One VC streaming through a row of routers | 1 flit per cycle | 1.000 | 1.000 | `make test` (test-mesh) |
| Router, ASAP7 slow corner, 2,222 ps, synthesized and sized without placement | no negative slack | -520 ps synthesized and -358 ps sized, 102,735 cells with clock-gated input buffers and link drivers | -389 ps synthesized and -202 ps sized, 94,659 cells, on the path from the grant register to the credit counters | `make synth-router`, `make size-router`, `make synth-router_min` |
| Four-link traversal with 348 um links, synthesized | no negative slack | +246 ps (-568 ps before the link drivers) | | `make synth-bypass` |
| Setup path across three links, synthesized | no negative slack | -474 ps (-563 ps across four) | | `make synth-bypass` |
| Nodes, synthesized and sized, worst path of each clock with the RAM macros | no negative slack | network clock +33 ps and tile clock +1,444 ps at compute, host and HBM nodes, +33 ps and +1,397 ps at peripheral nodes, with the setup uncertainty of 100 ps (RTL of commit 45ee2e9). Cells: compute and host 296,179 (387,654 before node storage moved into RAM macros), HBM 159,457 (438,207), peripheral 266,717 (359,460) | | `make synth-node_compute`, `make synth-node_hbm`, `make synth-node_host`, `make synth-node_periph` |
| Whole 6x6 mesh, sum of the blocks | | 13,275,980 cells (17.8 million before node storage moved into RAM macros), with the register block count of its earlier run | | `make synth-router`, `make synth-node_compute`, `make synth-node_hbm`, `make synth-node_host`, `make synth-node_periph`, `make synth-regs` |
| RTL line and branch coverage of every test of both builds except the 6x6 harness and mesh runs, with the exclusions of `cov/exclusions.tsv` | 90% | 99.7% lines (95.1% without exclusions), 99.6% branch arms (95.2% without), 38 of 38 cover points, on commit 033d03b | | `make coverage` |
| Per-landing `.ci/run` on 6 cores, clean clone | about 30 minutes | 27 minutes (1,639 s, 8,263 s of processor time) on commit 2aba078, beside a layout run on the other two cores | | `.ci/run` under `taskset -c 2-7` |
| Per-landing `.ci/run` on 8 cores, clean clone | | 31 minutes (1,865 s, 7,678 s of processor time) on commit 033d03b, beside two or three layouts and a node synthesis: 287 passed, 0 failed, the 5 listed known failures, coverage 95.1% of lines and 95.2% of branch arms without exclusions | | `.ci/run` |
| Per-landing `.ci/run` on 2 cores, clean clone | under 90 minutes | 65 minutes (3,899 s, 7,296 s of processor time) on commit c020713, beside three layouts, and 62 minutes (3,706 s, 7,222 s) on commit 2aba078 | | `.ci/run` under `taskset -c 6,7` |

Both two-core runs used a clean clone and an empty HOME, while the other six
cores of the shared 8-core machine ran builds, simulations and layouts. Every
step passed in both: lint and elaboration of both builds were clean, `make
test` passed 287 cases on commit c020713 (284 on 2aba078) with the listed
known failures, coverage reached 95.1% of lines and 95.2% of branch arms
without exclusions on c020713 with all 38 cover points, and both proofs of
`formal-ci` passed after the tests. Earlier runs on a more heavily loaded
machine took 104 and 112 minutes (12,021 s and 12,201 s of processor time,
commits 00d6572 and 88ebf97), and processor time varied by up to a factor of
two with the machine's load, so the figures below compare jobs of one run.

| Make job, two-core run of commit 2aba078 | Processor time | Wall time |
|---|---|---|
| test-top, default build | 2,249 s | 2,554 s |
| test-mesh, default build | 1,072 s | 1,748 s |
| test-mutants | 1,084 s | 788 s |
| test-mesh, minimum build | 370 s | 680 s |
| test-top, minimum build | 163 s | 241 s |
| The ten unit target runs, added | 415 s | |
| All test runs | 5,353 s | |
| Whole run | 7,222 s | 3,706 s |

Commit 2aba078 adds to 2811e01 the fence cases, the oversubscribed hotspot
case and the cuts below. Each cut was measured by running its job before and
after side by side on cores 0 to 5, at the load given.

| Cut | Measured by | Before | After | Load |
|---|---|---|---|---|
| `hol_row1x4_hop1` proved with bitwuzla instead of yices | its SymbiYosys task, run as `make formal-ci` runs it | 427 s | 348 s | 14 to 17 |
| `buffer_mesh2x2_hop1` proved with bitwuzla instead of yices | its induction step on the same model | 52 s | 31 s | 15 to 17 |
| `formal-sva` wrappers compiled with -O1 | `make formal-sva-row1x4_hop1` (random run 74.3 s before and 12.9 s after, build 18 s longer) | 168 s | 125 s | 15 to 17 |
| Line and branch counters left out of `dv/` and `cov/` | `make test-router`, with the same RTL line, branch and cover property counts | 81.8 s | 78.0 s | about 17 |

Measured and not kept: building the 2x2 harness without coverage would take
37% off the 2^20-cycle `target_stall_no_fence` case (438 s against 284 s), and
inlining or C++ -O2 would take 18% or 5% off it with coverage kept, but each
2x2 harness build then took 88 s or 137 s longer, and five 2x2 harness builds
run per landing. The 1x4 mesh row at -O1 ran its cases in 29 s instead of
147 s, but its build took 290 s instead of 67 s. The 6x6 builds at other C++
optimization levels and other orders of the make jobs were not measured. The
wall-clock limits of single cases allow for a loaded two-core machine (3,600 s
for a top-level case, 900 s for a unit or mesh case, 1,800 s for a mutant row),
and on fewer than four cores the proofs start after the tests. The stopped-target
case runs on the default build only, and the hop-limit-1 starvation cases run
once, on the minimum build's 1x4 row.

## Known issues

Each line is a failing test, a missed target or a feature not built yet.

- The router misses the 450 MHz network clock by 620 ps as synthesized and 458 ps after gate sizing without placement, against the setup uncertainty of 100 ps of every block constraint file (`make synth-router`, `make size-router`), and the router of the minimum build by 489 ps and 307 ps (`make synth-router_min`). The worst path runs from the grant register through the candidate check, the offered flit, both arbitration stages and the rotation keep logic. After sizing, the setup-request outputs miss by 339 ps on the path from an incoming token, the flit feedthrough by 101 ps and the flit launch by 96 ps (`make size-router`). The other figures of this item were measured without clock uncertainty: the setup path across three links misses by 474 ps as synthesized (`make synth-bypass`). The link drivers took the four-link traversal from -568 ps to +246 ps (`make synth-bypass`, unsized). A pipeline that allocates from registered offers with order bits per pair of input VCs and masked tiers, and qualifies setup requests from flops, is planned and reviewed (router document, Pipeline for the network clock, and design review, ninth review, six findings all fixed in the plan). It was built twice, and neither build is in the RTL. The first met zero load (8 and 20 cycles), one VC streaming (1.000) and isolation (10 cycles), gave a hotspot deviation of 5.7% at HBM port 0 and passed every router, mesh and 2x2 harness case, but gave a uniform saturation of 0.348 and timing worse than the router as built (-877 ps synthesized and -620 ps sized, 117,276 cells). The second forms the allocation requests for both values of the late bits, registers the output VC check with the candidate, ranks by urgency in the order bits and keeps no injection time in the buffer entries. It is the best timing reached: -196 ps synthesized and -161 ps sized (allocation -86 ps and -57 ps, the setup request output -161 ps), -131 ps synthesized for the minimum build's router, and -136 ps and -166 ps on the setup path across three and four links (`make synth-router`, `make synth-router_min`, `make synth-bypass`), at 122,931 cells. It passed every router case in both builds and 47 of 51 default-build mesh cases on an earlier commit of it (the other four passed when rerun alone after a time-out on the loaded machine), but its minimum-build mesh cases and 2x2 harness cases were not run on its last commit. On the 6x6 harness it gave a uniform saturation of 0.348 like the first build, a hotspot deviation of 5.7% at HBM port 0 and an isolation of 10 cycles (`make test-top HARNESS_SIZES=6x6`, seed 1; router document, Second build). After sizing, its allocation still reaches the input arbiter about 390 ps after the budget, because of the buffer trees of the late selects, and the setup request gates every field with the qualified bit. The Murphi bypass model checks the planned pipeline with the registered output VC check of the second build (`make model-bypass`) beside the router as built (`make model-bypass-qualify-at-setup`).
- Uniform random saturation meets its target with little margin, at 0.352 flits per node per cycle for seed 1 on commit 2aba078 (`make test`, test-top), 0.355 on the tree before the port fence and the block reset stages. It was 0.347 before node storage moved into RAM wrappers, which changed the timing of both interfaces. The router did not change, and how the interface timing raised the figure has not been analysed. The breakdown that `figure_uniform` prints places the remaining losses in the routers: node injection waits for a router credit in 37% of node cycles, while an interface holds back ejection in 0.4%. The east and west links carry 0.37 to 0.39 flits per cycle against 0.42 on north and south, and in 3 to 4% of their setup cycles they stay idle while an eligible flit for them waits at an input without a candidate (no candidate at all 1.7%, bulk flits kept out by a latency hint 0.8%, a candidate without credit or token 0.8%, a candidate behind an unqualified one 0.4%). Offering nothing behind a candidate without its resource gave 0.345 in a scratch build.
- The router is 102,735 cells against an estimate of about 60,000, 2,088 of them link buffers (`make synth-router`). Clock-gating every input buffer entry in synthesis took it from 153,532. Most of the rest is the read multiplexers of the input units and the arbiters.
- Of the `make pnr` blocks only `node_inject`, `port_fence`, `tgt_intake`, `ini_stat` and `cdc` pass layout against the constraints as they stand, which set 100 ps of setup and 50 ps of hold uncertainty on every clock, bound the clock crossing paths and time the release of the reset (synthesis document, Layout, Results). Twenty-four blocks ran on the RTL of this tree with the committed budgets, each with every net routed and no DRC violation. `tgt_intake` and `tgt_issue`, which the answer mark of the target command queue changed, were laid out with fragments measured again on the HBM node, and the other blocks have the RTL and budgets of commit 45ee2e9. `node_inject` (+124.5 ps setup at WC, +16.6 ps hold at BC), `port_fence` (+44.9 ps and +14.2 ps, on the tile clock), `tgt_intake` (+5.6 ps and +15.2 ps), `ini_stat` (+6.2 ps and +15.1 ps) and `cdc` (+11.8 ps and +15.6 ps, with every crossing path within its bound by at least 170.0 ps) meet every check. The others miss at WC or BC: `ini_rsp` by 321.4 ps of setup from `rsp_valid` to `rsp_ready`, a path through the unit for which its budgets leave 22 ps; `ini_rd_table` by 62.0 ps of setup into the `pick_valid` flop and 15.9 ps of hold on its output; `rob_ram` by 48.7 ps of setup from the read data of a macro to `read_data`; `ini_wbuf` by 21.2 ps of hold from `halt` to `w_ready`; `ini_slots` (48 slots) by 89.5 ps of setup from `local_slot` to `first_filled_entry`, a path through the unit, and 28.1 ps of hold; `node_eject` by 0.5 ps of setup and 24.2 ps of hold, and `ini_wr_table` by 7.1 ps and 11.1 ps, on flops that drive their outputs; `router_credit` by 28.8 ps of setup and 41.6 ps of hold, with budgets from a router that misses timing; `ini_rd_chunk` by 52.2 ps of setup on a path through the unit and 15.9 ps of hold; `ini_rpath` by 40.3 ps of setup on a path through the unit; `ini_inject` by 5.8 ps of setup and 37.0 ps of hold on a path through the unit; `dwc` by 34.9 ps of setup and by 50.0 ps of hold on initiator channels that pass the unit as wires; `tgt_issue` by 37.4 ps of hold with setup met, `tgt_wgen` by 4.4 ps of hold and `tgt_rdata` by 5.0 ps of hold, from `tile_live` through one gate to a valid output or a ready flop; `tgt_rdata` by 53.5 ps and `tgt_rd_table` by 46.6 ps of setup on paths through the unit, and `tgt_rd_table` by 4.9 ps of hold; `tgt_inject` by 7.9 ps of setup and 1.8 ps of hold on flops that drive its outputs; `ini_qos` by 14.3 ps of hold on its urgency outputs; `tgt_wr_table` by 8.7 ps of setup and 7.9 ps of hold (`make pnr-<block>` of each). `regs` was stopped for memory in detailed route beside other layouts, and its second global route, with the 20 ps hold margin, stopped for congestion, so it has no layout of its current RTL. The router units other than `router_credit` have no routed figures with these settings, so the mesh has no layout figures. The minimum build's port fence, on the network clock, is not laid out. `make gate-<block>` passes on twenty of the new netlists; `make gate-ini_rpath` fails because the written netlist drives outputs that share a net from the port without a driver (`ram_addr` from `codes_slot`), `make gate-dwc` fails because its bench checks the bus that carries the write data with the valids as a control output, and `make gate-cdc` fails for the same reason on its AXI buses and because `mgr_empty` stays unknown for five cycles after reset, until the reset handshake of the FIFOs clears their pointers. The budgets of the unit ports, the unbuffered unit ports and the 20 ps hold repair margin are described in the synthesis document (Layout). Block timing of `make synth` is taken on synthesized netlists, sized without placement.
- Only the routers have run a top-level test at gate level. `make gate-top` passes `random_traffic` (seed 1, 1,156 transactions) on the 2x2 minimum build with the synthesized router (80,228 cells with its link drivers) in all four positions and the nodes and register block in RTL, and seeds 2 and 3 pass too. The netlist is synthesized, not laid out, and its flops and clock gates run on Verilator models of the three sequential cells (`make gate-cells`), because with the PDK models Verilator 5.052 lets a flop take the new value of the flop in front of it at the same edge. The whole 2x2 top could not be synthesized here, because the machine ran out of memory and the kernel stopped Yosys after 12 minutes at 3 GB (synthesis document, Top-level test on a netlist).
- Formal (`make formal`): no flit at a full buffer, exactly-once delivery (counted per VC) and the order of a watched packet are proved by k-induction on the 1x4 row and the 2x2 mesh at hop limits 1 and 3, bypass agreement on both at hop limit 3, and the head-of-line bound at hop limit 1. At hop limit 3 `buffer_row1x4_hop3`, `delivery_row1x4_hop3`, `bypass_row1x4_hop3`, `bypass_mesh2x2_hop3`, `order_row1x4_hop3` and `order_mesh2x2_hop3` are proved on the router as it stands, and the other proved rows ran on earlier routers that differ from it only in logic proved equivalent or left out at their hop limit (formal document, Results). The head-of-line bound at hop limit 3 is not proved, and the claim and bounded head-of-line checks stop far short of their depth.
- With a hop limit above 1 the head-of-line bound (T(c) + 43 lost cycles, router document) is argued and checked in simulation (`hol_pending_candidate` of `make formal-ci` and the random runs), not proved. The hol tasks at hop limit 3 now carry invariants for allocation one cycle ahead and a ranking of an aged VC against the rotation pointer (formal document, Not proved), and their induction step still fails on the router as it stands: `hol_row1x4_hop3` fails the ranking in 1,842 s, and `hol_mesh2x2_hop3` gave no verdict within its limit of 3,600 s with an earlier form of the ranking. The last counterexample is a weakness of the allocator, shown from an induction state and not from reset: an aged VC that is eligible only through a landing token returning in the setup cycle is left out of the rotation, because allocation reads the registered token, and the rotation pointer moves past it. The ranking also has no term for a cycle in which a head of another input claims the aged head's output VC, so it would not cover a router with five inputs. The bounded form `holbmc_row1x4_hop3` (abc bmc3, required depth 49) passes frames 0 to 14, and frame 15 had no answer after 16 minutes. On the 2x2 mesh it passes frames 0 to 13. Before allocation applied only the effects of candidates at the front of their VC, that directed case broke the bound.
- An aged head loses no output VC claim to passing packets (router document, Lost claims). The limit of four claims that it can lose to the heads of other inputs of its own router is tested in the router and mesh cases at every hop limit, not proved. The claim tasks of `make formal` run BMC with abc bmc3 on the claim property alone. On the 1x4 row at hop limits 1 and 3 and on the 2x2 mesh at hop limit 3 they pass frames 0 to 15 of the 48 they need, and frame 16 had no answer after 5 to 22 minutes. `claim_mesh2x2_hop1` has not run (formal document, Not proved).
- The Murphi bypass model injects at most four flits per run and follows the planned pipeline with the output VC check registered with the candidate, as in its second build, which is not in the RTL (`make model-bypass`, 106,815 states, run by hand with its options because generation took 26 minutes on the loaded machine); the router as built is modelled by `make model-bypass-qualify-at-setup`. It models the order of offered flits only at the input stage of allocation, as a free choice among known orders with the unknown-order rule kept, and counts no cycles, so the head-of-line bound itself rests on `hol_pending_candidate` and the random runs (models document). Its reset run is cut down to two packets of three flits. The planted faults B1, B1c, B2, B5, B7, B8, B9, B13, B18 and B19 were not rerun on it. `make model-bypass` passed in 150 s with no other model job running and reached its five-minute limit once beside two other model runs. The registered front bit of the allocator is compared with the allocator's own front check only by a simulation run outside the testbench (design review, sixth review).
- The slow-target limit (the other tenant's unloaded worst plus 4 x stall limit + 256 cycles) does not follow from the specification. The bound that does, which `slow_target` prints, is the unloaded worst plus 176,484 cycles, because the intake count of the target fence falls in every cycle in which the subordinate moves, and a waiting head of the other tenant can lose up to T(c) + 6 claims at the shared router before it is aged (test plan, Slow-target bound). The specification has no rule that limits the moving cycles of one wait. The case measures 683 cycles against the limit of 1,558 on commit 2aba078 and checks the limit (`make test`, test-top).
- The hotspot share misses its target at bulk rates above the HBM port's data rate, the mix of RATE 22, 15 and 8 at DEPTH 256 included, because nothing divides the port's capacity by RATE once the rates exceed it. Which initiators fall short depends on the HBM port and on which initiators carry which rate, so a figure holds for one port and one assignment. The hotspot cases give RATE by compute index modulo 3, and no other assignment was measured. At seed 1 the 22:15:8 mix stays within 10% at every port with escalation time 32 but not without escalation, where port 5 (node 23) gives 10.2% and the RATE 22 initiator next to it (node 22) receives 90% of its share (`make test-top HARNESS_SIZES=6x6 SIM_ARGS="--hbm-port 5"`, `figure_hotspot_no_escalation`, seed 1). A pass of that mix at one port is therefore no pass of the target, which holds for any port and assignment. At port 0 (node 6), which `make test` runs, `figure_hotspot_near_port` (RATE 7, 15 and 22 at DEPTH 1,024, 14.6%) and `figure_hotspot_oversubscribed` (RATE 9, 18 and 27, 32.5%) fail and are listed in `dv/known_failures.txt`. In the first the RATE 7 initiators receive 98% to 101% of their rate and one RATE 22 initiator (node 13) 83%. In the second the RATE 9 initiators receive 97% to 105% of their rate, and the RATE 18 and RATE 27 initiators 76% to 95% and 55% to 75%. The ranges over the eight ports, measured on commit 9debd0a, are in Measured results.
- Zero-load latency misses its target in the default build, at 9 cycles against 8 from the write into the source router to the write at the destination router (`make test-mesh`, `zero_load_6x6`, listed in `dv/known_failures.txt`). The flit from the node is allocated in the cycle after its write and takes part in setup one cycle later, and every later stop takes two cycles. The minimum build takes 20 cycles, its target.
- `router_order_changed` (`make test-router`) fails on the router as built in both builds (8 of 24 trials at hop limits 4 and 3, 12 of 12 at hop limit 1), and is listed in `dv/known_failures.txt`. The mutant rows leave the listed failures out of their verdict, so that the router rows are still decided by the other cases. It checks the rule of the planned pipeline that a VC whose offered packet changed ranks after every VC of known order, where the router as built compares injection times in allocation and does not offer a candidate again in the cycle after it was not sent. It passes on both builds of the planned pipeline.
- `pipe_withheld_head_pass` on the 1x6 row at hop limit 3 fails at seed 5 (`make test-mesh SEED=5`) on both builds of the planned pipeline, because its stimulus never forms the scenario it checks. No router check fires, seed 1 passes, and seed 5 was not run on the router as built.
- A held regulator class can still stall the other class through the port's shared W order and tables, as the interface specification states.
- One traffic class on its own sends reads of one chunk at one request every second cycle (32 in 62 cycles in the throughput case of `make test-ni_init`), because a chunk walk starts a new read only once its class's chunk queue is empty. The rule keeps the unsent chunks of a class to one read, so the other class can always gather the slots of its largest read. Both classes together send one request per cycle.
- Mutants: rows 45 and 47 are waived as equivalent without an equivalence proof.
- `make coverage` measures line and branch coverage only.
- The cover points of review findings T1 and T2 rest on their unit and top-level cases alone, without a cover property, because the issue order of same-ID requests and the wait of a request at the intake are internal to the target interface's command queues.
- The flat latch, loop and net check of `make elab` runs on the 2x2 mesh, which holds every module and node kind. On the 6x6 mesh Yosys reads and elaborates the whole design, but the flat check did not finish within 20 minutes.
- The head-of-line proof on the 2x2 mesh at hop limit 1 (`hol_mesh2x2_hop1`, 936 s in its last proved run, and one later run stopped at 1,500 s without a verdict) left the per-landing CI to save time and runs in `make formal` only. In its place `make formal-ci` proves no flit at a full buffer on the 2x2 mesh (`buffer_mesh2x2_hop1`, proved on the router as it stands), beside the head-of-line proof on the 1x4 row (`hol_row1x4_hop1`). Both are proved with bitwuzla, and took 253 s and 404 s of processor time with yices in the two-core CI run of commit 2811e01. Per landing, the head-of-line bound on the 2x2 mesh is therefore checked only in simulation.
- The 6x6 harness cases of the minimum build (`figure_uniform`, `figure_aggressor`, `slow_target`, `same_id_reverse_hbm`) are left out of `make test` to save CI time, because their figure targets apply to the default build, which runs the same cases. `make test-top-6x6-min` runs them. The minimum build's zero-load figure (20 cycles) is still measured by test-mesh. `make coverage` leaves out the 6x6 harness and mesh runs, which are built without coverage (`COV_6X6=1` puts them back); the other runs keep 95.0% of lines and branch arms without exclusions (commit 2811e01) and hit all 38 cover points.
- At peripheral nodes the width converter takes four writes ahead of their W data at an initiator port. At a target port it keeps at most four reads and four writes outstanding at the subordinate, and a FIXED read wider than 8 bytes waits until no other read is outstanding there.
