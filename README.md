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
 | host)     |<--| FIFOs)  |<--|  buffer            |<->| wp_node |<->| wp_router |
 +-----------+   +---------+   +--------------------+   | inject/ |   | 5 ports,  |
 +-----------+   +---------+   +--------------------+   | eject   |   | 4 VCs     |
 | AXI4      |<--| wp_axi_ |<--| wp_ni_targ         |<->|         |   +-----------+
 | memory or |   | cdc     |   |  tracking table,   |   |         |        |
 | device    |-->|         |-->|  response assembly |   |         |   6x6 wp_mesh
 +-----------+   +---------+   +--------------------+   +---------+
                                  peripheral nodes add wp_axi_dwc (256 to 64 bits)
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
| `make synth-router` | router synthesis and floorplan timing on ASAP7 (outside CI) |

`make test` builds `build/wp_harness` on its way. The minimum build
(`BUILD=min`) has a hop limit of one, no regulators and direct tile
connections on the network clock.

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
| `doc/testplan.rst` | test cases and cover points |
| `doc/design_review.rst` | review findings and their fixes |
| `rtl/wp_regs.h` | register offsets and fields for software |

## Features

These work and are tested in `make test`:

- 6x6 mesh of five-port routers with a two-stage pipeline (setup, traversal),
  lookahead XY routing, four VCs of four flits per input, separable allocation
  with aging, class priority and round robin, and credits that carry one flit per
  cycle on one VC. The routers run with a hop limit of one (see known issues).
- Initiator network interface: address decode, traffic class from AxQOS,
  chunking at 128-byte boundaries for every burst type and size, a 64-entry read
  table and 64 data slots with same-ID order across targets, a 32-entry write
  table with merged B responses, the partition firewall checked per chunk at
  injection, local DECERR and SLVERR answers at full length, drain status, error
  events and per-class counters, and the tile-reset flush.
- Target network interface: AXI bursts per chunk with the source node in the
  ID, a tracking table with a latency-class reserve, response assembly buffers
  reserved per read, latency-class requests issued first, exclusive pass-through,
  SLVERR answers for a tile in reset, and the stall fence.
- Clock crossing on all five channels of every port, with a reset handshake so
  that a reset of either domain alone never replays stale entries.
- 256-to-64-bit width converter at the peripheral nodes, with narrow, unaligned,
  WRAP and FIXED bursts in both directions.
- APB4 register block with the firewall (enabled with no region at reset),
  tenants, class thresholds, aging thresholds, the stall limit, error logs with
  `irq_error`, and per-class counters, and the C header `rtl/wp_regs.h`.
- Bound checker modules on the router, node, interfaces, FIFOs and registers.

## Measured results

| Figure | Target | Default build | Minimum build | Measured by |
|---|---|---|---|---|
| Zero load, (0,0) to (5,5), router to router | 8 cycles (default), 20 (min) | 20 cycles | 20 cycles | `make test` (test-mesh) |
| Uniform random saturation throughput | at least 0.35 flits per node per cycle | 0.341 | 0.356 | `make test` (test-top) |
| Isolation, victim 99th percentile above unloaded | at most 16 cycles | 7 cycles | 5 cycles | `make test` (test-top) |
| Hotspot share | within 10% of the configured share | not measured, regulators not built | | |
| One VC streaming through a row of routers | 1 flit per cycle | 1.000 | 1.000 | `make test` (test-router) |
| Router alone, ASAP7 slow corner, 2,222 ps, synthesis and floorplan, no wires | no negative slack | worst slack +97 ps, 109,511 cells | | `make synth-router` |
| RTL line and branch coverage, unit tests and 2x2 top-level tests | 90% | 94.2% lines, 95.5% branch arms | | `make coverage` |

## Known issues

Each line is a failing test, a missed target or a feature not built yet.

- The multi-hop bypass (`wp_router_bypass`, landing tokens, latency hints) is not built. The default build runs its routers at a hop limit of one, so the zero-load figure is 20 cycles against 8, and `default/zero_load_6x6` fails (listed in `dv/known_failures.txt`). Its rules are settled by the Murphi model.
- The QoS regulators (`wp_qos_reg`) are not built. Their registers hold values with no effect, urgency is always 0, and the hotspot share is not measured.
- Uniform random saturation on the default build is 0.341 flits per node per cycle, below the 0.35 target.
- `make synth` of the full mesh and `make pnr` are not built. Only the router has been synthesized alone, through floorplan (`make synth-router`), so the 450 MHz network clock and the 300 MHz tile clock are not yet measured on the whole block.
- `make coverage` counts the unit tests and the 2x2 top-level tests of the default build only. The 6x6 and minimum builds are not in the figure.
- Mutants: of the 26 rows with unit tests, rows 45 and 47 survived and are waived as equivalent without an eqy proof, and the four rows tested by the top-level harness have no verdict yet (see the test plan).
- The formal checks of `make formal` are bounded (depth 6 to 28) and not proved unbounded. The head-of-line check at depth 26 only just reaches its first possible failure, and bypass agreement has nothing to check until the bypass exists.
- The head-of-line bound of the router document counts only cycles in which the output VC is free. A head that keeps losing the output VC claim to other packets is bounded only by aging, and no bound for that case is stated yet.
- Formal, coverage and mutant runs are not part of the per-landing CI yet.
- The flat latch, loop and net check of `make elab` runs on the 2x2 mesh, which holds every module and node kind. On the 6x6 mesh Yosys reads and elaborates the whole design, but the flat check did not finish within 20 minutes.
- A per-landing CI run (`.ci/run`) took 29 minutes on 8 cores, above the ten-minute aim, mostly in compiling the 6x6 harness and mesh models.
- At peripheral nodes the width converter keeps at most four reads and four writes outstanding per direction, and a FIXED read wider than 8 bytes waits until no other read is outstanding.
