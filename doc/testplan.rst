Woodpecker-NoC top-level test plan
==================================

The top-level tests drive the whole block, ``wp_noc``, from a C++ harness
around Verilator. The harness attaches an AXI4 manager model to every
initiator port, a subordinate model with memory to every target port, and an
APB4 driver to the register block. One transaction-level reference model,
written from the interface specification, gives every expected value, and
the scoreboard prints every mismatch.

Running the tests
-----------------

``make test-top`` builds the harness for the 2x2 and the 6x6 mesh of the
selected build (``BUILD=default`` or ``BUILD=min``) and runs every case at seed
``SEED``. Each case is a separate run of the harness binary, with random initial
state (``+verilator+rand+reset+2``) and assertions on. The target prints one
``PASS top_<case>`` or ``FAIL top_<case>`` line per case and the measured
figures as ``FIGURE`` lines. The log of each case is in
``build/<build>/harness/<case>.log``.

``make harness`` builds the default 6x6 binary as ``build/wp_harness``. You can
then run synthetic traffic or the aggressor scenario by hand:

.. code-block:: sh

   ./build/wp_harness --pattern bit-complement --rate 0.30 --cycles 20000 --seed 3
   ./build/wp_harness --scenario aggressor --victim-class latency
   ./build/wp_harness --test reset_tile_target --seed 5
   ./build/wp_harness --list

The options are:

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--pattern P``
     - synthetic traffic: ``uniform``, ``bit-complement``, ``transpose`` or
       ``hotspot`` (every initiator to the first HBM port)
   * - ``--rate R``
     - offered load in flits per network cycle at every initiator node
   * - ``--cycles N``
     - measured network cycles, after 500 cycles of warm-up
   * - ``--seed N``
     - seed of the harness's random choices
   * - ``--scenario aggressor``, ``--victim-class latency``
     - the isolation scenario
   * - ``--test NAME``
     - one named case of the table below
   * - ``--build-size XxY``
     - refuse to run unless the binary is that mesh size

A run prints the delivered flits per node, the throughput, the mean and 99th
percentile latency per traffic class, every scoreboard mismatch, and a final
``PASS`` or ``FAIL`` line. It exits with a non-zero code on any mismatch, on a
watchdog expiry or when a run is stopped after 2,000 mismatches.

Stimulus and models
-------------------

The network clock has a period of 12 harness ticks and every tile clock one of
18, so the ratio is 3:2 as between 450 MHz and 300 MHz. Each tile clock has its
own phase offset, a multiple of 3 ticks drawn from the seed. In the minimum
build the tile ports run on the network clock.

The manager model holds AR and AW valid until accepted, sends W beats in AW
order, and stalls VALID and READY at random. Latency is counted in network
cycles from the AR or AW handshake to the last R beat or the B handshake at the
port. The subordinate model accepts requests with random backpressure, gives
each a random latency, serves the ready request of highest AxQOS first, keeps
order within an ID and never interleaves read data. It has an exclusive monitor
(one reservation per ID, cleared by an overlapping write of another ID) and can
answer chosen 4 KiB pages with SLVERR or stop accepting altogether.

The reference model holds:

* the address map and the node table of the 2x2 and 6x6 builds,
* the chunk rules (INCR at 128-byte windows, long WRAP in wrap order, FIXED in
  groups of four beats, exclusive accesses whole),
* the firewall regions as programmed, with the time of every register write,
* the tenant and class threshold of every initiator,
* the periods in which a target is in reset, fenced or stopped,
* the exclusive monitor of every target,
* memory contents as a history of writes per byte.

A read byte is accepted if it equals the value of a write that could have
landed before the read completed and was not certainly overwritten before the
read was accepted. A write is certainly overwritten by a later write whose AW
was accepted after the first write's B, or by a later write of the same
initiator, ID and target. So two initiators writing one address may end with
either value, and a read racing a write of another ID may see either, as the
interface specification allows. Same-ID order is checked by matching every R
and B to the oldest outstanding transaction of its ID. R beats of one
transaction must be contiguous, RLAST must be on beat ``AxLEN``, and lanes
outside a beat must be zero.

The firewall verdict of a chunk is taken from the regions in force between the
handshake of its last W beat (the AR handshake for a read) and 200 network
cycles later, or the response if that is sooner. A chunk whose window holds
regions that disagree may pass or fail. The directed firewall cases wait 300
cycles before a region change, so their outcome is fixed. Response codes are
merged per chunk in the order DECERR, SLVERR, OKAY, EXOKAY, and a firewall
failure of a write chunk stops every later chunk.

At every target port the harness also checks the chunk rules the target sees:
at most 128 bytes (FIXED chunks excepted), no 4 KiB crossing, an ID naming an
initiator node in bits 13 to 8, an address of that target, and AxLOCK only
after an exclusive access was issued. On both sides every READY and VALID
driven by the block must be low while the port's own reset is asserted, and
from five port cycles after a reset of the other side of its crossing. The
first two network cycles after power-on are exempt, because flops behind a
reset synchronizer that starts at 0 see no falling edge in simulation and
reset at their first clock edge.

Delivered flits are counted from completions at the initiator ports. Every
chunk of a completed transaction that entered the mesh counts its request and
response packets: one head flit each, plus the chunk's data flits (32-byte
windows touched, or beats of a FIXED chunk). Throughput is the total divided
by the number of nodes (initiators or not) and the cycles of the measuring
window. The synthetic patterns send 128-byte reads and writes (six flits each,
request and response), and the offered rate is turned into a transaction
probability per tile cycle from the running mean of flits per transaction.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Case
     - Mesh
     - What it checks
     - Requirement covered
   * - ``random_traffic``
     - 2x2
     - 8,000 cycles from every initiator to every target: INCR of 1 to 256
       beats, WRAP, FIXED, narrow and unaligned bursts, partial strobes,
       random IDs and AxQOS (both classes), 3% decode errors and 3% subordinate
       error pages, 30% backpressure on every channel. Data, order, response
       codes and beat counts against the model.
     - AXI4 at every port, same-ID order, response merging, width converter
   * - ``decode_error_order``
     - 2x2
     - Same-ID reads and writes with decode errors between slow HBM accesses.
       DECERR on every beat with zero data, full length, AR and AW order kept,
       error log (kind, ID, tenant, address, count, OVERFLOW), ERR_PENDING,
       ``irq_error``, log clear.
     - Decode errors, error log
   * - ``firewall_write_midburst``
     - 2x2
     - A 256-byte write whose region loses write permission after its first
       chunk was sent. One SLVERR B, first chunk written, second not, one write
       firewall error logged.
     - Firewall violation in the middle of a write burst
   * - ``firewall_write_wstall``
     - 2x2
     - The region is revoked while the write's W beats are stalled. One SLVERR
       B, nothing written, one error logged.
     - Firewall check at injection
   * - ``firewall_read_held``
     - 2x2
     - The drain bit of a node with a read in flight across a region write is
       set, and clears after the read. A latency-class read waits behind a
       slow bulk read with its ID, the read permission is revoked meanwhile, and
       the read returns SLVERR on every beat.
     - Region change with requests held back, drain status, class wait
   * - ``exclusive_pairs``
     - 2x2
     - Exclusive read and write pairs that succeed (EXOKAY) and one broken by
       another initiator's write (OKAY, not written), from a narrow initiator
       and to a narrow target.
     - Exclusive pass-through
   * - ``reset_noc_idle``
     - 2x2
     - Network reset alone while the tiles are idle, reads presented from the
       first cycle after it (refused by the reset firewall), registers back at
       reset values, then traffic.
     - Network reset, access in the first cycle after reset
   * - ``reset_noc_tiles_traffic``
     - 2x2
     - Network and every tile reset together in mid-traffic, first-cycle
       accesses, then traffic with nothing stale.
     - Resets in mid-traffic
   * - ``reset_tile_initiator``
     - 2x2
     - A tile reset at an initiator with requests outstanding. Orphaned
       responses must not reach the port. New same-ID requests from the first
       cycle get their own data. Traffic of the other nodes continues.
     - Tile reset at an initiator
   * - ``reset_tile_target``
     - 2x2
     - A tile reset of the HBM port with transactions outstanding. SLVERR
       answers during the reset, normal answers after it.
     - Tile reset at a target
   * - ``target_fence``
     - 2x2
     - The HBM subordinate stops accepting. The target is fenced after the
       stall limit, FENCED and ``irq_error`` are set, its requests are answered
       with SLVERR, and another tenant's traffic through the same routers keeps
       completing. Writing 1 clears the fence.
     - Target fence
   * - ``registers``
     - 2x2
     - Reset values, PSLVERR at unlisted addresses, read-only fields, PSTRB,
       registers of a node without an initiator, regulator registers without
       regulators. After traffic with decode errors, per-class completed
       counts and error counts against the model, latency sum and maximum
       against the port figures, interrupt enable and clear.
     - Register block
   * - ``outstanding_limits``
     - 2x2
     - With the HBM subordinate holding its responses, one initiator gets 64
       reads of 256 bytes (two chunks each) and then 32 writes of 256 bytes
       accepted. Further reads and writes with IDs of live transactions wait,
       and none beyond the tables, the two-entry acceptance queues and, with
       clock crossing, the four-entry crossing FIFO may be accepted. Every
       response is then checked.
     - 64 reads and 32 writes outstanding per initiator
   * - ``same_id_reverse_hbm``
     - 6x6
     - Same-ID reads to two HBM ports, the first 300 cycles slower, so the
       targets answer in reverse order. R returns in AR order and B in AW
       order.
     - Same-ID reads to two HBM ports that return in reverse order
   * - ``figure_uniform``
     - 6x6
     - Uniform random 128-byte reads and writes offered at 1.0 flits per node
       per cycle from every initiator. The delivered throughput over 3,000
       cycles is the saturation figure.
     - Uniform random saturation throughput
   * - ``figure_aggressor``
     - 6x6
     - Victim (tenant 2) latency-class 64-byte reads to an HBM port, first
       alone, then while every other compute tile (tenant 1) saturates the
       same port with bulk traffic. The figure is the difference of the two
       99th percentiles.
     - Isolation under the aggressor scenario

In ``registers`` the block's latency sum and maximum must not exceed the
figures measured at the port (plus 2 cycles per transaction for rounding),
because the block counts from its side of the clock crossing. The sum must be
at least one cycle per transaction and the maximum at least the mean.

Target figures
--------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Case
     - Target
   * - ``uniform_saturation_throughput``
     - ``figure_uniform``
     - at least 0.35 flits per node per cycle
   * - ``isolation_p99_delta``
     - ``figure_aggressor``
     - at most 16 cycles

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - INCR, WRAP and FIXED bursts, narrow and unaligned, 1 to 256 beats
     - ``random_traffic``
   * - A burst split into several chunks, a WRAP burst longer than 128 bytes
     - ``random_traffic``
   * - Partial write strobes
     - ``random_traffic``
   * - Both traffic classes on one ID
     - ``random_traffic``, ``firewall_read_held``
   * - DECERR read and write, kept in same-ID order
     - ``decode_error_order``
   * - SLVERR passed through from a subordinate
     - ``random_traffic``
   * - Firewall failure of a later write chunk, of the first write chunk, of a
       read chunk
     - ``firewall_write_midburst``, ``firewall_write_wstall``,
       ``firewall_read_held``
   * - Drain status set and cleared
     - ``firewall_read_held``
   * - EXOKAY and failed exclusive write, narrow initiator and target
     - ``exclusive_pairs``
   * - Each reset alone in mid-traffic, and an access in the first cycle after
       it
     - ``reset_noc_idle``, ``reset_noc_tiles_traffic``,
       ``reset_tile_initiator``, ``reset_tile_target``
   * - Target fenced and cleared
     - ``target_fence``
   * - Same-ID responses from two targets in reverse order
     - ``same_id_reverse_hbm``
   * - Error log overflow and clear, interrupt enables
     - ``decode_error_order``, ``registers``

Mutants
-------

``dv/mutants.tsv`` holds 30 one-line RTL faults, half in control logic, drawn
with ``shuf`` at a fixed seed by ``scripts/mutants.sh draw``. These are
deliberate test bugs, applied only to copies and never to the design. Each row
names the unit, the line, the old and new text, and the test that should catch
it. ``scripts/mutants.sh run [ROW...]`` copies the repository into
``build/mutants/<row>``, applies the row and runs its test, several rows at a
time (``MUTANT_JOBS``). A row whose line has moved is applied at the one line
with the same text nearest to its recorded number. A ``FAIL`` line, an
assertion stop or a testbench watchdog is a kill. A wall-clock time-out is not
a kill, and a copy whose Verilator build fails removes its row. Later draws
only add rows.

``make test`` runs ``test-mutants``, the rows of the units whose own tests
pass (clock crossing, width converter, both network interfaces and the register
block), and prints ``PASS mutant_<row>`` for a row that is killed or waived and
``FAIL mutant_<row>`` for one that survives. ``make mutants`` runs every row.

.. list-table::
   :header-rows: 1

   * - Rows
     - Result
   * - 1, 2, 13 to 15, 25, 31, 33 to 39, 41, 42, 44, 46, 48 to 53
     - killed by the test the row names, in every ``make test``
   * - 45
     - survived, waived as equivalent. It leaves the orphan bit of a write
       entry set when the entry is freed. The bit is read only together with
       the entry's valid bit and is cleared when the entry is allocated again,
       so no output can differ. No eqy proof was run.
   * - 47
     - survived, waived as equivalent. It adds a loop pass that reads the
       error grant one bit beyond its width, which reads as 0 and selects no
       event. An eqy run on the initiator interface did not finish its
       partitioning in 10 minutes and was stopped.
   * - 18, 30, 32, 40 (test-top)
     - not in ``make test``, see the known issues of the README.

The two waivers are written in the table as ``# waived`` lines with their
reasons, and ``scripts/mutants.sh`` reads them from there.

Not yet covered
---------------

The bypass corner cases of the requirements (two setup requests from different
distances with the farther one aged, a granted link left unused after an early
stop at a turn, a bypass cut short onto the last free landing slot) are not
visible at the ports. They belong to the router and mesh testbenches and the
proofs, and the top-level cases only exercise them as random traffic.

The hotspot share needs the QoS regulators, which are not built, so no hotspot
figure is printed. The ``hotspot`` pattern of the command line runs, but it
reports throughput and latency only. Regulator budgets are not in the model yet,
and no case holds a read back in an empty token bucket.

The zero-load latency is defined from the first setup cycle at the source
router to the write into the destination router's buffer, which the ports do
not show. It is measured by the mesh testbench, not here.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL. It runs
outside the per-landing tests. It rebuilds every unit testbench and the 2x2
harness of the default build into ``build/coverage`` with the testbench flags
plus ``--coverage-line --coverage-user``, runs every case at seed 1 with
``+verilator+rand+reset+2``, and merges the data files with
``verilator_coverage``. Only sources under ``rtl/`` are counted. The
testbenches, the checkers in ``dv/sva`` and the proof wrappers are left out.
The 6x6 mesh and harness builds are not run, because they take too long to
compile with coverage, so ``same_id_reverse_hbm`` and the figure cases do not
contribute. The minimum build is not run either.

Verilator places a line point on every procedural block and on every arm of
an ``if``, ``else if``, ``else`` and ``case`` item, including the implied
``else`` of an ``if`` that has none. Continuous assignments carry no point.
Code in a generate branch that no run elaborates, and code folded away as
constant, carries no point and is not in the count. The figures are per source
line, summed over every instance and testbench:

* A line counts as covered when any point on it was hit. The line figure is
  taken from the ``DA`` records of the merged lcov file
  (``verilator_coverage --write-info``).
* A branch arm counts as covered when its ``if``, ``elsif``, ``else`` or
  ``case`` point was hit. The branch figure is taken from the merged data file.

No line is excluded. The ``packages`` row holds package functions, and most
of them are evaluated only at elaboration to set parameters (the node table,
the group sizes and indices), so their bodies show as never run. They are kept
in the count.

The script also lists every SVA ``cover`` property with its hit count. The
cover points of the table above are carried by their harness cases, so a
cover point is reached when its case passes in the coverage run. Every 2x2 case
passed.

Results of ``make coverage`` (default build, seed 1). From an empty
``build/coverage`` the run took 6 minutes on 8 cores, nearly all of it
compilation, and a rerun with the builds in place took 9 seconds:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branch arms
   * - ``cdc``
     - 68 / 68 (100.0%)
     - 30 / 30 (100.0%)
   * - ``common``
     - 46 / 46 (100.0%)
     - 23 / 23 (100.0%)
   * - ``dwc``
     - 101 / 101 (100.0%)
     - 38 / 38 (100.0%)
   * - ``ni``
     - 1095 / 1097 (99.8%)
     - 369 / 373 (98.9%)
   * - ``packages``
     - 12 / 111 (10.8%)
     - 4 / 29 (13.8%)
   * - ``regs``
     - 220 / 220 (100.0%)
     - 102 / 102 (100.0%)
   * - ``router``
     - 188 / 195 (96.4%)
     - 63 / 64 (98.4%)
   * - ``top``
     - 26 / 26 (100.0%)
     - 11 / 11 (100.0%)
   * - Total
     - 1756 / 1864 (94.2%)
     - 640 / 670 (95.5%)

Outside the packages, the unhit lines are the node place table of the router
input unit (a function that only sets a local parameter), the ``default`` arm
of the initiator port state machine and the drop state of the target intake,
which no unit or 2x2 case enters. The two ``cover`` properties of the
asynchronous FIFO checker (``push_resumes`` and ``pop_restarts``) were both
hit.

Because the line point counts only procedural code, the figures are higher
than a count over every source line would be. Toggle and expression coverage
are not measured.
