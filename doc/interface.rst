Woodpecker-NoC interface specification
======================================

Woodpecker-NoC connects AXI4 initiators and subordinates at the nodes of a mesh.
You attach initiators (compute tiles, the PCIe host, peripheral tiles) to its
AXI4 subordinate ports and memories and devices (HBM controllers, tile memories,
the host, peripherals) to its AXI4 manager ports. Every port runs on the clock
of its own tile. The mesh and the register block run on the network clock. This
page specifies what you can see at these ports and registers. The internal
structure is described in the microarchitecture document.

Top level
---------

The top module is ``wp_noc``.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MESH_X``, ``MESH_Y``
     - 6, 6
     - mesh columns and rows
   * - ``NODE_TABLE``
     - ``default_node_table(MESH_X, MESH_Y, 0)``
     - kind of every node (``wp_pkg::node_kind_e``)
   * - ``HOP_LIMIT``
     - 4
     - routers a flit may cross in one cycle (1 in the minimum build)
   * - ``HAS_REGULATORS``
     - 1
     - token-bucket regulators present (0 in the minimum build)
   * - ``HAS_CDC``
     - 1
     - asynchronous clock crossing at every port (0 in the minimum build)

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Clock
   * - ``clk_noc``
     - in
     - logic
     - network clock
   * - ``rst_noc_n``
     - in
     - logic, asynchronous, active low
     -
   * - ``tile_clk``
     - in
     - ``logic [NUM_NODES-1:0]``
     - one clock per node
   * - ``tile_rst_n``
     - in
     - ``logic [NUM_NODES-1:0]``, asynchronous, active low
     -
   * - ``ini_wide_req``, ``ini_wide_rsp``
     - in, out
     - ``ini256_req_t``, ``ini256_rsp_t``, one per compute and host node
     - tile
   * - ``ini_narrow_req``, ``ini_narrow_rsp``
     - in, out
     - ``ini64_req_t``, ``ini64_rsp_t``, one per peripheral node
     - tile
   * - ``tgt_wide_req``, ``tgt_wide_rsp``
     - out, in
     - ``tgt256_req_t``, ``tgt256_rsp_t``, one per compute, HBM and host node
     - tile
   * - ``tgt_narrow_req``, ``tgt_narrow_rsp``
     - out, in
     - ``tgt64_req_t``, ``tgt64_rsp_t``, one per peripheral node
     - tile
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - network
   * - ``irq_error``
     - out
     - logic, level
     - network

Each port array is numbered in node order over the nodes of its kinds
(``wp_pkg::group_index``). In the 6x6 build the ``ini_wide`` array holds node 0
(host) and then the compute nodes 1 to 4, 7 to 10, ..., 31 to 34, the
``ini_narrow`` array holds nodes 5, 30 and 35, and the ``tgt_wide`` array holds
every node except 5, 30 and 35. In the 2x2 build node 0 is the host, node 1 an
HBM port, node 2 a compute tile and node 3 a peripheral tile.

The AXI bundles are the ``wp_axi_pkg`` structures. The ``req`` bundle carries
every signal driven by the AXI manager and the ``rsp`` bundle every signal driven
by the subordinate. Initiator ports have 8-bit IDs and target ports 14-bit IDs.
Addresses are 40 bits. AxREGION and the user signals are not carried. Wide ports
have 256-bit data and narrow ports 64-bit data.

In the minimum build (``HAS_CDC = 0``) every port runs on ``clk_noc`` and
``tile_clk`` is ignored. ``tile_rst_n`` still resets each node's ports.

Address map
-----------

The target of a transaction is decoded from its start address.

.. list-table::
   :header-rows: 1

   * - Range
     - Target
   * - ``0x00_0000_0000 + h * 0x2_0000_0000``, 8 GiB each
     - HBM port ``h`` (HBM nodes in node order)
   * - ``0x40_0000_0000 + c * 0x100_0000``, 16 MiB each
     - compute tile ``c`` (compute nodes in node order)
   * - ``0x50_0000_0000 + p * 0x100_0000``, 16 MiB each
     - peripheral tile ``p`` (peripheral nodes in node order)
   * - ``0x80_0000_0000`` to ``0xFF_FFFF_FFFF``
     - PCIe host
   * - every other address, including indexes beyond the nodes present
     - decode error

An AXI burst never crosses a 4 KiB boundary and every target range is a multiple
of 4 KiB, so a whole burst has one target. The address presented at the target
port is the full 40-bit address. The target subtracts its own base if it needs
to.

Transactions at initiator ports
-------------------------------

An initiator port accepts every AXI4 burst: INCR of 1 to 256 beats, WRAP of 2,
4, 8 or 16 beats and FIXED of 1 to 16 beats, of any size up to the data width,
aligned or unaligned, with any write strobes. Each port keeps up to 64 reads and
32 writes outstanding in its tables. ARREADY stays high while the read table has
a free entry and AWREADY while the write table has one, apart from the waits
listed below. Behind a full table, two more ARs and two more AWs can wait in the
port's acceptance queue, and with clock crossing the crossing FIFO holds four
more of each, so a port accepts at least 64 reads and 32 writes and at most 70
and 38 before its READY falls. At a peripheral port AWREADY also stays low
while four accepted writes wait for their W data. READY can stay low in the
first cycle after a wait ends, and requests with an unmapped start address are
accepted at most one in two cycles. At most one AR and one AW are accepted per
cycle. WREADY is given only to beats of a write whose AW has been accepted, and
W beats follow AW order.

A read returns exactly ``AxLEN + 1`` beats with RLAST on the last one. Beats of
different transactions are never interleaved on R. Read data sits on the byte
lanes of each beat's address, and lanes outside the beat are zero. A write
returns exactly one B.

The traffic class of a transaction is latency when AxQOS is at or above the
port's class threshold register, and bulk otherwise. Both classes travel in
separate virtual channels, so they do not share buffers in the mesh.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Reads with one ID, to one or several targets
     - R returns them in AR order. Targets may answer in any order, and the
       reorder buffer restores it.
   * - Writes with one ID, to one or several targets
     - B returns them in AW order.
   * - Writes with one ID to one target
     - the target sees them in AW order, so the later one wins on a shared byte
   * - One ID used in both classes
     - a transaction waits, before it leaves the port, until every live
       transaction of that ID and direction in the other class has finished. A
       read waits only for reads and a write only for writes. Order per ID is
       kept. A waiting read can hold ARREADY low, and a waiting write
       AWREADY.
   * - Reads and writes with different IDs, or a read and a write with any IDs
     - order is free, as in AXI4. Wait for B before reading data you wrote.
   * - Two initiators writing one address
     - order is free. Every byte ends with the value of one of the writes.
   * - Writes with different IDs from one initiator to one address
     - order is free
   * - A firewall region changed while requests are in flight
     - every packet is checked against the regions in force when it enters the
       mesh. Packets that entered before the change complete normally. The drain
       status bit of a node clears once every packet that it injected before the
       last region write has completed. Wait for it before you give a region to
       another tenant.

Chunks
~~~~~~

A burst reaches its target as one or more AXI bursts, called chunks, of at most
128 bytes. The target sees these rules:

* An INCR burst is split at 128-byte aligned addresses. Each chunk keeps the
  burst's size, starts at the address of its first beat (unaligned if the burst
  was), and has as many beats as fall in its 128-byte window.
* A WRAP burst of at most 128 bytes is one WRAP chunk. A longer WRAP burst is
  split into INCR chunks at 128-byte boundaries, visited in wrap order from the
  start address.
* A FIXED burst is split into FIXED chunks of at most four beats.
* An exclusive access (AxLOCK set) is never split. AXI limits it to 128 bytes.
* Chunks of one burst reach the target in order, and the chunks of writes with
  one ID reach one target in AW order.
* AxCACHE and AxPROT pass unchanged. At the target, AxQOS bit 3 is set for the
  latency class and cleared for the bulk class, and bits 2 to 0 are the
  initiator's.
* The target ID is the source node number (bits 13 to 8) joined to the
  initiator's AXI ID (bits 7 to 0), so an exclusive read and its exclusive write
  carry the same ID at the target.

At a peripheral target a chunk of 8-byte beats or narrower passes unchanged. A
wider INCR or WRAP chunk becomes one burst of the same type with 8-byte beats
over the same bytes, and a wider FIXED chunk becomes one INCR burst of 8-byte
beats per beat. At most four reads and four writes are outstanding at a
peripheral subordinate, and a FIXED read wider than 8 bytes is issued only when
no other read is outstanding there.

Subordinates must not interleave the read data of different transactions, and
must return RLAST on the last beat of each chunk. A subordinate can serve higher
AxQOS first. The isolation target assumes it does.

Responses
~~~~~~~~~

Responses are merged per 4-byte word. Every word that an INCR or WRAP read
chunk returns carries the most severe code of the beats that touched it, in the
order DECERR, SLVERR, OKAY, EXOKAY (most severe first). Each beat of a FIXED
burst carries the most severe code of its own words. A read beat at the initiator port
carries the most severe code of the words it covers. An exclusive read therefore
returns EXOKAY on every beat, or OKAY on every beat if any of its beats failed
at the monitor. A write's B carries the most severe code of its chunks' B
responses, in the same order. AxLOCK reaches the target unchanged and EXOKAY
passes back unchanged.

Errors
~~~~~~

No error reaches the mesh. Every failing burst still returns its full length.

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - Decode error (start address unmapped)
     - read: every beat DECERR with zero data. Write: W beats accepted and
       discarded, one B DECERR. Logged once.
   * - Firewall error on a read chunk
     - that chunk's beats SLVERR with zero data. Other chunks of the read are
       checked and answered on their own. Logged once per read.
   * - Firewall error on a write chunk
     - that chunk and every later chunk of the write are not sent. Their W beats
       are accepted and discarded. Chunks sent before the failing one have been
       written. One B with SLVERR (or DECERR if a chunk returned DECERR). Logged
       once per write.
   * - Target tile in reset, or target fenced
     - every beat of a read SLVERR with zero data, every write B SLVERR. Writes
       are discarded, except the W beats presented at the subordinate port
       before the fence reaches it (Target fence).
   * - Target subordinate returns an error
     - passed through as above

Same-ID order holds across errors, because a failing transaction keeps its
place in the reorder buffer.

Firewall
~~~~~~~~

Each initiator port has a tenant number (0 to 7). The firewall has 16 regions,
each with a base page, a limit page (both 4 KiB pages, the limit inclusive), an
enable, and a read mask and a write mask over the eight tenants. A chunk passes
when the firewall is disabled, or when an enabled region holds its 4 KiB page
and the region's mask for the chunk's kind (read or write) has the tenant's bit
set. A chunk lies within one page. The firewall comes out of reset enabled with
every region disabled, so every access is refused until software has programmed
it.

Target fence
~~~~~~~~~~~~

A target interface is fenced when its subordinate holds up the mesh for longer
than the stall limit register. Two counts measure this. Both count network
cycles and watch the handshakes at one point of the path to the subordinate.
With clock crossing that point is the network side of the crossing, and
without it the target interface's own port. At a peripheral node it is the
64-bit side of the width converter in both builds, so every 64-bit beat counts.
The interface has work at the subordinate in a cycle in which an AXI valid is
high at that point or an AR or AW that the interface issues or has issued still
waits for its last R beat or its B.

* No progress. The count runs in every cycle in which the interface has work at
  the subordinate and the subordinate accepts no address or data beat and
  returns no response. It restarts on every such transfer.
* Intake held by the subordinate. The count of a class changes only while the
  head flit of a request packet waits at that class's intake, and it restarts
  with every new head. The subordinate holds the interface back in a cycle in
  which it refuses an AR, AW or W beat that is offered to it, or in which
  nothing is offered, an accepted AR or AW still waits for its response and
  neither RVALID nor BVALID is high. The count goes up by one for every such
  cycle and down by one, but not below zero, for every other cycle in which the
  interface has work at the subordinate. A cycle with no work at the
  subordinate leaves it unchanged.

The fence is set when the no-progress count reaches the stall limit or an
intake count exceeds it. The intake count therefore exceeds the limit when, over some run of consecutive cycles of one head's wait, the held cycles
outnumber the other cycles with work by more than the limit. A subordinate that
takes most of what it is offered keeps the count near zero however long the
work ahead of the head is. Two kinds of waiting never add to the count:

* A wait behind the interface's own responses. Table entries and response
  buffers are freed as the responses leave, at most one flit per cycle across
  both classes, which is the rate at which the node injects. Such a wait adds
  nothing by itself. With no work at the subordinate the count keeps its
  value, and with work there only the subordinate's own cycles move it.
* The time that a request spent in the mesh before it reached the intake,
  including the time it waited behind another target's packets.

A fenced target answers every outstanding and every new request with SLVERR,
as for a tile in reset, so the mesh drains and other tenants keep their
bandwidth. The fenced status bit is set and ``irq_error`` is raised if enabled.
Writing 1 to the bit ends the fence. A stall limit of 0 holds both counts at
zero and disables both compares, so both counts start from zero when a non-zero
limit is written.
Responses that the subordinate returns later for transactions already answered
are dropped, also after the fence has been cleared. A transaction whose last R
beat or B the target interface has taken before the fence is set, or before its
tile enters reset, completes with the subordinate's response. Either way every
request gets exactly one response.

The fence follows the count with a fixed delay. The table gives the network
cycle in which each signal first shows the fence, counted from the cycle that
trips the count (the last cycle of no progress that brings the count to the
limit, or the held cycle that takes an intake count past it). The delays are
the same with and without clock crossing, because the counts, the register
block and ``irq_error`` all run on the network clock. With clock crossing the
counts see the subordinate through the crossing, so the crossing's delay is
part of the latency described below. At a peripheral node the width converter
presents an AR or AW at its 64-bit side one network cycle after the interface
issues it, and the W beats of a burst from that cycle on. It passes R and B
back in the cycle in which they arrive.

.. list-table::
   :header-rows: 1

   * - Signal
     - No-progress count
     - Intake count
   * - Target fenced, SLVERR answers start
     - 2
     - 3
   * - ``FENCED`` bit reads 1
     - 4
     - 5
   * - ``irq_error`` high (with ``IRQ_ENABLE`` set)
     - 5
     - 6

The fence acts at the subordinate port of the tile, behind the clock crossing
and the width converter, so a request that the fence has answered reaches the
subordinate only if it was presented there before the fence arrived. The port
sees the fence through a two-flop synchronizer on the tile clock, so it acts
from the second or third rising edge of the tile clock after the network edge
that fences the target. In the minimum build it acts in the same network cycle
as the target interface. Transfers presented at the port before then complete
as presented, W beats with their strobes.

Once the fence has reached the port:

* An AR or AW that is presented stays presented until its handshake, and every
  AW issued at the port gets all its W beats. These beats carry WSTRB zero,
  except the beat that is presented when the fence arrives, which keeps its
  strobes until it is accepted, as AXI requires.
* An AW whose first W beats were presented ahead of it is still issued,
  because the subordinate has seen part of its data.
* Every other request that is still on its way to the subordinate is not
  presented. The port answers it itself and drops its W beats.

The subordinate therefore sees complete AXI bursts before, during and after a
fence. The port's own answers return to the target interface only after the
subordinate has responded to every request issued before them, so the
responses of each ID stay in AXI order. An exclusive write whose first beats
are accepted before the fence arrives can leave those beats written while it
is answered with SLVERR. Both counts are held at zero while the target is
fenced or its tile is in reset.

After the fence is cleared, the target issues a new request to the subordinate
only once the port has ended its fence. The port keeps its fence until every
request issued before the fence has left the network side, the clock crossing
and the width converter, and has been presented or answered at the port, and
until every answer has been returned. The end then crosses back to the network
clock through a two-flop synchronizer. New requests wait in the target
interface meanwhile, and none is answered with SLVERR. A fence that is set and
cleared again before the port has seen it still runs this whole sequence.

The intake count covers a subordinate that makes some progress but too little.
Its requests fill the target interface, queue in the mesh and hold the buffers
of their VC on the links toward it, so requests of other tenants that share
those links wait behind them. A target interface whose intake count passes the
stall limit is fenced, its queued requests are answered at once, and the links
drain. Until then a request packet at the intake is taken within the stall
limit plus twice the number of cycles of its wait in which the subordinate
makes progress without refusing anything, plus the cycles of its wait with no
work at the subordinate. A request that waits behind a slow target's packets on a shared VC
advances by at least one packet in that time. For a subordinate that takes one
W beat in 150 cycles, as in the ``slow_target`` case, a wait of 300 cycles
contains about four such cycles (two W beats, an AW and a B), so each packet
adds about eight cycles to the stall limit. The bound of the ``slow_target``
figure, 4 times the stall limit plus 256 cycles, therefore no longer follows
from this argument alone. Those 32 cycles must come out of the 256 cycles that
the figure allows for the drain.

Stall limit values
^^^^^^^^^^^^^^^^^^

The stall limit must be larger than anything a working subordinate does, or a
healthy target can be fenced. Two figures set the minimum:

* Latency (L). A read is held from its AR handshake to its first RVALID, and a
  write from the handshake of its last W beat to its BVALID, whenever nothing
  else is offered. L is the longest such time. The no-progress count also runs
  through it, so L alone is a lower bound for both counts.
* Excess (E). While the subordinate takes the beats of the work ahead of a
  head, E is the largest amount by which its held cycles (refused beats and
  gaps within R bursts) outnumber its other busy cycles over any run of cycles.

You must program 0 or a value of more than L + E. A subordinate that accepts
every beat in the cycle it is offered and sends R bursts without gaps has E of
zero. At a peripheral node L and E are those of the 64-bit port, where such a
subordinate moves a 32-byte beat in four consecutive cycles. With clock
crossing the beats cross at the tile clock's rate, so at a tile clock of
300 MHz a 32-byte beat takes six network cycles on average, two of them held.
The count still falls, because the other four move a beat.

For a subordinate that refuses nothing in a fraction p above one half of its
busy cycles, independently from cycle to cycle, E exceeds k cycles in
a given run with a probability of about ((1 - p) / p)^k. Note that a cycle in
which two channels are offered and either is refused is held. With p = 0.7 this is below 10^-9 for k of
25, so a subordinate that also answers within 40 cycles needs at least 65 and
a limit of 100 leaves it margin. A subordinate that refuses as often as it
accepts has no such bound. A head can then wait for 384 W beats (each class has
two write slots freed by the last W beat of their write, and W beats follow AW
order across both classes, so the oldest write of a class can follow the two
writes of the other, at 128 beats of one byte each), and E can approach the
number of refused cycles among them. The reset value of 4,096 meets the minimum
for such a subordinate with a latency of up to 3,712 cycles. A smaller non-zero
value is accepted and acts as described above.

Regulators
~~~~~~~~~~

With ``HAS_REGULATORS`` set, every initiator port has one token bucket per
traffic class, set by the ``LAT_*`` and ``BULK_*`` node registers. A bucket
holds a balance in bytes, kept to 1/16 byte.

Every network cycle the balance becomes

.. math::

   \min(\text{balance} + \text{RATE}/16 - \text{spend},\ \text{DEPTH})

where ``spend`` is the bytes of a packet of the class that enters the mesh in
that cycle, ``(len + 1) << size`` of its chunk, for a read the size of its
response. The refill of a cycle is therefore never lost to a spend in the same
cycle, and a DEPTH of 0 still gives the configured rate. The balance never
falls below -128 bytes: in soft mode, where packets are not held, a spend that
would take it lower leaves it at -128 bytes.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the balance
   * - Network reset
     - set to DEPTH
   * - ENABLE is 0
     - held at DEPTH, so the bucket is full when ENABLE is written to 1. A
       packet that enters in that cycle is charged.
   * - RATE, DEPTH or the mode written while enabled
     - kept, and lowered to a new, smaller DEPTH

A setting acts from the first cycle in which the register block presents it to
the interface.

A chunk answered locally (decode or firewall error) never enters the mesh and
spends nothing. Tokens are spent only at injection, so requests dropped by a
tile reset have spent none.

In limit mode (SOFT 0) a packet enters the mesh only while the balance is zero
or above, and its spend may take the balance below zero. In any window of
``W`` network cycles a class therefore injects at most
``DEPTH + RATE * W / 16 + 128`` bytes. A packet larger than DEPTH waits only
for a balance of zero, so it is never held for ever, and a DEPTH of 0 still
gives the configured rate. With RATE 0 the class sends until the balance falls
below zero and then waits until RATE is raised, soft mode is selected or the
bucket is disabled. A held packet waits in the initiator interface, never in
the mesh. It never holds back a read of the other class or any response. Three
resources of a port are shared by both classes, so a held class can still
stall the other through them: W beats follow AW order, so a held write stalls
the W beats of every later write; a held class that fills the read or write
table stops new ARs or AWs of both classes; and a transaction waits for live
transactions of its ID in the other class, as listed under Ordering. In soft mode
(SOFT 1) packets are never held, and while the balance is below zero they carry
urgency 0.

Urgency is a 2-bit value in every head flit, and routers and target interfaces
serve higher urgency first within a traffic class. Among packets of equal class
and urgency, a router serves the one injected first, so an initiator far from a
shared target is not served less because its packets merge with nearer traffic
at more routers. A packet of a class whose
bucket is disabled carries urgency 0. Otherwise its urgency is:

.. list-table::
   :header-rows: 1

   * - Condition, first that applies
     - Urgency
   * - Soft mode and the balance below zero
     - 0
   * - Escalated (below), and the balance at least DEPTH/2
     - 3
   * - Escalated, or the balance at least DEPTH/2
     - 2
   * - Otherwise
     - 1

A packet is escalated when ESCALATE is above 0 and it has waited at the head
of its class's injection path for more than ESCALATE cycles in which its
bucket let it pass but the mesh did not take it. Cycles spent waiting for its
own bucket never count, so a regulator never raises the urgency of the
traffic it holds back.

An initiator that sends less than its rate keeps a high balance and so
outranks one that uses its whole share, which lets it catch up. A response
carries the urgency of its request. Urgency never changes the bypass order
between routers, which is static.

The stall counters of a class count the cycles in which a packet of the class
was ready to enter the mesh and was held, by its regulator or for lack of
a credit.

Resets
------

Each domain has an active-low asynchronous reset that is released synchronously
inside the block. No port accepts a transfer while the logic behind it is in
reset. Every READY and VALID that the block drives at a port falls at once when
the port's own domain enters reset, and within five cycles of the port clock
when the other domain of its clock crossing does. A transfer accepted in those
five cycles is discarded with the rest of the crossing's contents. The outputs
stay low until both releases have been synchronized and the two halves of every
crossing FIFO have been cleared together, about 15 cycles of the slower clock
after the later release. Both clocks must run from a reset's release until then.
Neither needs to run while a reset is asserted.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_noc_n`` alone
     - The mesh, the interfaces and the registers return to reset values. Every
       tile port holds its READY and VALID outputs low until the reset ends.
       Transactions in flight get no response, and a target interface drops
       responses that match no live transaction. Reset the tiles with the
       network, or reset the network only while the tiles are idle.
   * - ``tile_rst_n[n]`` alone
     - The node's clock-crossing FIFOs are emptied. The initiator interface
       drops every request that has not taken a table entry, every write with
       incomplete W data and its write buffer, marks its live transactions as
       orphaned and discards their responses when they arrive. The flush
       logs no error for what it drops. The target
       interface answers every transaction outstanding at the tile, and every new
       request until the release of its reset is synchronized, with SLVERR.
       Each chunk is answered on its own, so a write whose chunks arrive on
       both sides of the release can be written in part and still return
       SLVERR. The node's ports accept new transfers once the flush is done and
       the release is synchronized. The flush first sends every request packet
       that has begun to enter the mesh, however long the mesh holds it.
       Without clock crossing the ports open four cycles after the release if no
       packet was entering the mesh. With clock crossing they open once the
       release is synchronized, and transfers accepted before the flush is done
       wait in the crossing.

After either reset the first cycle in which a READY is high can carry a
transfer.

Flow-control guarantees
-----------------------

Every packet is delivered exactly once, with its flits contiguous per virtual
channel. A response always sinks at its initiator, because space for it is
reserved before the request leaves. A head flit that has a credit and a free
output virtual channel wins its output within the head-of-line bound of its
class, given in the router document, and counted in network cycles.

Target figures
--------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - Zero-load latency
     - network cycles from the write of a single-flit packet into the local
       input buffer of the router at node (0,0) to its write into an input
       buffer of the router at node (5,5), on an empty mesh. Both writes
       happen at clock edges, and the figure counts the edges after the first
       up to and including the second. Every build is measured this way, and
       this is what router to router means in the zero-load target
   * - Saturation throughput
     - flits delivered per node per network cycle under uniform random traffic
       at the injection rate beyond which delivered throughput stops rising
   * - Hotspot share
     - bytes delivered to each of the 24 compute initiators from one HBM port in
       20,000 network cycles, divided by the total, against its configured
       share, its bulk RATE divided by the sum of the 24 RATEs. The rates sum
       to at least the port's data rate, so the port is saturated
   * - Isolation latency
     - 99th-percentile latency of the victim's latency-class reads, from AR
       handshake to last R beat at the victim's port, in network cycles, under
       the aggressor scenario minus the same figure with the mesh otherwise idle

Register map
------------

The register block is an APB4 subordinate on ``clk_noc`` with 16-bit byte
addresses and 32-bit data. It answers every access in its first access cycle.
A read returns the value of the register in the read's setup cycle.
PSTRB selects the bytes written. A read or write at an address not listed
returns PSLVERR with zero data. A write to a read-only field is ignored. PREADY
stays low while the network is in reset. The C header ``rtl/wp_regs.h`` gives
every offset and field below.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x5750_0100``
   * - ``0x0004``
     - ``BUILD``
     - RO
     - [2:0] MESH_X, [5:3] MESH_Y, [8:6] HOP_LIMIT, [9] HAS_REGULATORS,
       [10] HAS_CDC
   * - ``0x0008``
     - ``FW_CTRL``
     - RW
     - [0] ENABLE (1)
   * - ``0x000C``
     - ``AGING``
     - RW
     - [9:0] LATENCY threshold (32), [25:16] BULK threshold (128), in cycles
   * - ``0x0010``
     - ``STALL_LIMIT``
     - RW
     - [19:0] LIMIT in network cycles (4096), 0 disables the fence. A
       non-zero value must exceed the minimum given under Target fence
   * - ``0x0014``
     - ``IRQ_ENABLE``
     - RW
     - [0] ERROR_LOG (1), [1] FENCE (1)
   * - ``0x0020``, ``0x0024``
     - ``DRAIN_LO``, ``DRAIN_HI``
     - RO
     - one bit per node, nodes 0 to 31 then 32 to 35: packets injected before
       the last firewall write are still in flight (0)
   * - ``0x0028``, ``0x002C``
     - ``ERR_PENDING_LO``, ``ERR_PENDING_HI``
     - RO
     - one bit per node: the node's error log holds an error (0)
   * - ``0x0030``, ``0x0034``
     - ``FENCED_LO``, ``FENCED_HI``
     - RW1C
     - one bit per node: the target is fenced (0)

.. list-table:: Firewall regions, ``0x0100 + r * 0x10`` for r = 0 to 15
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - ``+0x0``
     - ``REGION_BASE``
     - RW
     - [27:0] first page, address bits 39 to 12 (0)
   * - ``+0x4``
     - ``REGION_LIMIT``
     - RW
     - [27:0] last page, inclusive (0)
   * - ``+0x8``
     - ``REGION_CTRL``
     - RW
     - [0] ENABLE (0)
   * - ``+0xC``
     - ``REGION_MASK``
     - RW
     - [7:0] READ tenants, [15:8] WRITE tenants (0)

Every write to ``FW_CTRL`` or to a region register starts a drain period at
every initiator port.

.. list-table:: Node registers, ``0x1000 + n * 0x100`` for node n
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - ``+0x00``
     - ``TENANT``
     - RW
     - [2:0] tenant (0)
   * - ``+0x04``
     - ``CLASS_THRESHOLD``
     - RW
     - [3:0] AxQOS at or above this is latency class (8)
   * - ``+0x10``
     - ``ERR_ADDR_LO``
     - RO
     - [31:0] address bits 31 to 0 of the first error (0)
   * - ``+0x14``
     - ``ERR_ADDR_HI``
     - RO
     - [7:0] address bits 39 to 32 (0)
   * - ``+0x18``
     - ``ERR_INFO``
     - RO, W1C
     - [7:0] AXI ID, [10:8] tenant, [14:12] kind, [30] OVERFLOW, [31] VALID
       (0). Writing 1 to bit 31 clears the whole log.
   * - ``+0x1C``
     - ``ERR_COUNT``
     - RO
     - [15:0] errors since the log was cleared, saturating (0)
   * - ``+0x20`` to ``+0x28``
     - ``LAT_RATE``, ``LAT_DEPTH``, ``LAT_CTRL``
     - RW
     - latency-class regulator: [15:0] bytes per 16 cycles, [19:0] bucket depth
       in bytes, [0] ENABLE, [1] SOFT mode, [27:16] escalation time (0)
   * - ``+0x30`` to ``+0x38``
     - ``BULK_RATE``, ``BULK_DEPTH``, ``BULK_CTRL``
     - RW
     - bulk-class regulator, same fields (0)
   * - ``+0x40`` to ``+0x50``
     - ``LAT_COMPLETED``, ``LAT_LATENCY_SUM_LO``, ``LAT_LATENCY_SUM_HI``,
       ``LAT_LATENCY_MAX``, ``LAT_STALL``
     - RO
     - latency-class counters (0)
   * - ``+0x60`` to ``+0x70``
     - ``BULK_COMPLETED`` and the same four
     - RO
     - bulk-class counters (0)

The error kind is 1 for a read decode error, 2 for a write decode error, 3 for a
read firewall error and 4 for a write firewall error. The logged address is the
burst's start address for a decode error, and the address of the first beat of
the first failing chunk for a firewall error. The log keeps the first
error after it was cleared. A later error increments the count and sets
OVERFLOW. ``irq_error`` is high while any enabled log holds an error or any
target is fenced, with the matching ``IRQ_ENABLE`` bit set.

``ERR_COUNT`` includes the first error, so it reads 1 after one error. An
error or counter event in the same cycle as a clear is counted after the clear.
``FENCED`` bits are set when a target becomes fenced, not while it stays fenced,
and writing 1 to a bit pulses the fence clear even when the bit reads 0. The
clear reaches the target interface in the cycle after the write's access cycle.
A fence that the target shows (the first row of the table under Target fence)
in or before that cycle is ended by the clear and never sets the bit, so it
raises no interrupt. A fence that would first show in the next cycle does not
start, and one that first shows later stands and sets the bit. Status inputs
are registered, so an event is visible to a read two cycles later. Node blocks
of nodes beyond the mesh and unaligned addresses return PSLVERR.

The counters of a class count transactions of that class completed at the
node's initiator port, the sum and maximum of their latencies (network cycles
from the AR or AW handshake to the last R beat or the B handshake inside the
block, as the difference of the two cycle numbers), and the cycles in which a packet of the class was ready to enter the
mesh and could not. The completed and stall counters are 32 bits wide and the
sum is 48 bits wide. All three wrap. Any write to ``*_COMPLETED``
clears the four counters of that class. Registers of a node without an
initiator port read as zero and ignore writes. Regulator registers read as zero
when ``HAS_REGULATORS`` is 0.
