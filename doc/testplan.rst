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
default build, or for the 2x2 mesh of the minimum build (``BUILD=min``), and
runs every case of those meshes at seed ``SEED``. ``make test-top-6x6-min``
builds and runs the 6x6 cases of the minimum build, which ``make test``
leaves out. Each case is a separate run of the harness binary, with random
initial state (``+verilator+rand+reset+2``) and assertions on. The target
prints one ``PASS top_<case>`` or ``FAIL top_<case>`` line per case and the
measured figures as ``FIGURE`` lines. The log of each case is in
``build/<build>/harness/<case>.log``.

Most cases run on the 2x2 mesh and take a few seconds each. Only the target
figures, the slow target and the two-port order case need the 6x6 mesh, and
the figure runs are kept to the cycles their targets need. The 6x6 cases
that configure regulators (``figure_hotspot``,
``figure_hotspot_no_escalation``, ``figure_hotspot_oversubscribed``,
``figure_hotspot_near_port`` and ``figure_aggressor_regulated``) do not run in
the minimum build. The 2x2 regulator cases run there on a build without
regulators. Building the 6x6 harness takes 13 to 19 minutes at two compile
jobs on a loaded machine.
Wall times of the 6x6 cases at seed 1 on the default build, two cases at a
time, on the committed RTL with regulators and bypass but without the intake
condition of the fence:

.. list-table::
   :header-rows: 1

   * - Case
     - Network cycles
     - Wall time
   * - ``figure_hotspot``
     - 20,000 measured, about 24,000 in all
     - 118 s
   * - ``figure_hotspot_no_escalation``
     - as above
     - 119 s
   * - ``figure_hotspot_oversubscribed``
     - 20,000 measured, about 23,000 in all
     - 93 s
   * - ``figure_hotspot_near_port``
     - 20,000 measured, about 24,000 in all
     - 93 s
   * - ``figure_aggressor``
     - about 27,000, most of it the drain of the aggressors' tables
     - 189 s
   * - ``figure_aggressor_regulated``
     - about 26,000
     - 145 s
   * - ``slow_target``
     - about 12,000
     - 61 s
   * - ``figure_uniform``
     - 3,000 measured, about 5,000 in all
     - 43 s
   * - ``same_id_reverse_hbm``
     - under 1,000
     - 3 s

``figure_hotspot_oversubscribed`` was timed on a later tree, beside
``figure_hotspot`` on a loaded machine. Run alone there, it took 104 s of wall
time and 89 s of processor time. ``figure_hotspot_near_port`` was timed on a
later tree again, three cases at a time.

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
       ``hotspot``. The hotspot runs the ``figure_hotspot`` setup for
       ``--cycles`` cycles and prints each initiator's share against its
       configured one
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
   * - ``--hbm-port N``
     - HBM port of the hotspot runs, 0 to 7 in the order of the node numbers
       (0 by default, node 6)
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
(one reservation per ID, cleared by an overlapping write of another ID). It can
answer chosen 4 KiB pages with SLVERR, take W beats only at a fixed interval,
or stop accepting altogether.

The reference model holds:

* the address map and the node table of the 2x2 and 6x6 builds,
* the chunk rules (INCR at 128-byte windows, long WRAP in wrap order, FIXED in
  groups of four beats, exclusive accesses whole),
* the firewall regions as programmed, with the time of every register write,
* the tenant and class threshold of every initiator,
* the periods in which a target is in reset, fenced or stopped,
* the exclusive monitor of every target,
* memory contents as a history of writes per byte,
* the regulator settings of every initiator and class, with the network cycle
  of every register write, and the bytes each completed transaction spent.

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
after an exclusive access was issued. On both sides a VALID driven by the
block must stay high with the same payload until its handshake, also while a
target is fenced. On both sides every READY and VALID
driven by the block must be low while the port's own reset is asserted, and
from five port cycles after a reset of the other side of its crossing. The
first two network cycles after power-on are exempt, because flops behind a
reset synchronizer that starts at 0 see no falling edge in simulation and
reset at their first clock edge.

Regulator budgets are checked at the end of every run. The ports do not show
when a packet enters the mesh, and ``wp_noc`` has no public signal of its
injection links, so the check uses the AXI handshakes. A chunk cannot enter
before its transaction's AR or AW handshake, and it has entered by the time
the last R beat or the B arrives. The bytes of the transactions whose
handshake and response both lie in a window of ``W`` network cycles have
therefore entered in that window. For every period in which a class is in
limit mode, and for every window in that period that opens at a handshake, the
scoreboard charges those bytes to a budget that starts at DEPTH and gains
RATE/16 bytes per cycle, and reports a mismatch when it falls below -128 bytes,
which is the limit of DEPTH + RATE * W / 16 + 128 bytes in the interface
specification. A period begins 8 cycles after the register write that starts
it. A transaction with an error response counts no bytes, because some of its
chunks may have been answered locally. A packet that entered in a window but
completed after it is not counted, so the check can miss an excess but never
reports a false one.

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
   * - ``reset_tile_edge``
     - 2x2
     - Each node's tile reset dropped a quarter, half or three quarters of a
       network cycle after an edge, under traffic. Until the next edge neither
       interface's ``tile_rst_sync_n``, the tile's VALID and READY as the
       interfaces see them, nor the width converter's resets may change. Then
       the reset completes and the tile rejoins the traffic.
     - Tile reset between two network edges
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
       registers of a node without an initiator, and all six regulator
       registers of every initiator (zero at reset, every field read back, zero
       without regulators). After traffic with decode errors, per-class completed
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
   * - ``regulator_modes``
     - 2x2
     - One initiator sends 128-byte bulk reads and writes to the HBM port and
       64-byte latency reads to the host, with 20% backpressure. It measures
       the free bulk rate, then sets limit mode (bulk RATE 64 and DEPTH 512,
       latency RATE 32 and DEPTH 0), rewrites the bulk setting to RATE 160 and
       DEPTH 128 in mid-traffic, sets RATE 0, then soft mode, then disables
       the bucket, for 2,500 cycles each. Each limited class must reach 80% of
       its RATE (or of the free rate if lower), the bulk class must complete
       nothing in the last 1,500 cycles at RATE 0 while the latency class keeps
       its rate, and soft mode and a disabled bucket must reach 80% of the free
       rate. The budget check covers the upper bound. In the minimum build
       every phase must reach 80% of the free rate and the registers read zero.
     - Regulator limit and soft mode, a setting rewritten in mid-traffic
   * - ``regulator_reset``
     - 2x2
     - Every initiator runs both classes under limit mode. The network and
       every tile are reset in mid-traffic, reads are presented from the first
       cycle after it, and all regulator registers are read from the first
       network cycle after it and must be zero. Bulk RATE 16 and DEPTH 2048 are
       then enabled. At least 1,536 bytes must complete in the first 400
       cycles, because ENABLE fills the bucket, and at least 0.8 bytes per
       cycle afterwards.
     - Regulators across a network reset, access in the first cycle after it
   * - ``regulator_same_id_order``
     - 2x2
     - With bulk RATE 16, DEPTH 256 and an escalation time of 1,000, the HBM
       subordinate stops accepting. A 256-byte write empties the bucket, then
       two 64-byte writes with one ID and address leave 300 cycles apart, the
       first below DEPTH/2 (urgency 1) and the second above it (urgency 2).
       Once the subordinate resumes, their B responses must keep AW order and
       a read must return the second write's data.
     - Same-ID order at a target that serves higher urgency first
   * - ``drain_status``
     - 2x2
     - DRAIN reads zero for every node after reset and with nothing in
       flight, including nodes without an initiator. One read of every
       initiator is then held 400 cycles at an HBM port under background
       traffic while a region is written. DRAIN must be set for each of those
       initiators until its held read completes and clear afterwards.
     - Drain status of the firewall
   * - ``target_stall_no_fence``
     - 2x2
     - STALL_LIMIT is 0 and the HBM subordinate stops accepting while every
       initiator queues 24 reads and writes of 128 bytes to it. For 2^20 plus
       30,000 network cycles, longer than the 20-bit fence counters can
       count, nothing may complete, FENCED must read 0 and ``irq_error`` must
       stay low. The subordinate then resumes and every request must complete
       with OKAY and the model's data. Default build only.
     - A stall limit of 0 disables the fence
   * - ``target_stall_full_rate``
     - 2x2
     - The HBM memory model accepts a W beat in every port cycle, keeps four
       reads open, answers oldest first and adds 2 to 8 port cycles of
       latency, so every answer ends within 72 port cycles. STALL_LIMIT is set to
       384 W-beat times plus 72 port cycles (684 network cycles with clock
       crossing, 456 without), above the minimum of the Stall limit values
       section for a subordinate that refuses no beat. Every initiator keeps 256-byte reads and 256-byte writes
       waiting for 10,000 network cycles, then 256-byte reads and 128-beat
       one-byte writes for 10,000 more. Every response must be OKAY with the
       model's data, FENCED must read 0, ``irq_error`` must stay low and the
       longest answer must stay within the bound. The case prints the peak
       request queue and the busiest response flit rate. The subordinate then
       stops, and ``irq_error`` must rise within the limit plus 6 cycles, the
       delay the Target fence section gives for the intake count (plus 5 port
       cycles with clock crossing), of the last transfer at its port.
     - A healthy target under its own load is never fenced
   * - ``fence_port_discard``
     - 2x2
     - At STALL_LIMIT 60 a compute initiator sends a 64-beat INCR burst of
       8-byte beats (four chunks) to a stopped subordinate, as a write to the
       HBM port and as a read and a write to the peripheral port. Once the
       fence has answered the burst with SLVERR, the subordinate takes
       whatever is offered. After the fence only the AR or AW presented at the
       port when it was set may complete there, only the W beat presented then
       may keep its strobes, every W burst must match its AW, and the
       initiator must get one response. The release is then swept from 5
       network cycles before to 6 after the fence. The fence cycle is the rise
       of ``irq_error`` less the 3 cycles of the delay table, and with clock
       crossing the port may see the fence up to 3 tile cycles later.
     - Target fence: writes discarded, complete bursts at the subordinate
   * - ``fence_periph_wide_traffic``
     - 2x2
     - The peripheral subordinate takes every AR, AW and W beat in the cycle
       it is offered, returns B and the first R beat one cycle later and sends
       R without gaps. At STALL_LIMIT 150 both wide initiators keep 48 INCR
       bursts of one to four 32-byte beats in flight to it, 2,000 in all, with
       30% writes and 70% in the latency class. FENCED must stay 0,
       ``irq_error`` low and every response OKAY.
     - Stall limit values: a subordinate with E of zero is never fenced
   * - ``fence_limit_from_zero``
     - 2x2
     - With STALL_LIMIT 0 every initiator loads the three wide targets, whose
       subordinates answer within six cycles and refuse half of what is
       offered. STALL_LIMIT is then written twelve times with a value from
       4,096 to 0xFFFFF (0xA5796 first), each kept for 400 cycles and followed
       by 400 cycles at 0. No target may be fenced and ``irq_error`` must stay
       low, because no count can reach the limit in 400 cycles.
     - A stall limit of 0 disables both counts
   * - ``fence_clear_race``
     - 2x2
     - At STALL_LIMIT 40 the HBM subordinate holds one read until the
       no-progress count trips. Software writes 1 to the FENCED bit at every
       network cycle from 8 before to 8 after the trip, which a first trial
       measures, and the subordinate answers right after the write. 40 cycles
       later either FENCED reads 1, ``irq_error`` is high and a new read is
       answered with SLVERR, or FENCED reads 0, ``irq_error`` is low and the
       new read reaches the subordinate.
     - FENCED clear and fence trip in one order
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
   * - ``figure_aggressor_regulated``
     - 6x6
     - The aggressor scenario with regulators. Every bulk aggressor has bulk
       RATE 17 and DEPTH 256 and keeps up to 16 transactions in flight, so the
       22 rates sum to 1.1 times the port's data rate. The compute tile next to the victim, away from the port, is a
       third tenant that sends latency-class reads and writes to the port as
       fast as its latency bucket allows (RATE 32, DEPTH 128). The victim has
       latency RATE 256 and DEPTH 1024. The same 16-cycle target applies.
       Default build only.
     - Isolation with regulators, a latency-class aggressor held by its bucket
   * - ``figure_hotspot``
     - 6x6
     - The 24 compute initiators read 128-byte bursts from HBM port 0 (node
       6), or the port that ``--hbm-port`` names, up to 24 each in flight, with
       10% backpressure on AR and R. Tenants 1, 2 and 3 take turns in compute
       order with bulk RATE 22, 15 and 8 (DEPTH 256, limit mode, escalation
       time 32). The rates sum to 360 bytes per 16 cycles, 22.5 bytes per
       cycle, against a port data rate of 21.3
       (one 256-bit beat per tile cycle, and 2 tile cycles per 3 network
       cycles). After 500 cycles of warm-up, the bytes each initiator
       completes in 20,000 cycles must be within 10% of its configured share.
       Default build only.
     - Hotspot share
   * - ``figure_hotspot_no_escalation``
     - 6x6
     - ``figure_hotspot`` with an escalation time of 0. Default build only.
     - Hotspot share without urgency escalation
   * - ``figure_hotspot_oversubscribed``
     - 6x6
     - ``figure_hotspot`` at a mix whose rates exceed the port's. Each
       initiator keeps 16 reads of 128 bytes queued or in flight, with no
       backpressure on AR or R, and the subordinate answers every read in 8
       tile cycles. Tenants 1, 2 and 3 take turns with bulk RATE 9, 18 and 27
       (DEPTH 1,024, limit mode, escalation time 32), so the rates sum to 432
       bytes per 16 cycles, 27 bytes per cycle or 1.27 times the port's data
       rate. The same 10% target applies over 20,000 cycles. Default build
       only. At port 0 it fails at about 33%, because the RATE 9 initiators
       receive their whole rate and the shortfall falls on the others.
     - Hotspot share with the port oversubscribed
   * - ``figure_hotspot_near_port``
     - 6x6
     - ``figure_hotspot_oversubscribed`` with bulk RATE 7, 15 and 22 (DEPTH
       1,024), so the rates sum to 352 bytes per 16 cycles, 22 bytes per cycle
       or 1.03 times the port's data rate. Bytes are counted after 1,000 cycles
       of warm-up. The same 10% target applies over 20,000 cycles. Default
       build only. At port 0 it fails at about 15% at seed 1, because the
       RATE 7 initiators receive their whole rate and one RATE 22 initiator
       receives about 83% of its rate.
     - Hotspot share with the port just oversubscribed
   * - ``slow_target``
     - 6x6
     - Tenant A at node (1,2) streams 128-byte bulk writes, up to 32 in
       flight, to its own compute tile at (4,2), whose subordinate accepts one
       W beat every 100 tile cycles. Tenant B at (2,2) keeps 4 bulk reads and
       writes of 128 bytes in flight to the HBM port at (5,2), so its requests
       share A's links and VC from (2,2) to (4,2). B runs 2,500 cycles alone,
       then 6,000 beside A. STALL_LIMIT is 300. With clock crossing a write
       takes 600 cycles at the subordinate, so a head of A that waits behind
       it is held in nearly every cycle and its intake count passes the
       limit, while the W beats every 150 cycles keep the no-progress count
       from reaching it.
       Each fence is cleared 500 cycles after it is seen. No transaction of B
       may take longer than its unloaded maximum plus 4 times STALL_LIMIT
       plus 256 cycles, and the HBM port must never be fenced. This limit is
       the figure's target. The case also prints the bound that the
       specification gives (Slow-target bound).
     - Intake condition of the target fence, the wait bound beside a slow
       target, no fence of a healthy target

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
   * - ``isolation_p99_delta_regulated``
     - ``figure_aggressor_regulated``
     - at most 16 cycles
   * - ``hotspot_share_error``
     - ``figure_hotspot``
     - at most 10% from every configured share
   * - ``hotspot_share_error_no_escalation``
     - ``figure_hotspot_no_escalation``
     - at most 10% from every configured share
   * - ``hotspot_share_error_oversubscribed``
     - ``figure_hotspot_oversubscribed``
     - at most 10% from every configured share
   * - ``hotspot_share_error_near_port``
     - ``figure_hotspot_near_port``
     - at most 10% from every configured share
   * - ``slow_target_b_latency_max``
     - ``slow_target``
     - at most B's unloaded maximum plus 1,456 cycles

``slow_target`` also prints B's 99th percentile and throughput beside the
slow target and alone, and the number of fences, without a target. The error
of a share is ``|measured / configured - 1|``, where the measured share is an
initiator's completed bytes over the total of the 24.

Slow-target bound
~~~~~~~~~~~~~~~~~

A request of B waits beside the slow target at three shared resources: the
credits of the bulk request VC from (2,2) to (4,2), which A's packets hold
until the target's intake takes them, the intake itself, and the bulk
response VC from (4,2) to (2,2), where B's responses meet A's. The limit of
``slow_target`` allows four packets of A at the stall limit each and 256
cycles of drain. It does not follow from the specification, because the
intake count falls in every cycle in which the subordinate moves, and
because B's head can lose many claims at router (2,2) before it is aged. The
case therefore prints, in its ``slow_target: derived bound`` line, the bound
that the specification does give, computed from its own settings. It is B's
unloaded maximum plus the terms below, with their values in the default
build.

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Given by
   * - Intake wait of one head of A while the target is not fenced: the stall
       limit ``S`` plus twice its cycles of progress ``M``
     - 316
     - Interface specification, Target fence
   * - ``M``: the W beats of the write whose last beat frees a write slot of
       the class (4), the AWs of the two writes in the slots (2), and the B
       responses that the subordinate returns in the wait, at one write per
       four W beats of 150 network cycles (2 for a wait under 600 cycles)
     - 8
     - Interface specification, Stall limit values (two write slots per
       class, freed by the last W beat), and the W interval of the case
   * - Transfer of the head and four data flits through the intake, at one
       flit per cycle
     - 5
     - Microarchitecture specification, Packets and Node attachment
   * - A's packets on the path ahead of B's head when it reaches the front of
       its VC at (2,2): one at the intake and three in the VC buffers and
       landing slots of (3,2) and (4,2)
     - 4
     - Microarchitecture specification, Links and credits
   * - A's packets that pass a waiting head of B at (2,2): ``T(c) + 6``
       claims for each of B's four requests, with the bulk ``AGING``
       threshold of 128
     - 536
     - Router design, Head-of-line bound (Lost claims), and the starvation
       limits of this plan
   * - For a head whose count trips the fence, the tripping cycle and the
       delay until SLVERR answers start
     - 1 + 3
     - Interface specification, Target fence (delay table)
   * - Lost cycles of B's response head at (4,2), where A's responses join:
       ``T(c) + 1`` before aging and ``C + 1`` windows of ``T(c) + 43``
     - 984
     - Router design, Head-of-line bound

With 540 packets of at most 325 cycles each, the terms add up to 176,484
cycles (176,374 in the minimum build, where a W beat takes 100 cycles and a
window ``T(c) + 21``). The bound rests on three assumptions that the
specification does not state. Each B response is counted as one cycle of
progress, which holds only while BREADY is high. No cycle of a head's wait
is counted as having no work at the subordinate, because A keeps writes
outstanding at it throughout. Waits of B's response for a credit are not
counted, because the router design bounds only lost eligible cycles and every
response ahead of it sinks at its initiator (Interface specification,
Flow-control guarantees).

The limit is more than a hundred times tighter than the bound, and almost
all of the difference is the claims at (2,2), which the specification bounds
only through the aging threshold. The case checks the limit and prints the
bound.

Cover points
------------

``make coverage`` checks every row of the table below. A row is reached when
each SVA ``cover`` property that stands for it was hit and each case named for
it passed, both in the runs of ``make test`` that ``make coverage`` reads. An
unreached row fails the target. The properties are bound into the initiator
and target interfaces, the regulators, the register block, the router and the
clock-crossing FIFOs, so the unit and mesh testbenches count as well as the
harness. They observe the AXI ports of both interfaces (burst kind, size,
alignment, length, strobes, response codes, AxQOS), the error events, the
drain status, the fence state, the regulator settings while a packet is
offered, the error log, the interrupt, the FIFO resets and pointers, and the
setup requests, landings, credits, hints and candidates of every router.
``cov/cover_points.tsv`` maps each row to its properties and cases.

Where the ports or the router show only part of a row (same-ID order, which
write chunk the firewall stopped, a failed exclusive write, the issue order of
same-ID requests), the row also needs its case. The reverse-order row is
checked with the initiator unit case ``ni_init_same_id_reverse``. The 6x6 case
``same_id_reverse_hbm`` now runs instrumented as well and is its evidence at
the top level, although ``cov/cover_points.tsv`` names only the unit case. The
intake-fence row needs its cover property alone, and the unused grant at a
turn is checked with ``corner_unused_grant_cut`` on the 4x2 mesh.

Every corner case of the requirements and every high-severity finding of the
design review document has a row. The timing findings R9, S6 and P1 share one
row, the landing of a flit that crossed the hop limit of links in one cycle,
which is the path their timing runs measure. The timing itself is not a
coverage matter.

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
   * - Target fenced and cleared, the stalled subordinate of review S3
     - ``target_fence``
   * - Target fenced by the intake condition while it still makes progress
     - ``slow_target``
   * - Regulator in limit mode, DEPTH 0, RATE 0, soft mode, disabled, and a
       setting rewritten in mid-traffic
     - ``regulator_modes``
   * - Regulator bucket filled by ENABLE after a network reset
     - ``regulator_reset``
   * - Same-ID reads to two HBM ports that return in reverse order
     - ``same_id_reverse_hbm``, ``ni_init_same_id_reverse``
   * - Error log overflow and clear, interrupt enables
     - ``decode_error_order``, ``registers``
   * - Two setup requests from different distances, the farther one aged and
       carried on the link
     - ``corner_farther_aged`` (mesh testbench)
   * - A bypass cut short onto the last free landing slot, which leaves its
       VC full
     - ``corner_cut_last_slot`` (mesh testbench)
   * - A granted link left unused because the flit stopped early, the flit's
       planned stop being its turn
     - ``corner_unused_grant_cut`` (mesh testbench, 4x2)
   * - A firewall violation in the middle of a write burst, after an earlier
       chunk of the same ID was sent (review R6)
     - ``firewall_write_midburst``
   * - Review R1: the last credit of an output VC spent, and the candidate for
       it in the next setup cycle refused
     - ``router_last_credit``
   * - Review R2: a body flit cut short at a router its head passed
     - ``r2_body_cut``
   * - Review R3: one VC carrying a flit on a mesh link in eight cycles in a
       row
     - ``chain_stream``, ``router_stream``
   * - Review R4: a non-aged bulk front flit kept out of allocation by a
       latency hint
     - ``ce_lost_upstream`` (1x6 row)
   * - Review R5: a tile reset with a request held by its regulator, and with
       an accepted write whose W beats have not started
     - ``ni_init_tile_reset``, ``ni_init_reg_tile_reset``,
       ``reset_tile_initiator``
   * - Review R7: one side of a crossing FIFO reset alone after its pointer
       has moved, for either side
     - ``reset_noc_idle``, ``reset_noc_tiles_traffic``
   * - Reviews R9, S6 and P1: a flit landing the hop limit of links from its
       source router in one cycle
     - ``row_random`` (1x6 row at hop limit 3)
   * - Review S1: a top request that reached its router and cannot pass, with
       the local winner below it not promoted and the link idle
     - ``ce_naive_promotion``
   * - Review S2: a reset of one FIFO side while the other side runs
     - ``fifo_stale_pointer_push_reset``, ``fifo_stale_pointer_pop_reset``
   * - Review S4: an access refused by the firewall while no region is
       enabled
     - ``reset_noc_idle``
   * - Review S5: a latency-class read issued, with AxQOS bit 3, while a bulk
       request waits
     - ``ni_targ_isolation``
   * - Review T1: same-ID requests of rising urgency issued in arrival order
     - ``ni_targ_urgency``, ``regulator_same_id_order``
   * - Review T2: time in the mesh not counted by the fence
     - ``ni_targ_fence_age``, ``ni_targ_fence_age_limit``
   * - Review T3: a W beat with zero strobes issued after the fence
     - ``ni_targ_fence_wstall``
   * - Review T4: a bulk flit aged in the cycle after a hint kept it out
     - ``ce_lost_upstream`` (1x6 row)
   * - Review P2: a passing flit taking the last credit, and the local
       candidate for it refused in the next setup cycle
     - ``pipe_credit_taken``, ``pipe_vc_taken``
   * - Review P3: a body flit cut short where its head passed, with the head
       turning further on
     - ``pipe_body_turn``
   * - The router's wait counter and both fence counters of the target
       interface held at their largest value
     - ``router_aged_saturate``, ``target_stall_no_fence``
   * - A non-zero stall limit written while a head waits or the subordinate
       is stopped at a limit of 0
     - ``ni_targ_fence_limit_zero``
   * - A subordinate behind the width converter that takes every 64-bit beat
       at once under sustained 32-byte traffic
     - ``ni_targ_fence_dwc_rate``

Unit testbenches
----------------

The network interfaces, the regulator, the width converter, the clock
crossings, the register block and the RAM wrappers have testbenches of their
own, run by ``make test`` on the default build (the register block on both).
Each case prints ``PASS`` or ``FAIL`` with its name, behind the prefix of its
target where the table gives one.

.. list-table::
   :header-rows: 1

   * - Target
     - Cases
     - Described in
   * - ``test-ni_init`` (``ni_init_``)
     - ``random``, ``same_id_reverse``, ``tables_full``, ``throughput``,
       ``write_table_full``, ``bursts``, ``decode_err``, ``fw_write``,
       ``fw_read_held``, ``tile_reset``, ``tile_reset_orphan``, ``reg_limit``,
       ``reg_soft``, ``reg_rate_zero``, ``reg_large``, ``reg_settings``,
       ``reg_tile_reset``, ``reg_escalate``
     - Initiator network interface, Testbench
   * - ``test-ni_targ`` (``ni_targ_``)
     - ``random``, ``exclusive``, ``fence``, ``tile_reset``, ``first_cycle``,
       ``stream``, ``isolation``, ``fence_stall``, ``fence_age``,
       ``fence_age_limit``, ``fence_clear``, ``fence_wstall``,
       ``fence_clear_wstall``, ``urgency``, ``fence_late``,
       ``tile_reset_last``, ``fence_limit_zero``, ``fence_dwc_rate``,
       ``tile_reset_same_id``, ``tile_reset_read_answer``,
       ``fence_read_answer``
     - Target network interface, Unit testbench
   * - ``test-qos`` (``qos_``)
     - ``rate_zero``, ``rate_max``, ``depth_zero``, ``depth_max``,
       ``big_packet``, ``rewrite``, ``enable``, ``escalate``, ``classes``,
       ``reset``, ``first_cycle``, ``random``
     - the table below
   * - ``test-dwc``
     - ``dwc_up_write``, ``dwc_up_read``, ``dwc_down_write``,
       ``dwc_down_read``, ``dwc_reset_midtraffic``
     - the paragraph below
   * - ``test-ram``
     - ``ram_behavioural``, ``ram_asap7``
     - Synthesis and timing, RAM wrappers
   * - ``test-cdc``
     - the sequences of the FIFO and port crossing testbenches, among them
       ``fifo_stale_pointer_push_reset`` and ``fifo_stale_pointer_pop_reset``
     - Clock crossing and reset handshake
   * - ``test-regs``
     - the sequence of the register block testbench, among them
       ``regs_reset_values``
     - \-

The regulator testbench drives the regulators of one initiator
(``wp_qos_reg``) with offered packets and register settings, and compares the
pass and urgency of both classes with a cycle model of the buckets.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``rate_zero``
     - both buckets drained at RATE 0 with a random DEPTH
   * - ``rate_max``
     - the largest RATE, with DEPTH 0 and with random depths
   * - ``depth_zero``
     - DEPTH 0 keeps the configured rate
   * - ``depth_max``
     - the deepest bucket drained through DEPTH/2
   * - ``big_packet``
     - packets larger than DEPTH
   * - ``rewrite``
     - settings and mode rewritten in mid-traffic
   * - ``enable``
     - ENABLE toggled in mid-traffic
   * - ``escalate``
     - urgency escalation while the mesh holds packets back
   * - ``classes``
     - one class's settings change often while the other runs steady
   * - ``reset``
     - resets in mid-traffic
   * - ``first_cycle``
     - a held bucket is full again in the first cycle after a reset
   * - ``random``
     - 80,000 cycles of random settings, enables, dropped packets and resets

The width converter testbench runs one sequence of rounds in both directions.
The upsizing path takes random bursts of up to 16 beats of at most 8 bytes
from a 64-bit manager to a 256-bit subordinate model, and the downsizing path
takes random chunks of at most 128 bytes, as the target interface issues them,
to a 64-bit subordinate model. Rounds alternate full throughput with heavy
backpressure, and the memories are compared after every round. The round
before the last is cut short by a reset, and the last must run clean. Each of
the five cases is the verdict of one part of that sequence.

Router and mesh testbenches
---------------------------

The router and the mesh have testbenches of their own, written from the
microarchitecture specification (Links and credits, Router pipeline, Bypass
control) and the router design document. ``make test-router`` drives one
router at (2,2) of a 6x6 mesh and plays its neighbours and its node.
``make test-mesh`` builds ``wp_mesh`` in the sizes of the table below, attaches
a node model to every local port and reads the link, credit, token and
setup-request ports of every router. The router checker is bound into every
router in both. Each case prints ``PASS`` or ``FAIL`` with its name, a
``_1x6_h3`` suffix on the 1x6 row at hop limit 3, and its log is in
``build/<build>/router`` or ``build/<build>/mesh/<variant>``.

The mesh testbench rebuilds every input buffer, the credits and landing tokens
that every router holds and the owner of every output VC from the ports, and
checks in every cycle:

* A setup request names the front flit of an input VC of its router, routed to
  that output, in or after the flit's first setup cycle. That is the cycle
  after its write for a flit that lands on a mesh input, and with a hop limit
  above one the second cycle after its write for a flit from the node.
* The request carries the packet's urgency, a head's destination in ``dst_x``
  and ``dst_y``, and ``hops`` of 1 or the distance to the planned stop.
* A request is sent only with a credit (``hops`` of 1) or the landing token of
  the next router (``hops`` above 1), by a head only for a free output VC and
  by a body flit only for the VC its packet holds.
* Every flit on a link is the top-ranked request for that link in the cycle
  before, with the same VC, head and tail bits, urgency and destination, and
  it follows XY routing.
* A router sends the flit of its own top-ranked request unless the request
  fails the grant check on the registered state of its setup cycle (credit or
  landing token as its ``hops`` need, output VC), and then it is withheld and
  its link carries nothing.
* No flit arrives at a full buffer or a taken landing slot, every freed slot
  returns a credit or refills the landing slot, and every packet stays
  contiguous per VC.
* No landing token comes straight back while the landing slot of that input
  VC is in use, because the sender then holds no token and a return would be
  a second one.

The pipeline for the network clock (Router design, Pipeline for the network
clock) still qualifies a request in its setup cycle, from the registered state
and the returns of that cycle, so these checks hold for both pipelines. The
router as built never withholds a request.

The router testbench checks the same request rules against its own model and
sends the requests of its upstream neighbours with urgency and destination,
and random destination bits with a body flit.

.. list-table::
   :header-rows: 1

   * - Case
     - Mesh
     - Expected outcome
   * - ``router_random``
     - one router
     - Every input VC saturates the local output, then random traffic with
       random backpressure. Every flit leaves once, in order per input VC, on
       its XY output. No head-of-line run exceeds the bound of the router
       design document.
   * - ``router_last_credit``
     - one router
     - With one credit left, two flits in one or in consecutive setup cycles:
       exactly one leaves, and one more after one credit returns.
   * - ``router_reset``
     - one router
     - Reset is asserted four times in mid-traffic, each time inside a cycle
       in which a granted flit leaves the router. No flit, setup request,
       hint, credit or token leaves during reset or in the first cycle after
       it, and the traffic offered from that cycle on leaves once and in
       order.
   * - ``router_urgency``
     - one router
     - A head of higher urgency beats the winner of two rounds of equal
       urgency. A flit from the node is written one cycle before its
       competitor, so both meet in their first setup cycle, and its earlier
       injection time then decides the equal rounds.
   * - ``router_landing``
     - one router
     - On an idle router a landing flit leaves 2 cycles after its write, and
       a flit from the node 3 cycles after (2 at hop limit 1). A flit
       announced from two routers upstream that never arrives leaves no
       request, flit or credit, and a flit of the same VC after it still
       leaves in 2 cycles.
   * - ``router_head_bound``
     - one router
     - Every input VC that can reach the north output keeps it busy with
       aging thresholds of 1 and 2. No flit loses more than ``T(c) + 43``
       eligible cycles in a row (``T(c) + 21`` at hop limit 1), and aged
       requests occur.
   * - ``router_stream``
     - one router
     - A stream on each input VC of an idle router, from an upstream that
       spends every credit in the cycle it returns, leaves at one flit per
       cycle on three credits (four at hop limit 1).
   * - ``router_aged_clear``
     - one router
     - With aging thresholds of 4 and 8, every input VC streams alone and no
       setup request carries the aged bit. A head held losing to a stream of
       a higher rank on its output is granted after exactly ``T(c) + 2`` lost
       cycles with an aged request (``T(c) + 1`` at hop limit 1), and no
       request is aged before ``T(c) + 1`` losses.
   * - ``router_claim_stream``
     - one router
     - Two-flit packets from every distance that can pass the router (1 to 3
       at hop limit 4, 1 to 2 at hop limit 3) stream on the output VC of a
       head from the node, each head one idle cycle after the previous tail.
       The head loses at most ``T(c) + 1`` claims before it is aged and none
       after, and no stream head passes while it is aged.
   * - ``router_single_flit_pass``
     - one router
     - The same with single-flit packets, requested in exactly the cycles in
       which a credit of the output VC comes back one at a time. The head
       must age in at least one of two phases per VC and then loses no claim.
   * - ``router_aged_saturate``
     - one router
     - With a bulk aging threshold of 1,023, the largest the field holds, a
       head on each bulk VC loses to a latency stream on its output for longer
       than its wait counter can count. It is granted after exactly
       ``T(c) + 2`` lost cycles (``T(c) + 1`` at hop limit 1) with an aged
       request, as with a small threshold.
   * - ``router_time_wrap``
     - one router
     - Three bulk heads of equal urgency wait on three inputs (south, west
       and east, or west, east and local) for the north output with
       injection times 0, 21,846 and 43,691, so each is earlier than the next
       modulo 2\ :sup:`16` and the last is earlier than the first. The north
       credits of the VC then return one per cycle. The first head leaves
       within 6 cycles of the release and each next one within 3 cycles of
       the one before, and none is aged (bulk threshold 40). The case runs on
       VC 2 and VC 3 with every rotation of the times.
   * - ``router_owner_same_cycle``
     - one router
     - A head from the node waits for the east VC held by a packet from the
       west input, on every VC. When the tail is granted, the head is
       granted in the next setup cycle and leaves one cycle after the tail.
       When the tail has no credit and only a due return, which the
       testbench holds back, the head gets a credit in the cycle after and
       must not be sent. With a hop limit above one, a two-flit packet from
       every distance that can pass the router claims the VC in the head's
       allocation cycle. A two-flit packet from the node that waits with no
       credit due is sent on a return of its setup cycle and claims the VC,
       while a head of higher urgency lands from the west and gets a credit
       in its own setup cycle. No waiting head may leave before the tail of
       the packet that holds the VC. The case fails when a trial misses its
       scenario.
   * - ``router_land_urgency``
     - one router
     - Two heads of one class land in the same cycle from two mesh inputs
       (south and west, east and west, north and east, north and south), on
       one VC or on the two VCs of the class, with urgencies 0 and 3, 1 and
       2, 2 and 3 or 0 and 1, each way round. Neither has a known order, and
       the head of higher urgency leaves first in every one of the 128
       pairs.
   * - ``router_order_changed``
     - one router
     - Three single-flit heads wait for the north credits of one VC: P with
       urgency 1 and Q behind it on the west input, and K on the south, east
       or local input. Q and K have urgency 0, and Q was injected 100 cycles
       before K. The credits then return one per cycle. P leaves first, and
       K leaves before Q, because in the cycle after P's grant the west VC
       offers another packet and ranks after every VC whose order is known.
       With a hop limit above one, K also leaves before a head with an
       earlier time that lands in the cycle before the first credit returns.
       The case runs on every VC. The router before the pipeline for the
       network clock compares injection times in allocation, sends Q before
       K and fails the case.
   * - ``router_aged_pass_returns``
     - one router
     - The set-up of ``router_claim_stream``, with the east credits of the VC
       returned one at a time every 2 or 3 cycles, in every phase, and each
       stream flit requested only in a cycle in which a credit returns. It
       runs on VC 0 and VC 2 from every distance that can pass. No stream
       head passes while the head from the node is aged, the head keeps the
       head-of-line bound and the claim limit, and it ages in at least one
       trial per VC and distance.
   * - ``row_random``, ``mesh_2x2_random``, ``mesh_6x6_random``
     - 1x4, 1x6 at hop limit 3, 2x2, 6x6
     - Random traffic with random ejection backpressure. All checks above.
   * - ``mesh_2x2_reset``
     - 2x2
     - Reset is asserted four times in mid-traffic, each time inside a cycle
       in which a flit crosses a link. No router sends a flit, setup request,
       hint, credit or token during reset or in the first cycle after it,
       and the traffic offered from that cycle on is delivered once and in
       order.
   * - ``chain_stream``
     - 1x4
     - One VC streams from node 0 to node 3 on three credits at 1.000 flit
       per cycle (``row_stream_flits_per_cycle``).
   * - ``zero_load_6x6``
     - 6x6
     - One flit from (0,0) to (5,5) is written at (5,5) at most 8 cycles
       after the source router writes it from the node, 20 at hop limit 1
       (``zero_load_corner_to_corner``). Both builds count from that write,
       which the testbench sees on the local input. The default build takes
       9 cycles and fails the case.
   * - ``corner_farther_aged``, ``corner_cut_last_slot``,
       ``corner_unused_grant_turn``
     - 1x4, 6x6
     - The bypass corner cases of the requirements are reached.
   * - ``corner_unused_grant_cut``
     - 4x2
     - Router 0 sends single flits to node 1, whose ejection is slow, and to
       the last node of row 1. Flits for row 1 are cut short at router 1
       behind those for node 1, while router 2 has granted them its east link
       toward router 3, where they turn. The case fails when no such grant is
       left unused.
   * - ``s1_top_stopped_local``, ``r2_body_cut``
     - 6x6, 1x4
     - Cases of the design review are reached.
   * - ``ce_naive_promotion``, ``ce_aged_local_stop``, ``ce_token_twice``
     - 1x4, 6x6
     - The counterexamples of the bypass model are reached (Murphi models
       document, Counterexamples).
   * - ``ce_lost_upstream``
     - 6x6, 1x6 at hop limit 3
     - Router 0 sends a burst of latency flits to router 3 while routers 1 and
       2 each get a bulk flit in the same cycle. The hints of the burst keep
       both bulk flits out of allocation, so they become aged candidates in
       the same setup cycle. Router 2's flit, which stops at router 3, takes
       router 2's link from router 1's flit for router 4, which still ranks
       above router 3's own latency request. Router 3 leaves its link idle.
       The bulk flits are written 0 to 7 cycles into the burst, four rounds
       each.
   * - ``pipe_credit_taken``
     - 1x4
     - A passing flit takes the last credit that allocation counted for a
       flit of router 1's node in the cycle before that flit's setup. The
       flit sends no request until a credit returns. Node 2 stops ejecting
       one VC while 4 to 6 single flits from router 0 fill the path, then
       packets of 1 to 3 flits from router 0 and node 1 meet at router 1, the
       second 1 cycle before to 2 cycles after the first, on every VC.
   * - ``pipe_vc_taken``
     - 1x4
     - A passing head claims the output VC that allocation saw free for a
       head of router 1's node. The head sends no request until the other
       packet's tail has gone.
   * - ``pipe_forecast_lock``
     - 1x4
     - Packets of router 0 and node 1 for router 2 meet while router 1 has
       one east credit. A passing head claims router 1's east VC in the cycle
       router 1 allocates its own head, and the passing body flit is cut
       short at router 1. Both packets are delivered once node 2 ejects
       again. The stimulus is that of ``pipe_credit_taken`` with 3 to 6
       filling flits and packets of 2 to 5 flits.
   * - ``pipe_tail_outranked``
     - 1x4
     - A bulk tail of router 1's node is outranked by an aged passing latency
       request while a head of another packet, cut short at router 1, waits
       for the same output VC. The head sends no request before the tail has
       gone.
   * - ``pipe_landing_missing``
     - 1x4
     - Router 2 expects a flit from router 0 at an empty VC that router 1 cut
       short. Router 2 sends no request and no flit for it.
   * - ``pipe_body_turn``
     - 4x2
     - A head from (0,0) to (2,1) passes (1,0) on the last credit of (2,0)
       and its body flit is cut short at (1,0). The body flit turns north at
       (2,0) behind its head. The case runs on every VC with 6 to 9 filling
       flits and packets of 2 to 5 flits.
   * - ``pipe_class_pending``
     - 2x2
     - Node 0 streams single latency flits to node 3 on three credits, and
       node 1 keeps non-aged bulk flits for node 3 with credits. Over 240
       cycles every north cycle of router 1 carries the stream and no bulk
       flit (``class_pending_latency_share`` of 1.000).
   * - ``mesh_pass_stream_starve``
     - 1x4 at hop limits 4 and 1, 1x6 at hop limit 3
     - Node 0 streams 5-flit packets to the last node of the row on one VC,
       through router 1, and node 1 injects one packet to the same node on
       the same VC. The case runs on VC 0 and VC 2, with a victim of 1 and
       of 5 flits injected at 4 offsets into a stream packet, and with 0, 1
       and 2 idle cycles between stream packets. The victim is delivered
       within the starvation limits below.
   * - ``mesh_pass_single_starve``
     - 1x4 at hop limits 4 and 1, 1x6 at hop limit 3
     - The same with a stream of single-flit packets.
   * - ``mesh_pass_two_stream_starve``
     - 1x4 at hop limits 4 and 1, 1x6 at hop limit 3
     - Nodes 0 and 1 stream 5-flit packets through router 2, whose node
       injects the victim. The gaps between stream packets are 0, 6 and 7
       cycles, so the merged stream leaves an idle cycle now and then.
   * - ``mesh_stream_random_bound``
     - 1x4 at hop limits 4 and 1, 1x6 at hop limit 3
     - Six phases of 500 cycles. In each, 2 to ``NUM_NODES / 2 + 1`` random
       nodes stream on one or two shared VCs to random destinations, back to
       back or with 1 or 2 idle cycles between packets. Random nodes add one
       packet on the same VCs every 12 cycles on average, and the aging
       thresholds are drawn from 0 to 8 and 0 to 12. Every packet is
       delivered exactly once and within its bound, and every waiting head
       stays within the starvation limits.
   * - ``pipe_aged_due_token``
     - 1x4
     - Node 1 stops ejecting VC 2 until a flit from router 0 waits at router
       1, so a two-flit packet K0, K from node 0 to node 3 stops at router 1
       behind it. Node 1's head H for node 3, written as ejection resumes,
       loses a cycle to K0 with an aging threshold of 0 and waits, aged, for
       VC 2. Node 2 sends to node 3 at 30 to 100 percent, so its own flits
       cut K short at router 2, in some trials after K0 passed it. The
       testbench counts H's lost eligible cycles from its own credit, token
       and output VC models, and H loses at most ``T(c) + 43`` in a row.
   * - ``pipe_handback_stream``
     - 1x4
     - Nodes 1 and 3 stop ejecting one VC, so a flit waits at router 1's west
       input and router 2 keeps one east credit. A flit from node 0 to node
       3 passes router 2 on that credit and is stopped at router 1, and
       router 2 hands the credit back. A stream from node 2 to node 3 on the
       same VC then starts at once and carries 200 flits in 200 cycles after
       30 cycles of warm-up, and every flit is delivered once. The case runs
       twice on VC 1 and twice on VC 2.
   * - ``pipe_credit_setup``
     - 1x4, 1x6 at hop limit 3
     - A credit taken between qualification and setup. Node 2 stops ejecting
       one VC while single flits from router 0 leave router 1 one or two east
       credits, and a flit from node 1 to node 3 is cut short at router 2,
       so router 1's landing token stays lent. A flit from router 0 to node 2
       and one from node 1 to node 3 then meet at router 1, the second 2
       cycles before to 2 cycles after the first, 6, 10 or 14 cycles after
       the cut. The local flit can go only one hop, on a credit, and the
       passing flit takes router 1's last credit at the end of the local
       flit's allocation cycle. The local flit must send no request in its
       setup cycle unless a credit returns in it, and every flit is
       delivered once and in order. The case runs on every VC.
   * - ``pipe_due_token_cut``
     - 1x4, 1x6 at hop limit 3
     - A due token whose flit was cut short at the next router, the trace of
       planted fault B4 of the bypass model (Murphi models document,
       Counterexamples). Node 2 stops ejecting while flits from router 0 or
       node 1 fill router 2's west VC to two or three flits. Node 1 then
       sends B and C to node 3, 0 to 2 cycles apart. Router 2 cuts B short
       onto its landing slot, the last free slot with three flits ahead, and
       C is set up behind it on the token that B took. C must land on router
       2's last credit or wait, and router 2 must return no token while B
       holds its landing slot. The case runs on every VC.
   * - ``pipe_withheld_head_pass``
     - 1x4, 1x6 at hop limit 3
     - A head allocated on a release that does not happen. Router 0's latency
       flits age against its urgent flits for node 1, whose ejection is slow,
       and outrank router 1's bulk tails, while router 0's bulk heads for the
       row end stop at router 1 and wait for the same output VC. Allocation
       counts the release of the tail that is the output's candidate, so a
       head of another input becomes the next candidate. When the tail is
       outranked, the head finds the output VC still held in its setup cycle.
       Router 1's packets go first to the row end and then, in two flits, to
       node 2, where router 2 holds neither the output VC nor a flit of the
       VC and would let the head pass. The head must send no request while
       the other packet holds the VC, and every flit is delivered once and in
       order.
   * - ``pipe_return_setup_twice``
     - 1x4, 1x6 at hop limit 3
     - Node 2 stops ejecting one VC, its ejection buffer fills, and node 1
       sends it a five-flit packet. The first three flits fill router 2's
       west VC, so the fourth, a body flit, waits at router 1 with no credit
       and none due. Node 2 then ejects one flit every 1, 2 or 3 cycles, so
       router 1's east credits return that far apart and the body flit and
       the tail are sent on returns of their setup cycles. Every flit leaves
       once with its own head and tail bits, and a two-flit packet from node
       0 to node 3 on the same VC, which needs router 1's east VC released by
       the tail, is delivered within 100 cycles. The case runs twice on every
       VC and period.
   * - ``pipe_landed_skip``
     - 1x4 in both builds, 1x6 at hop limit 3
     - Node 0 sends P to node 1 and Q to node 3 on one VC, back to back, so
       both stop at router 1's west VC in consecutive cycles. Nodes 2 and 3
       send urgent flits to node 1 on the same VC, so P often loses router
       1's local output in its first allocation while Q lands behind it. P
       leaves router 1 for node 1 before Q leaves it, and Q keeps its route
       to node 3. The case runs on every VC, 18 pairs each.
   * - ``pipe_aged_vs_passing_stream``
     - 1x4, 1x6 at hop limit 3
     - Node 0 streams two-flit packets back to back on VC 0 or VC 2 to node
       3, which ejects one flit every 2 or 3 cycles, so router 1's east
       credits return one at a time and the stream backs up into router 1's
       west VC with a tail and the next head inside it. Node 1 then sends a
       head of 1 or 2 flits to node 3 on the same VC, at 4 offsets. The head
       loses at most ``T(c) + 43`` eligible cycles in a row and is granted
       within 600 cycles, and every head in the row keeps the starvation
       limits below.

A directed case also fails when its scenario never occurs, and it prints how
often it occurred. ``ce_lost_upstream``, ``pipe_credit_taken``,
``pipe_forecast_lock``, ``pipe_body_turn`` and ``pipe_credit_setup`` fail when
they reach their scenario fewer than 10 times in a run, and
``pipe_due_token_cut`` fewer than 8 times. ``pipe_aged_due_token`` fails with fewer than 4 aged
waits or without a tail cut short at router 2 after its head passed,
``pipe_handback_stream`` with fewer than 4 hand-backs, and
``pipe_withheld_head_pass`` without a head allocated behind an outranked
tail while router 2 was free to let it pass. ``pipe_return_setup_twice`` fails
unless its requests on a return of their setup cycle are at least as many as
its trials (24) and a tail follows the body flit that way in the next cycle at
least 8 times. ``pipe_landed_skip`` fails when P loses its first allocation
with Q behind it fewer than 16 times, and ``pipe_aged_vs_passing_stream`` when
its aged head meets a tail and the next head in router 1's west VC fewer than
8 times. The three cases of setup from flops
also print how many requests were withheld and how many of those the next
router let pass, which are zero on the router as built.

Starvation limits
~~~~~~~~~~~~~~~~~

The starvation cases check the head-of-line bound and the claim limit of the
router design document (Head-of-line bound, Lost claims) at mesh level. The
directed cases run with aging thresholds of 4 for the latency class and 8 for
the bulk class. The testbench stamps ``inject_time`` with the injection
cycle, keeps every node's ejection free, and watches every head flit from its
first setup cycle at the front of its VC until it leaves. It counts the heads
of other packets that leave the same router on the same output and VC in that
time. Each of them costs the waiting head a lost cycle or a lost claim, so
with ``C = 4`` and the window of ``T(c) + 43`` lost cycles (``T(c) + 21`` at
hop limit 1) a head fails the case when it sees more than the following:

.. list-table::
   :header-rows: 1

   * - Count
     - Limit
     - Reason
   * - Heads of multi-flit packets (claims)
     - ``T(c) + 6``
     - ``T(c) + 1`` lost cycles before the head is aged, ``C`` claims after,
       and one for a claim registered in its first setup cycle
   * - Heads of any other packet
     - ``T(c) + 2 + (C + 1) · (T(c) + 43)``
     - ``T(c) + 1`` lost cycles before aging, one window before each claim
       and after the last, and the same one extra

A packet must also be delivered within ``20 + R · (W + L · (N(c) + 3))``
cycles of its injection, where ``R`` is the number of routers on its path,
``L`` its length, and ``W`` the wait at one router: the head limit plus, for
every claim, the stream packet length times the routers from the farthest
stream source times ``N(c) + 3``. Each flit is granted within ``N(c)`` of its
credit, a credit comes back within three cycles, and 20 is the zero-load
limit of the minimum build. The random case takes the whole row as the stream
path. This bound is loose, and the claim count is the sharp check.

A starvation trial ends when its victim is delivered, when its head has seen
three times its claim or head limit, or when the watchdog has seen it in the
mesh for 3,000 cycles, so a starved victim fails its case.

Passing stream heads stop at a router where an aged head waits for their
output VC, so ``mesh_pass_stream_starve`` starves no victim at hop limits 4,
3 and 1. At hop limits 4 and 3 one head saw at most 9 claims, within the
claim limits of both classes, and the largest victim latency was 70 cycles.
At hop limit 1 one head saw at most one claim and the largest victim latency
was 16 cycles (make test-mesh, seed 1). Each starvation case prints its
largest victim latency, the most claims that one head saw and the number of
starved trials as figures.

Mutants
-------

``dv/mutants.tsv`` holds one-line RTL faults, half in control logic, drawn
with ``shuf`` at a fixed seed by ``scripts/mutants.sh draw``. These are
deliberate test bugs, applied only to copies and never to the design. Each row
names the unit, the line, the old and new text, and the test that should catch
it. Thirty rows remain of the first draw. Rows 54 to 63 come from a later draw
at the same seed, restricted with ``MUTANT_FILES`` to the router files (8
rows) and then to the regulator (2 rows), because the first draw held none of
their lines. Later draws only add rows, and a row leaves the table only if it
does not build or its line is gone.

Every row is a make target of its own. ``make mutant-<row>`` copies the
repository into ``build/mutants/<row>``, applies the row, runs its test and
prints whether the row was killed, survived or did not build. The test log is
kept as ``build/mutants/<row>.log`` beside the verdict, and the copy is
deleted unless ``MUTANT_KEEP=1`` is given. A row whose line has moved is
applied at the one line with the same text nearest to its recorded number. A
``FAIL`` line, an assertion stop or a testbench watchdog is a kill, and the
test is stopped at its first failure. A wall-clock time-out
(``MUTANT_TIMEOUT``, 900 s by default) is not a kill.

``make mutants`` runs every row as make jobs, ``MUTANT_JOBS`` at a time (half
the cores by default). It then prints ``PASS mutant_<row>`` for a row that is
killed or waived, ``FAIL mutant_<row>`` for one that survives and
``NOTBUILT mutant_<row>`` for one that does not build, with a count, and fails
on any ``FAIL`` or ``NOTBUILT``. ``make test`` runs ``test-mutants`` in the
same way for the rows of every unit whose own tests pass (clock crossing,
width converter, both network interfaces with the regulator, register block,
router and top level), which at present is every row. Those rows run as make
jobs of the test run after the unit tests, whose builds fill the compiler
cache that the mutant builds reuse. The cache hashes the paths below the
repository as relative paths, so a copy in ``build/mutants`` finds the objects
of the tree, and the harness is compiled in a fixed number of groups, so a
mutant of one module recompiles only the groups that hold it.

A row's test column is a make target followed by any make arguments it needs
(``test-top BUILD=min HARNESS_SIZES=2x2``), placed after the script's own
defaults so the row's build wins. ``HARNESS_SIZES=2x2`` builds and runs only
the 2x2 harness cases, and ``HARNESS_CASES_2X2`` names the cases. Rows 18, 32
and 40 run only the case that catches them, because the whole 2x2 list took 11
to 15 minutes a row on two cores. A row can also name ``equiv-node``, which
proves the mutated ``wp_node`` of one node kind equivalent to the unmutated one
on both builds (Node equivalence, below), and a proof counts as a pass.

The verdicts of the last run of every row, with the check that stopped its
test:

.. list-table::
   :header-rows: 1

   * - Row
     - Test
     - Verdict
   * - 1
     - ``test-cdc``
     - killed, ``push_not_overfilled`` assertion in ``fifo_ratio_450_300``
   * - 2
     - ``test-ni_init``
     - killed, ``ni_init_fw_write``
   * - 13
     - ``test-dwc``
     - killed, scoreboard errors in the random bursts of ``test-dwc``
   * - 14
     - ``test-ni_init``
     - killed, initiator checker stop in ``ni_init_random``
   * - 15
     - ``test-dwc``
     - killed, scoreboard errors in the random bursts of ``test-dwc``
   * - 18
     - ``test-top HARNESS_SIZES=2x2 HARNESS_CASES_2X2=drain_status``
     - killed, ``top_drain_status``
   * - 25
     - ``test-ni_init``
     - killed, ``ni_init_fw_write``
   * - 30
     - ``equiv-node NODE_KIND=KIND_NONE``
     - proved equivalent by eqy on both builds
   * - 31
     - ``test-ni_init``
     - killed, ``ni_init_random``
   * - 32
     - ``test-top BUILD=min HARNESS_SIZES=2x2 HARNESS_CASES_2X2=random_traffic``
     - killed, ``top_random_traffic`` (the whole 2x2 list failed every case but
       the firewall cases)
   * - 33
     - ``test-ni_targ``
     - killed, ``ni_targ_random``
   * - 34
     - ``test-ni_targ``
     - killed, ``ni_targ_fence_age_limit``
   * - 35
     - ``test-ni_init``
     - killed, ``ni_init_random``
   * - 36
     - ``test-ni_init``
     - killed, initiator checker stop in ``ni_init_random``
   * - 37
     - ``test-ni_targ``
     - killed, scoreboard error in ``ni_targ_random``
   * - 38
     - ``test-dwc``
     - killed, ``dwc_up_write`` and every other width converter case
   * - 39
     - ``test-cdc``
     - killed, ``axi_cdc_manager_reset``
   * - 40
     - ``test-top HARNESS_SIZES=2x2 HARNESS_CASES_2X2=random_traffic``
     - killed, ``top_random_traffic`` (the whole 2x2 list failed it and seven
       other cases)
   * - 41
     - ``test-regs``
     - killed, ``fence_clear_after_write`` assertion in ``regs_reset_values``
   * - 42
     - ``test-dwc``
     - killed, write phase timeout and scoreboard error in the random bursts of
       ``test-dwc``
   * - 44
     - ``test-ni_targ``
     - killed, scoreboard error in ``ni_targ_random`` (run again with a
       30-minute limit after the first run stopped at its wall-clock limit
       while building)
   * - 45
     - ``test-ni_init``
     - survived, waived as equivalent
   * - 46
     - ``test-ni_init``
     - killed, ``ni_init_random`` (run again with a 30-minute limit after the
       first run stopped at its wall-clock limit while building)
   * - 47
     - ``test-ni_init``
     - survived, waived as equivalent
   * - 48
     - ``test-ni_targ``
     - killed, ``ni_targ_random``
   * - 49
     - ``test-ni_targ``
     - killed, no response within 20,000 cycles in ``ni_targ_fence``
   * - 50
     - ``test-ni_init``
     - killed, ``ni_init_random``
   * - 51
     - ``test-ni_init``
     - killed, ``ni_init_fw_write``
   * - 52
     - ``test-regs``
     - killed, ``regs_reset_values``
   * - 53
     - ``test-ni_init``
     - killed, scoreboard error in ``ni_init_random``
   * - 54
     - ``test-router``
     - killed, router checker (front flit marked as its candidate wrongly) in
       ``router_random``
   * - 55
     - ``test-router``
     - killed, router checker (candidate qualified away from the front of its
       VC) in ``router_random``
   * - 56
     - ``test-router``
     - killed, router checker (front flit marked as its candidate wrongly) in
       ``router_random``
   * - 57
     - ``test-router``
     - killed, router checker (front flit marked as its candidate wrongly) in
       ``router_random``
   * - 58
     - ``test-router``
     - killed, router checker (front flit marked as its candidate wrongly) in
       ``router_random``
   * - 59
     - ``test-router``
     - killed, ``router_aged_clear``
   * - 60
     - ``test-router``
     - killed, router checker (front flit marked as its candidate wrongly) in
       ``router_random``
   * - 61
     - ``test-router``
     - killed, router checker (flit received that the input did not expect) in
       ``router_random``
   * - 62
     - ``test-qos``
     - killed, ``qos_rate_zero``
   * - 63
     - ``test-qos``
     - killed, ``disabled_urgency`` assertion in ``qos_rate_zero``

Row 45 leaves the orphan bit of a write entry set when the entry is freed. The
bit is read only together with the entry's valid bit and is cleared when the
entry is allocated again, so no output can differ. No eqy proof was run. Row
47 adds a loop pass that reads the error grant one bit beyond its width, which
reads as 0 and selects no event. An eqy run on the initiator interface did not
finish its partitioning in 10 minutes and was stopped. The two waivers are
written in the table as ``# waived`` lines with their reasons, and
``scripts/mutants.sh`` reads them from there.

Row 30's line is elaborated only for a node without a target interface, which
no shipped mesh or test mesh contains, so its test is the equivalence proof of
``wp_node`` of that kind (``equiv-node NODE_KIND=KIND_NONE``). Rows 18 and 40
run only the 2x2 harness cases, which reach their lines, and row 32 runs them
on the minimum build, the only build that elaborates its line. Rows 62 and 63
keep the unit that the script gives the regulator's folder and name
``test-qos``, the regulator's own test.

Node equivalence
~~~~~~~~~~~~~~~~

``make equiv-node MUTANT_GOLD=<tree> NODE_KIND=<kind>`` compares the
``wp_node`` of this tree with that of the unchanged tree named by
``MUTANT_GOLD``, for one node kind (``KIND_NONE``, ``KIND_COMPUTE``,
``KIND_HBM``, ``KIND_HOST`` or ``KIND_PERIPH``) on every build in ``BUILDS``.
Both trees are read with ``read_slang`` and ``prep``, and
``dv/eqy/wp_node.ys`` proves them equal with the equivalence passes of Yosys
in one process. Nets that drive nothing are dropped first (``opt_clean
-purge``), so the tie-offs of absent interfaces are not compared. Nets of the
same name in both designs are then paired (``equiv_make``), cells with
identical inputs are merged (``equiv_struct -fwd``), and every pair left is
proved with ``equiv_simple`` and then ``equiv_induct``. The target prints
``EQUIVALENT`` and succeeds only when ``equiv_status -assert`` finds every
pair proved. An unproved pair, or a run that stops, fails the target and
prints the first unproved pairs. You can use
the same target to check a refactor of ``wp_node`` against the tree before
it.

Because nets are paired by name, the proof shows more than equal ports. A
change to a named internal net or register fails the proof even where no port
can see it, and such a mutant stays a survivor until a test catches it or a
written waiver covers it. A renamed net is only left unpaired. The memories
are not mapped to flops. A memory of the gate design is merged with its twin
once the nets at its inputs are paired, so those nets carry the proof and the
read data need none. Constant X values, such as the read data of the RAM
models outside a read cycle, are taken as 0 in both designs, so a change that
only turns a value into X, or an X into a value, is not seen.

The target first ran eqy on the node. On the unchanged HBM node its partition
step stopped with a segmentation fault, because the ``merge *`` rule of the
old script also named the memories of the node, which eqy looks up as wires.
Every node kind but ``KIND_NONE`` has memories. Without the rule the HBM node
splits into more than 7,000 partitions with one solver process each, and the
partition step alone ran for 9 minutes without finishing. The router units
are still proved with eqy (``make equiv-router``).

Every node kind was proved on both builds against an unchanged clone of the
tree. Each kind with interfaces was then run with a planted change in a
throwaway copy, which feeds the tile reset into the reset stage of the node
(``.rst_async_n(rst_noc_n && tile_rst_n)``). Times are wall-clock seconds of
one build, reading included, on two cores of the shared eight-core machine
(``make equiv-node``):

.. list-table::
   :header-rows: 1

   * - Node kind
     - Build
     - Unchanged copy
     - Time (s)
     - Planted change
     - Time (s)
   * - ``KIND_NONE``
     - default
     - equivalent
     - 0
     - not run
     - 
   * - ``KIND_NONE``
     - min
     - equivalent
     - 0
     - not run
     - 
   * - ``KIND_COMPUTE``
     - default
     - equivalent
     - 89
     - not proved
     - 235
   * - ``KIND_COMPUTE``
     - min
     - equivalent
     - 79
     - not proved
     - 172
   * - ``KIND_HBM``
     - default
     - equivalent
     - 81
     - not proved
     - 157
   * - ``KIND_HBM``
     - min
     - equivalent
     - 84
     - not proved
     - 169
   * - ``KIND_HOST``
     - default
     - equivalent
     - 89
     - not proved
     - 215
   * - ``KIND_HOST``
     - min
     - equivalent
     - 80
     - not proved
     - 170
   * - ``KIND_PERIPH``
     - default
     - equivalent
     - 103
     - not proved
     - 200
   * - ``KIND_PERIPH``
     - min
     - equivalent
     - 93
     - not proved
     - 183

Every planted run failed the target with one unproved pair, the
node reset behind the reset stage, under the name that its net keeps (for the
compute node ``g_ini_wide.g_cdc.u_cdc.sub_rst_n`` on the default build and
``g_init.u_ni_init.err_arbiter_i.rst_n`` on the minimum build). A failing build takes longer
because ``equiv_induct`` then works on the whole node. The planted change was
not run on ``KIND_NONE``, whose reset stage drives nothing. Row 30 (``make
mutant-30``) is proved equivalent on both builds in about a second each.

Not yet covered
---------------

The bypass corner cases of the requirements (two setup requests from different
distances with the farther one aged, a granted link left unused after an early
stop at a turn, a bypass cut short onto the last free landing slot) are not
visible at the ports. They belong to the router and mesh testbenches, the
router's cover points and the proofs, and the top-level cases only exercise
them as random traffic.

Urgency is not visible at the ports. The cases check only its effect on the
hotspot share and the isolation figures.

The zero-load latency is defined from the write into the source router's
local input buffer to the write into the destination router's buffer, which
the ports do not show. It is measured by the mesh testbench, not here.

Coverage
--------

Every test build of ``make test`` is instrumented with ``--coverage-line
--coverage-user``, and every simulation writes its own data file into
``build/cov/data``. ``make coverage`` runs ``make test`` and then only merges
those files with ``verilator_coverage`` and reports, with no build or run of
its own. The data therefore come from every target of ``make test`` on both
builds: the unit testbenches, every mesh variant including the 6x6 mesh, the
2x2 and 6x6 harness cases and the minimum build. The formal simulations and
the mutant copies are left out. ``COVERAGE=0`` builds the tests without
instrumentation for a quick local run, and ``make coverage`` then fails
because it finds no data.

The target prints the per-unit table, one ``FIGURE coverage_lines`` and one
``FIGURE coverage_branches`` line, the state of every cover point and a final
``PASS coverage`` or ``FAIL coverage``. It exits non-zero when lines or branch
arms after exclusions are below 90%, a cover point is missed, an exclusion no
longer matches the RTL, or a case fails that ``dv/known_failures.txt`` does
not list. The merged data, the per-unit figures and the list of unhit lines
(``holes.txt``) are in ``build/cov``.

Only sources under ``rtl/`` are counted. The testbenches, the checkers in
``dv/sva`` and the cover point modules are left out. Verilator places a line
point on every procedural block and on every arm of an ``if``, ``else if``,
``else`` and ``case`` item, including the implied ``else`` of an ``if`` that
has none. Continuous assignments carry no point, and code in a generate branch
that no run elaborates carries none either. A line counts as covered when any
point on it was hit in any instance, and a branch arm when its ``if``,
``elsif``, ``else`` or ``case`` point was hit. Because only procedural code is
counted, the figures are higher than a count over every source line would be.
Toggle and expression coverage are not measured.

Exclusions
~~~~~~~~~~

``cov/exclusions.tsv`` lists every excluded range with its reason. A range is
found by the text of its first and last line, so it follows edits of the RTL,
and an entry that matches no range or more than one fails the target. The
figures are printed with and without the exclusions. The entries are:

* Package and module functions evaluated only at elaboration (the node table,
  port group sizes and indices, decode tables, mesh neighbours, the place
  table of the router input, the credit count) and functions whose every call
  Verilator inlines or folds, which keeps no point of the body. Their logic is
  measured where it is used.
* Two package functions that the RTL never calls (``class_of_vc`` and
  ``side_resp``), format helpers of the testbenches and the formal checker.
* The ``default`` arm of the initiator port state machine, whose fourth
  encoding is never assigned.
* The arm of the target intake that drops a head of a response type. Initiators
  put only read and write requests on request VCs, so none reaches the
  request input.

Results
~~~~~~~

The figures below were taken at seed 1 by the earlier form of the target,
which rebuilt the unit tests, the mesh variants other than the 6x6 mesh and the
2x2 harness cases of the default build with instrumentation. The 6x6 cases and
the minimum build did not contribute to them. ``make coverage`` has not been
reported in its present form, which reads every run of ``make test``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Lines after exclusions
     - Branch arms
     - Branch arms after exclusions
   * - ``cdc``
     - 68 / 68 (100.0%)
     - 68 / 68 (100.0%)
     - 30 / 30 (100.0%)
     - 30 / 30 (100.0%)
   * - ``common``
     - 51 / 51 (100.0%)
     - 51 / 51 (100.0%)
     - 25 / 25 (100.0%)
     - 25 / 25 (100.0%)
   * - ``dwc``
     - 101 / 101 (100.0%)
     - 101 / 101 (100.0%)
     - 38 / 38 (100.0%)
     - 38 / 38 (100.0%)
   * - ``ni``
     - 1254 / 1256 (99.8%)
     - 1253 / 1253 (100.0%)
     - 427 / 429 (99.5%)
     - 426 / 426 (100.0%)
   * - ``packages``
     - 12 / 128 (9.4%)
     - 12 / 21 (57.1%)
     - 4 / 38 (10.5%)
     - 4 / 6 (66.7%)
   * - ``regs``
     - 220 / 220 (100.0%)
     - 220 / 220 (100.0%)
     - 102 / 102 (100.0%)
     - 102 / 102 (100.0%)
   * - ``router``
     - 669 / 688 (97.2%)
     - 669 / 669 (100.0%)
     - 143 / 149 (96.0%)
     - 143 / 143 (100.0%)
   * - ``top``
     - 26 / 26 (100.0%)
     - 26 / 26 (100.0%)
     - 11 / 11 (100.0%)
     - 11 / 11 (100.0%)
   * - Total
     - 2401 / 2538 (94.6%)
     - 2400 / 2409 (99.6%)
     - 780 / 822 (94.9%)
     - 779 / 781 (99.7%)

All 38 cover points were reached. The only unhit lines and branch arms after
the exclusions are the body of the round-robin package function of the
allocator and the tiered arbiter. Verilator inlines every call and keeps no
line point of the body, like the package functions that the exclusions list,
but it has no exclusion row and stays in the count.

The implied ``else`` arms of the saturating counters are reached by two cases.
``router_aged_saturate`` keeps a bulk head losing for 1,024 eligible cycles in
a row at a bulk threshold of 1,023, so the 10-bit wait counter stays at its
largest value in its last lost cycle. ``target_stall_no_fence`` holds the
target interface with work for its subordinate and a head at its intake for
about 1.18 million network cycles, more than the 1,048,575 that the 20-bit
no-progress and intake counters take to saturate. It takes about 500 s under coverage.

The cases ``ni_init_tile_reset_orphan`` and ``ni_targ_fence_clear_wstall``
reach the orphaned response slots of the reorder buffer and the strobe discard
of writes still queued when a fence is cleared, which no other case reached.
