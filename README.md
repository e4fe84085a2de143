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
| `make formal` | SymbiYosys proofs of the router rules (outside CI) |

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

## Measured results

## Known issues
