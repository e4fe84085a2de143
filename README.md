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
| `make lint test elab` | the per-landing checks on the default build and `BUILD=min` |
| `make test SEED=11` | every directed and random test at one fixed seed |
| `make test BUILDS=min` | one build only |
| `./build/wp_harness --pattern bit-complement --rate 0.30 --cycles 20000 --seed 3` | synthetic traffic on the 6x6 default build |
| `./build/wp_harness --scenario aggressor --victim-class latency` | the isolation scenario |
| `make model` | the Murphi models of the bypass protocol and the reorder buffer (outside CI) |
| `make formal` | SymbiYosys checks of the router rules (outside CI) |
| `make coverage` | line and branch coverage of the RTL (outside CI) |
| `make mutants` | runs every row of `dv/mutants.tsv` (outside CI) |
| `make synth` | block synthesis and timing of the 6x6 default build on ASAP7, and the bypass paths with link wires (outside CI) |
| `make synth-router` | router block synthesis and timing on ASAP7 (outside CI) |

`make test` builds `build/wp_harness` on its way and runs the targets and builds
in parallel. It also runs the mutant rows of the units whose own tests pass
(`test-mutants`). The minimum build (`BUILD=min`) has a hop limit of one, no
regulators and direct tile connections on the network clock.

The tools are Verilator 5.040 or newer, slang, Yosys with `read_slang`,
SymbiYosys and Rumur (Debian package `rumur`) for `make model`. `.ci/run` checks
for them and runs the per-landing checks.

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

- 6x6 mesh of five-port routers with a two-stage pipeline (setup, traversal),
  lookahead XY routing, four VCs of four flits per input, separable allocation
  with aging, class priority, urgency and round robin, and credits that carry
  one flit per cycle on one VC.
- Single-cycle multi-hop bypass of up to four links (hop limit 4, 1 in the
  minimum build): setup requests sent ahead of the flit and ranked by one static
  order (aged, then nearer, local first), only the top request of a link
  granted, landing tokens and one reserved landing slot per mesh input and VC,
  held routes for body flits cut short where their head passed, and latency
  hints that keep non-aged bulk flits off a latency flit's path. All routers of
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
| Uniform random saturation throughput | at least 0.35 flits per node per cycle | 0.326 | 0.348 (the target applies to the default build) | `make test` (test-top) |
| Isolation, victim 99th percentile above unloaded | at most 16 cycles | 11 cycles, 11 with regulators | 5 cycles | `make test` (test-top) |
| Hotspot, worst deviation from the configured share | at most 10% | 33.7% (32.7% without escalation) | no regulators | `make test` (test-top) |
| Slow target, other tenant's worst latency beside it, stall limit 300 | at most its unloaded worst plus 4 x 300 + 256 cycles | 667 cycles (95 alone, bound 1,551) | 656 cycles (77 alone, bound 1,533) | `make test` (test-top) |
| One VC streaming through a row of routers | 1 flit per cycle | 1.000 | 1.000 | `make test` (test-mesh) |
| Router with bypass, ASAP7 slow corner, 2,222 ps, synthesized netlist | no negative slack | -1,222 ps at the ports, -614 ps flop to flop, 115,061 cells | | `make synth-router` |
| Four-link traversal with 379 um links | no negative slack | -846 ps | | `make synth-bypass` |
| Setup path across three links | no negative slack | -1,682 ps | | `make synth-bypass` |
| Whole 6x6 mesh, sum of the blocks | | 17.5 million cells | | `make synth` |
| RTL line and branch coverage, unit tests and 2x2 top-level tests | 90% | 94.2% lines, 95.5% branch arms, measured before the bypass and the regulators | | `make coverage` |
| Per-landing `.ci/run` on 8 cores | about 10 minutes | 26 minutes | | `.ci/run` |

## Known issues

Each line is a failing test, a missed target or a feature not built yet.

- The router misses the 450 MHz network clock with the bypass. Local allocation and the setup requests cannot finish in one cycle (-1,222 ps at the router's ports, -1,682 ps across three links), the four-link traversal misses by 846 ps with links at the 379 um node pitch, and the allocator's flop-to-flop path misses by 614 ps. Meeting the clock needs a change of the pipeline (see the router document, Timing). These figures were taken before the allocator's selects were rewritten as AND-OR trees and have not been retaken.
- The router is 115,061 cells against an estimate of about 60,000. Nine tenths are input buffers, whose flops need hold multiplexers on ASAP7. Gating the clock of each buffer entry through a clock-gate wrapper would about halve it, and is not built.
- Uniform random saturation on the default build is 0.326 flits per node per cycle, below the 0.35 target (`default/top_figure_uniform`). With the latency hints' masking removed in a trial build it reached 0.363, so the hints cost throughput. Whether the isolation target holds without them was not measured.
- The hotspot share misses its target: 33.7% worst deviation against 10% (`default/top_figure_hotspot`, `default/top_figure_hotspot_no_escalation`). The port is saturated and 18 of the 24 initiators get exactly their rate, while the whole shortfall falls on the initiators farthest from the port. Escalation makes no difference in this case, which suggests that the requests wait in the mesh rather than at injection.
- Timing of the other blocks: the host and peripheral nodes miss by 97 ps on the path from the router's credit input through the injection arbiter to the write table. The node and register figures were taken before the regulators and the fence change landed. `make pnr` is not built, so nothing has been placed or routed, and no hold, gate-level or tile-clock check after layout has been run.
- In synthesis the reorder buffer's RAM is replaced by a macro wrapper under `syn/` whose read data is not held while the read enable is low, unlike the behavioural model. The reorder buffer does not depend on it, but the two are not the same.
- Formal (`make formal`): three proofs complete (no flit at a full buffer on the 1x4 row and the 2x2 mesh, delivery counts on the 1x4 row, all at hop limit 1). Nothing at hop limit 3 is proved, and the bypass agreement, order, head-of-line and lost-claim checks are bounded far short of the depth they need or time out (see the formal document). Formal is not part of the per-landing CI.
- The head-of-line bound covers a head with unbroken eligibility. How many output VC claims an aged head can lose to other packets is not established. The checks test a limit of four without a failure, but only in bounded runs and simulation.
- Two counterexamples of the bypass model are not reached by the mesh testbench (`default/ce_naive_promotion`, `default/ce_aged_local_stop` with its missing-token reason), and `ce_lost_upstream` reaches its scenario only twice per run.
- The reorder buffer now walks reads per traffic class. The Murphi reorder model checks one allocation queue in acceptance order and has not been rerun for the per-class walk.
- A held regulator class can still stall the other class through the port's shared W order and tables, as the interface specification states.
- Mutants: rows 45 and 47 are waived as equivalent without an eqy proof. The four rows tested by the top-level harness (18, 30, 32, 40) have no verdict and are not in `make test`. Row 30 lies in a branch that only a node kind without a target elaborates and is likely equivalent, and row 32 lies in the minimum build's direct connection, so both need another test or a proof.
- `make coverage` counts the unit tests and the 2x2 top-level tests of the default build only, its figure predates the bypass and the regulators, and neither coverage nor formal runs in the per-landing CI.
- The flat latch, loop and net check of `make elab` runs on the 2x2 mesh, which holds every module and node kind. On the 6x6 mesh Yosys reads and elaborates the whole design, but the flat check did not finish within 20 minutes.
- A per-landing CI run takes 26 minutes on 8 cores, above the ten-minute aim: about 4 minutes of lint, 16 of tests, most of it building and running the 6x6 harness, and 6 of elaboration.
- At peripheral nodes the width converter keeps at most four reads and four writes outstanding per direction, and a FIXED read wider than 8 bytes waits until no other read is outstanding.
