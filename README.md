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

## Usage

| Command | What it does |
|---|---|
| `make lint test elab coverage formal-ci` | the per-landing checks on the default build and `BUILD=min` |
| `make test SEED=11` | every directed and random test at one fixed seed |
| `make test BUILDS=min` | one build only |
| `./build/wp_harness --pattern bit-complement --rate 0.30 --cycles 20000 --seed 3` | synthetic traffic on the 6x6 default build |
| `./build/wp_harness --scenario aggressor --victim-class latency` | the isolation scenario |
| `make model` | the Murphi models of the bypass protocol and the reorder buffer (outside CI) |
| `make formal` | every SymbiYosys task and the concurrent forms of the router rules (outside CI) |
| `make formal-ci` | the concurrent forms and the proof tasks that fit the per-landing run |
| `make coverage` | line, branch and cover point coverage of the unit, mesh and 2x2 top-level tests |
| `make mutants` | runs every row of `dv/mutants.tsv` (outside CI) |
| `make synth` | block synthesis and timing of the 6x6 default build on ASAP7, and the bypass paths with link wires (outside CI) |
| `make synth-router` | router block synthesis and timing on ASAP7 (outside CI) |

`make test` builds `build/wp_harness` on its way and runs the targets and builds
in parallel. It also runs the mutant rows of the units whose own tests pass
(`test-mutants`). Coverage and formal start once the tests have finished. The minimum build (`BUILD=min`) has a hop limit of one, no
regulators and direct tile connections on the network clock.

The tools are Verilator 5.040 or newer, slang, Yosys with `read_slang`, eqy
(for the equivalence rows of the mutant table), SymbiYosys, and Rumur (Debian
package `rumur`) for `make model`. `.ci/run` checks for the tools of the
per-landing checks, installs ccache, which the builds use when it is present,
and runs `make lint test elab coverage formal-ci`.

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
  reset, and the fence on no progress or on an intake blocked past the stall
  limit, which finishes every burst already started at the subordinate.
- Clock crossing on all five channels of every port, with a reset handshake so
  that a reset of either domain alone never replays stale entries.
- 256-to-64-bit width converter at the peripheral nodes, with narrow, unaligned,
  WRAP and FIXED bursts in both directions.
- APB4 register block with the firewall (enabled with no region at reset),
  tenants, class thresholds, regulator settings, aging thresholds, the stall
  limit, error logs with `irq_error`, and per-class counters, and the C header
  `rtl/wp_regs.h`.
- Bound checker modules on the router (with bypass agreement, landing-slot and
  token rules), node, interfaces, regulators, FIFOs and registers.

## Measured results

| Figure | Target | Default build | Minimum build | Measured by |
|---|---|---|---|---|
| Zero load, (0,0) to (5,5), router to router | 8 cycles (default), 20 (min) | 8 cycles | 20 cycles | `make test` (test-mesh) |
| Uniform random saturation throughput | at least 0.35 flits per node per cycle | 0.347 (missed, known issues) | 0.379 (the target applies to the default build) | `make test` (test-top) |
| Isolation, victim 99th percentile above unloaded | at most 16 cycles | 11 cycles, 10 with regulators | 5 cycles | `make test` (test-top) |
| Hotspot, worst deviation from the configured share | at most 10% | 6.3% (5.7% without escalation) | no regulators | `make test` (test-top) |
| Slow target, other tenant's worst latency beside it, stall limit 300 | at most its unloaded worst plus 4 x 300 + 256 cycles | 696 cycles (94 alone, bound 1,550) | 657 cycles (77 alone, bound 1,533) | `make test` (test-top) |
| One VC streaming through a row of routers | 1 flit per cycle | 1.000 | 1.000 | `make test` (test-mesh) |
| Router, ASAP7 slow corner, 2,222 ps, synthesized and sized without placement | no negative slack | -520 ps synthesized, -358 ps sized, 100,647 cells with clock-gated input buffers | | `make synth-router`, `make size-router` |
| Four-link traversal with 384 um links, before the injection-time tier | no negative slack | -657 ps | | `make synth-bypass` |
| Setup path across three links, before the injection-time tier | no negative slack | -372 ps (-539 ps across four) | | `make synth-bypass` |
| Nodes, synthesized and sized | no negative slack | compute +133 ps; HBM +133 ps with its response buffers in RAM macros (156,284 cells); host +244 ps, peripheral +213 ps with the earlier credit budget (111 ps less at the current one) | | `make synth`, `make synth-node_hbm` |
| Whole 6x6 mesh, sum of the blocks | | about 17.8 million cells with the current router (`make synth-router`) and the node and register blocks of `make synth` | | `make synth` |
| RTL line and branch coverage, unit, mesh and 2x2 top-level tests, with the exclusions of `cov/exclusions.tsv` | 90% | 99.6% lines (94.6% without exclusions), 99.4% branch arms (94.5% without), 18 of 18 cover points | | `make coverage` |
| Per-landing `.ci/run` on 8 cores, clean clone | about 30 minutes | about 47 minutes: lint, test and elab 1,738 s, then coverage (824 s) beside formal-ci | | `.ci/run` |

## Known issues

Each line is a failing test, a missed target or a feature not built yet.

- The router misses the 450 MHz network clock by 520 ps as synthesized and 358 ps after gate sizing without placement (`make synth-router`). This was the third attempt. Allocation now orders every pair of requests before arbitration and checks its candidates from its own flops, with every grant unchanged, which took the allocation stage from -1,578 ps (-1,033 ps sized) to -463 ps (-282 ps sized). The front condition of a candidate's effects and the stop for passing heads then cost 57 ps (76 ps sized) on the same path. The worst path runs from the grant register through the candidate check, the offered flit, both arbitration stages and the rotation keep logic. The setup-request outputs (885 ps against a 556 ps budget) and the link paths (four-link traversal -657 ps, setup across three links -372 ps, both measured before the injection-time tier with `make synth-bypass`) also miss. The router document (Timing) lists what is left.
- Uniform random saturation is 0.347 flits per node per cycle against the target of 0.35 (`make test`, test-top, listed in `dv/known_failures.txt`). It was 0.351 before allocation applied the credit, token and output VC effects of a candidate only where the candidate is the front flit of its VC, the change that restores the head-of-line argument (design review, sixth review). Where the lost throughput goes has not been found.
- The router is 100,647 cells against an estimate of about 60,000. Clock-gating every input buffer entry in synthesis took it from 153,532. Most of the rest is the read multiplexers of the input units and the arbiters.
- `make pnr` is not built, so nothing has been placed or routed, and no hold, gate-level or tile-clock check after layout has been run. Block timing is taken on synthesized netlists, sized without placement.
- The first phase of the target testbench case `fence_age_limit` (300 requests taken at once must not fence at a stall limit of 100) fails at seeds 2, 7 and 9 of seeds 1 to 11 (`make test-ni_targ SEED=2`, listed in `dv/known_failures.txt`), where a request waits 102 cycles at its stream. Seed 7 failed before the response buffers moved to RAM. Seeds 2 and 9 fail since the two class sequencers share one buffer read port, which gives the target one response flit per cycle, the rate of the node's injection, while the testbench accepts up to 0.8 flits per cycle on each class stream. The case leaves the stall limit too little margin over the queueing of its own traffic.
- Formal (`make formal`): no flit at a full buffer, exactly-once delivery (counted per VC) and the order of a watched packet are proved by k-induction on the 1x4 row and the 2x2 mesh at hop limits 1 and 3, bypass agreement on both at hop limit 3, and the head-of-line bound at hop limit 1. Most rows at hop limit 3 ran on the router before the stop for passing heads at an aged head and the front condition of allocation, and only `buffer_mesh2x2_hop3` and `delivery_mesh2x2_hop3` were rerun after both (formal document, Results). The head-of-line bound at hop limit 3 is not proved, and the claim checks are bounded far short of their depth.
- With a hop limit above 1 the head-of-line bound (T(c) + 43 lost cycles, router document) is argued and checked in simulation (`hol_pending_candidate` of `make formal-ci` and the random runs), not proved. The hol tasks at hop limit 3 have no invariants for allocation one cycle ahead and fail their induction step. Before allocation applied only the effects of candidates at the front of their VC, that directed case broke the bound.
- An aged head loses no output VC claim to passing packets (router document, Lost claims). The limit of four claims that it can lose to the heads of other inputs of its own router is tested in the router and mesh cases at every hop limit, not proved. The claim tasks of `make formal` run BMC and stop far short of their depth of 48 cycles.
- The Murphi bypass model checks its allocation forecast rule without the front condition that the RTL applies, and the registered front bit of the allocator is compared with the allocator's own front check only by a simulation run outside the testbench (design review, sixth review).
- A held regulator class can still stall the other class through the port's shared W order and tables, as the interface specification states.
- Mutants: rows 45 and 47 are waived as equivalent without an eqy proof.
- `make coverage` does not build the 6x6 harness, so the 6x6 top-level and mesh cases are not counted, and it measures line and branch coverage only. Three implied else arms of saturating counters (the two fence stall counters of the target interface and the router's aging counter) are not reached.
- The flat latch, loop and net check of `make elab` runs on the 2x2 mesh, which holds every module and node kind. On the 6x6 mesh Yosys reads and elaborates the whole design, but the flat check did not finish within 20 minutes.
- A per-landing CI run takes about 47 minutes on 8 cores, above the half-hour aim for a CI with coverage and formal. The tests with lint and elaboration beside them take 29 minutes (1,738 s), mostly the two 6x6 harness builds and figure runs, and `make coverage formal-ci` after them about 18 minutes, mostly the two head-of-line proofs of 15 minutes each (914 s for the 1x4 row).
- At peripheral nodes the width converter keeps at most four reads and four writes outstanding per direction, and a FIXED read wider than 8 bytes waits until no other read is outstanding.
