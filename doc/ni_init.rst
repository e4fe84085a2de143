Initiator network interface
===========================

``wp_ni_init`` turns the AXI4 transactions of one initiator port into request
packets and restores AXI order for their responses. It runs on the network
clock, accepts one AR and one AW per cycle and keeps 64 reads and 32 writes
outstanding. Ports and packet format are given in the microarchitecture
document (Initiator network interface, Packets).

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wp_ni_rob_rd_table``
     - AR queue (2 entries), address decode, traffic class, 64-entry read
       table with ID links, selection of the next transaction for R
   * - ``wp_ni_rob_rd_chunk``
     - request RAM (64 words of 81 bits), one queue of accepted reads per
       class in acceptance order (64 entries each), one 3-entry ready queue
       and one chunk walk per class, slot allocation, one 2-entry chunk queue
       per class
   * - ``wp_ni_rob_slots``
     - state of the 64 data slots: free, filled, in flight, orphaned, drain
       mark, chunk beat plan, link to the next slot, per-word response codes
   * - ``wp_ni_rob_rpath``
     - R beat sequencer, data RAM read, lane masking, response merge, 4-entry
       R queue
   * - ``wp_ni_rob_rsp``
     - intake of response flits from both classes, RAM writes, slot fills and
       write responses
   * - ``wp_ni_rob_wr_table``
     - AW queue (2 entries), decode, class, 32-entry write table with ID
       links, chunk counters, response merge, B register
   * - ``wp_ni_init_wbuf``
     - queue of accepted writes in AW order, W beat placement, flit
       assembly and WRAP hold registers, two chunk buffers of four flits
       (data in a RAM of 8 words of 256 bits, strobes in flops)
   * - ``wp_ni_init_inject``
     - one per class: choice between read and write chunks, firewall check,
       head build, output register
   * - ``wp_ni_init_decode``, ``wp_ni_init_fw``
     - address decode from per-kind node lists built at elaboration, and the
       16-region firewall check
   * - ``wp_ni_init_stat``
     - completion queue and stall pulse of one class
   * - ``wp_qos_reg``
     - token bucket and urgency of each class (only with ``HAS_REGULATORS``)
   * - ``wp_ram_1r1w``
     - reorder buffer data array, request RAM and write buffer RAM (see
       Memories)

Package ``wp_ni_init_pkg`` holds the internal types and the chunk and beat
functions shared by the read and write paths. It must be compiled after
``wp_pkg`` and ``wp_axi_pkg``.

Tables and storage
------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Allocated
     - Freed
   * - Read table
     - 64 entries
     - at AR acceptance, lowest free entry
     - when the last beat of the read is issued toward R
   * - Data slots
     - 64 of 128 bytes (four RAM words each)
     - per read chunk, lowest free slot, in AR acceptance order within a
       class
     - when the last beat of the chunk is issued toward R, or when the
       response to an orphaned slot arrives
   * - Write table
     - 32 entries
     - at AW acceptance, lowest free entry
     - at the B handshake, or when an orphaned entry has no chunk in flight
   * - Write buffer
     - 2 chunks of 4 flits with 128 strobes
     - when the first beat of a chunk arrives
     - when the tail flit enters the output register, or when the chunk is
       dropped

Memories
--------

Every array of more than 4,096 bits, and the data of the write buffer, sit
behind ``wp_ram_1r1w``. Read data appears one cycle after the read enable. It
is defined only in that cycle and only if the address was not written in the
same cycle. Every read is therefore made in the cycle before its data is
used, and never of an address that is being written.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Accesses per cycle
     - Written
     - Read
   * - Reorder buffer data
     - 256 x 256
     - 1 write, 1 read
     - by each response data flit
     - by each R beat that is not answered locally
   * - Read requests
     - 64 x 81
     - 1 write, 1 read
     - at AR acceptance, at the new entry
     - for the oldest queued entry of a class while its ready queue has room,
       one class per cycle
   * - Write buffer data
     - 8 x 256
     - 1 write, 1 read
     - when the last beat of a flit is in
     - by the injection stage of the head chunk's class, in the cycle before
       it loads a data flit

The remaining arrays are kept in flops, because none is larger than 4,096
bits. The largest are the slot response codes (64 x 64 bits), the queue of
accepted writes (32 x 86 bits) and the slot beat plans (64 x 36 bits).

A response packet carries the slot (reads) or the write-table entry (writes)
in its ``tag``. Every slot is allocated before its request is offered, so
response flits are always accepted. ``ni_node_rsp_ready`` is low only in a
cycle in which the other class delivers a flit, because the RAM has one write
port.

Pipeline
--------

Reads pass through these stages:

1. The AR is written into the 2-entry AR queue. ARREADY is high while the
   queue has room, so it depends on no table state.
2. At the queue head the start address is decoded, AxQOS is compared with the
   class threshold, and a free entry and the youngest live entry of the same
   ID are found. The entry is written and the request is queued for chunking.
3. The request is written into the request RAM. It passes straight into
   the 3-entry ready queue of its class when that class has no entry queued
   for the RAM, no RAM read in flight and a free place in the ready queue.
   Otherwise its entry is queued, and the oldest queued entry of a class is
   read from the RAM while the ready queue's occupancy plus the class's read
   in flight is below 3, one read per cycle, alternating between the
   classes. Its data enters the ready queue in the next cycle, so a read in
   flight always has its place.
4. Each class has its own chunk walk over the oldest request of its ready
   queue. One walk per cycle takes a chunk, alternating when both are ready.
   It allocates the lowest free slot, records the chunk's beat plan in the
   slot, links the slot to the previous chunk of the read and queues the
   chunk for its class.
5. The injection stage of the class waits for the regulator's pass, checks
   the firewall and either loads the head flit into its output register or
   answers the chunk locally.
6. Response data flits are written into the slot's RAM words. The slot is
   filled when the tail flit is written.
7. The R sequencer walks the slots of a selected read, one beat per cycle,
   reads the RAM and places the beat on its lanes in the next cycle. A beat
   is issued only while the 4-entry R queue's occupancy plus the beat in
   flight from the RAM is below 4. Beats leaving the queue in the same cycle
   are not counted, which costs no rate because RREADY high keeps the queue
   near empty.

Writes use the same first two stages. The W beats of the oldest write are
placed by address into a 256-bit assembly register, and each flit is written
into the free chunk buffer of the write buffer RAM with its last beat. The
macros have no byte mask, so a WRAP chunk, whose beats come back to its start
flit at the end, keeps that flit in a hold register until then. A complete
chunk is offered to the injection stage of its class. Head, then data flits,
leave one per cycle.

The two chunk buffers drain in AW order. Only the chunk at the head is
offered, and it stays at the head until its tail flit is loaded or it is
dropped, so only one injection stage uses the RAM read port at a time.
That stage reads data flit 0 in every cycle in which the chunk waits, and
during its body it reads the flit that its next load takes (the next flit
when the node takes the current one, the same flit again otherwise). Note
that a held write therefore also holds a write of the other class
behind it, as the Regulator section states.

Throughput
----------

The interface moves one request flit and one response flit per cycle. R
beats leave one per cycle within a read, and the R sequencer spends one cycle
loading the first slot of each read, which matches the five response flits
that a read of 128 bytes brings for its four beats. One class on its own
starts a read of one chunk only every second cycle (see the chunk queue rule
below), so single-chunk reads reach one request per cycle only with both
classes active. The ``throughput`` case of ``make test-ni_init`` measures
these rates.

.. list-table::
   :header-rows: 1

   * - Stream
     - Measured
   * - Read requests, both classes, 64 reads
     - 64 flits in 63 cycles (both stream registers hold a flit at the
       start)
   * - Read requests, one class, 32 reads of one chunk
     - 32 flits in 62 cycles
   * - Response flits, 64 reads of 128 bytes
     - 320 flits in 320 cycles
   * - R beats, 64 reads of 128 bytes
     - 256 beats in 317 cycles
   * - R beats, 16 reads of 512 bytes
     - 256 beats in 270 cycles
   * - Write flits, 16 writes of 128 bytes
     - 80 flits in 80 cycles

Ordering and allocation rules
-----------------------------

* A new read entry links to the youngest live entry of its ID, found by
  comparing the 64 ID fields with the ID at the queue head. It becomes
  eligible for R only after its predecessor has issued its last beat. Writes
  do the same over 32 entries for B.
* A read becomes eligible for R when all of its chunks have left the
  injection stage, its first chunk is filled and it has no live predecessor.
  One read at a time is sequenced and its beats are never interleaved with
  another read's. A read that is held by its regulator part-way therefore
  never stops R.
* A chunk walk starts a new read only when its class's chunk queue is empty.
  A class then holds slots for unsent chunks of one read at most, and a read
  of up to 4 KiB needs at most 32 slots, so each class can always gather the
  slots of its largest read and the slots cannot deadlock, even while the
  other class is held.
* Among eligible reads (or writes for B) the next one is chosen by round
  robin over the table entries.
* When the live entries of an ID belong to the other traffic class, the
  request stays at the head of its queue until they have finished, and
  ARREADY or AWREADY drops once the queue is full.
* Each class queue offers read and write chunks alternately when both are
  waiting.

Chunks
------

Bursts are split as the interface specification states (Chunks). A WRAP burst
of more than 128 bytes is walked window by window in wrap order from its start
address, so its first and last chunks lie in the same window. An exclusive
access within the AXI limits always fits one 128-byte window and therefore
travels as one chunk. An exclusive FIXED burst of more than four beats is
split like any FIXED burst. The head carries AxQOS with bit 3 set for the
latency class, and ``inject_time`` is the network cycle in which the head was
loaded into the output register. The urgency is the regulator's in that
cycle, or 0 without regulators.

Errors and the firewall
-----------------------

* A read with an unmapped start address takes an entry and slots like any
  other read. Its chunks are answered with DECERR at the injection stage and
  one decode error event is logged at acceptance. A write with an unmapped
  address has its W beats assembled and dropped, and gets one B with DECERR.
* The firewall checks a chunk in the cycle it is loaded into the output
  register, against the regions in force in that cycle. The check is final:
  the flit stays valid until the node takes it.
* A refused read chunk is answered with SLVERR beats and zero data. The first
  refused chunk of a read logs one firewall event.
* A refused write chunk is dropped with every later chunk of the write. Their
  W beats are still accepted. The write gets one B with the most severe code
  of the responses received and SLVERR. One event is logged per write.
* ``ni_regs_drain_busy`` rises two cycles after a ``regs_ni_fw_written``
  pulse if any packet was in flight or offered in the pulse cycle or the cycle
  after it, and falls when the responses to all of them have arrived. A packet
  offered before the region write counts as injected before it.
* Error events from the four sources (read decode, write decode, one per
  injection stage) are held one per source and leave one per cycle.

Tile reset
----------

When ``tile_rst_sync_n`` falls, every AXI ready and valid drops and every
stage stops. Packets already offered on a stream, and the data flits of a
write whose head has been offered, are sent. Then a one-cycle flush clears the
following read and write state:

* the AR and AW queues, and the queue of accepted writes
* the per-class queues of reads waiting for the request RAM, the ready
  queues and the chunk walks
* the chunk queues and the write buffer
* the R sequencer, its beat in flight and the R queue

No request RAM read is started in the flush cycle, and the data of a read
started in the cycle before is discarded with the ready queues. A freed read
entry is therefore named by no queue, and a new read can take it at once.
The flush frees every read entry and every slot not in flight, marks the
slots in flight as orphaned and marks every live write entry as orphaned
with its count of chunks in flight. Responses to orphaned slots and entries
are discarded and free them. The ports open in the first cycle in which
``tile_rst_sync_n`` is high after the flush. A network reset clears
everything.

Regulator
---------

With ``HAS_REGULATORS`` set, ``wp_qos_reg`` keeps one token bucket per class
as the interface specification states (Regulators). Without it no regulator
is elaborated, every chunk passes and the urgency is 0.

The injection stage of a class offers the regulator the chunk at its head.
In limit mode a chunk that would enter the mesh is picked only while the
class's pass bit is high, so a held chunk waits in the chunk queue or the
write buffer, never in the output register or the mesh. A decode error
chunk, and a later chunk of a write the firewall has already refused, are
answered at once without a pass. A chunk that the firewall refuses is only
known when it is loaded, so it waits for the pass like the others and then
spends nothing.

A packet counts as entering the mesh in the cycle its head is loaded into
the output register, because from there it is always sent, also across a
tile reset. In that cycle it spends ``(len + 1) << size`` bytes of its chunk
and its head takes the class's urgency. Chunks dropped by a tile reset were
never loaded and spend nothing.

A held class never stops the other class's reads or any response. Note that
AXI W beats follow AW order, so a held write also holds the W beats of every
later write, of either class, once both chunk buffers are full. The read and
write tables are shared as well, so a held class that fills a table stops new
ARs or AWs of both classes until its own packets leave.

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - Refill and spend in one cycle
     - the balance is raised by RATE and lowered by the spend, then clipped
       to DEPTH, so the refill of a spend cycle is never lost
   * - Lowest balance
     - -128 bytes. In soft mode a spend that would go lower leaves the
       balance at -128 bytes
   * - Fill
     - after a network reset, and in the first cycle with ENABLE set, the
       balance is the DEPTH of that cycle
   * - Escalation wait
     - counts the cycles in which a packet waited at the head of the class
       with the pass bit high (held by the network), saturating at 8191. Cycles
       held by its own bucket neither count nor restart the count. It
       restarts when a packet is loaded or the head empties
   * - Settings
     - the balance follows a setting from the first cycle the register block
       presents it. The pass and urgency are registered from the balance and
       settings of the cycle before, so they show a new setting one cycle
       later, and a packet can still leave on the pass of the old mode in the
       cycle a mode write lands

The pass and urgency come straight from flops. The balance is 26 bits in
1/16 byte, and the next balance is chosen from candidates formed side by
side (refilled, and refilled and spent, each compared with DEPTH, DEPTH/2
and the floor), so the late spend and the DEPTH clip only steer muxes.

Statistics
----------

Each class has a completion queue of eight latencies, because a read and a
write can finish in the same cycle. A read's last beat and a B are only
started while the queue of their class holds at most one entry. The stall
pulse of a class is high in each cycle in which its stream is valid and not
ready, and in each cycle in which a chunk of the class is ready at a free
injection stage and held by its regulator.

Checkers
--------

``wp_ni_init_checker`` is bound into every ``wp_ni_init`` and asserts:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``ar_stable``, ``aw_stable``, ``w_stable``, ``r_stable``, ``b_stable``
     - valid held until ready with stable payload on all five AXI channels
   * - ``closed_in_reset``
     - no AXI ready or valid while the tile is in reset
   * - ``wlast_position``
     - WLAST on the last beat of each write
   * - ``r_last``, ``r_known``, ``r_interleave``
     - RLAST on exactly the (AxLEN+1)-th beat of each read, no R beat without
       an accepted AR, no interleaving on R
   * - ``stream_stable``, ``stream_head_first``, ``stream_vc``
     - flit held until taken, flits of a packet contiguous on each stream, VC
       of the class
   * - ``rsp_sinks``, ``rsp_ready_only_with_valid``
     - a waiting response flit is taken every cycle by one of the streams
   * - ``reg_limit_pass``, ``reg_known``, ``reg_head_urgency``,
       ``reg_urgency_zero``
     - no packet enters the mesh in limit mode without the pass, pass and
       urgency known after reset, the head carries the urgency of its
       loading cycle, and urgency 0 without regulators
   * - ``ram_no_read_of_write``, ``req_read_live``,
       ``wbuf_read_only_full``, ``wbuf_one_reader``
     - no RAM reads an address written in the same cycle, the request RAM
       is read only for a live read entry, and the write buffer RAM only
       from a complete chunk and by one injection stage at a time
   * - ``ready_push_room``, ``r_push_room``
     - the data of a request RAM read always finds a place in its ready
       queue, and a beat read from the data RAM a place in the R queue
   * - ``flush_clears_reads``
     - after a tile reset flush no read is queued for the request RAM,
       waits in a ready queue, is walked, is read from the request RAM or is
       sequenced toward R
   * - ``in_flight_not_free``, ``no_rsp_to_free_slot``,
       ``no_codes_to_free_slot``, ``alloc_only_free``, ``read_only_filled``,
       ``rd_alloc_only_free``, ``wr_alloc_only_free``,
       ``no_rsp_to_free_write``, ``read_count``
     - slot and table invariants: no response or RAM read for a free or
       unfilled slot, allocation only of a free slot or table entry, no write
       response for a free entry

The hold checks are off while the interface sees the tile in reset, so a hold
that ends in the cycle in which the interface sees the reset is accepted. With
clock crossing the crossing drops its valids in that cycle. In the minimum build
the tile drops its valids two cycles before the interface sees its reset, so
there ``ar_stable``, ``aw_stable`` and ``w_stable`` are checked two cycles late
and also accept a hold that a tile reset ends within those two cycles. The
checker takes the build from its ``HAS_CDC`` parameter. The bind sets it from
the ``WP_HAS_CDC`` define, which the harness build defines from the top
parameter of the same name, and the unit testbench, which moves its valids and
the tile reset together, leaves it at the default build. The node checker stops
a run in which the define differs from the node's own ``HAS_CDC``.

``wp_qos_reg_checker`` is bound into every ``wp_qos_reg`` and asserts:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``limit_never_negative``, ``limit_pass_follows_balance``
     - in limit mode (as set in the cycle before) a packet spends only from a
       balance of zero or more, and the pass is high exactly when the balance
       is zero or more
   * - ``balance_floor``, ``balance_depth``
     - the balance stays within -128 bytes and the DEPTH it was clipped to
   * - ``outputs_known``, ``disabled_urgency``
     - pass and urgency are known after reset, and a bucket disabled in the
       cycle before passes with urgency 0

Testbench
---------

``dv/ni_init`` drives the interface with a reference model written from the
interface specification. A target model answers request packets in random
order after random delays, holds the memory and checks every head (source,
destination, tenant, class, chunk window, data flit count). Expected R data,
codes and order and B codes come from the model. A bucket model of each class,
written from the interface specification, follows every settings write and
every head seen at the node. It checks that no head leaves in limit mode with
a negative balance and that each head carries the urgency of its balance. Run it with
``make test-ni_init`` (``SEED`` selects the seed).

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``random``
     - 1,500 random reads and writes over six IDs and four targets, all burst
       types, narrow and unaligned, exclusive, 3% decode errors, random
       backpressure everywhere, then memory and statistics checks
   * - ``same_id_reverse``
     - two reads with one ID to two targets, answered newest first
   * - ``tables_full``
     - 64 reads of 256 bytes and 32 split writes with responses held. AR and
       AW must stay ready until both tables are full, and no further read is
       taken
   * - ``throughput``
     - 64 reads of 128 bytes over both classes, then their 320 response
       flits and 256 R beats, then 16 reads of 512 bytes and 16 writes of
       128 bytes, each stream held until the stages and RAMs ahead of it are
       full and then released. Request and response flits must leave one per
       cycle, and R beats one per cycle apart from one load cycle per read.
       Then 32 reads of one chunk in one class, at least one request every
       second cycle
   * - ``write_table_full``
     - 32 writes of 256 bytes with responses held, then a 33rd write with the
       ID of live writes and, in a second round, with a new ID. The 33rd write
       must not be injected until an entry frees, and every B must follow AW
       order per ID once the responses are released
   * - ``bursts``
     - directed narrow, unaligned, WRAP, FIXED and exclusive reads and writes
   * - ``decode_err``
     - same-ID reads and writes with 30% decode errors, and the logged count
   * - ``fw_write``
     - a four-chunk write whose region is revoked after the first chunk while
       W is stalled, with the drain status and the written bytes
   * - ``fw_read_held``
     - two reads held at injection across a region change
   * - ``tile_reset``
     - tile reset in mid-traffic with a read waiting before its table entry
       and a write without W data, then an access in the first cycle after
       the release
   * - ``reg_limit``
     - bulk reads and writes in limit mode (4 bytes per cycle, DEPTH 1024)
       with a backlog, then 40 latency reads that must finish while the bulk
       class is held. The bulk bytes must reach 80% of the budget and stay
       within it over every window
   * - ``reg_soft``
     - both classes in soft mode at low rates. Nothing is held, and bulk
       packets sent below zero carry urgency 0
   * - ``reg_rate_zero``
     - RATE 0 with DEPTH 300 and a four-chunk read first. Exactly three
       chunks leave, the stall counter counts every held cycle, latency reads
       finish, and raising RATE, soft mode or ENABLE 0 each release the rest
   * - ``reg_large``
     - 128-byte chunks with DEPTH 0 and 64 at 4 bytes per cycle. The class
       keeps its rate within 10%
   * - ``reg_settings``
     - random traffic while both buckets are rewritten 24 times (RATE, DEPTH
       smaller and larger, mode, ENABLE, ESCALATE)
   * - ``reg_tile_reset``
     - tile reset with a backlog of eight bulk reads and a write held at
       RATE 0. They never reach the node, the balance is not refilled, and
       an access in the first cycle after the release goes through. Eight
       latency reads then take the freed entries while the bulk class stays
       at RATE 0. Once the rate is raised, only the four new bulk packets
       leave
   * - ``reg_escalate``
     - packets held by their own bucket never escalate, and a packet held
       behind a blocked stream with the pass reaches urgency 3
