Target network interface
========================

``wp_ni_targ`` turns request packets from the mesh into AXI4 bursts on the
node's 256-bit subordinate port and returns the responses as packets. It runs on
the network clock, and the tile port reaches it through the clock crossing. Its
ports and packet format are given in the microarchitecture document (Target
network interface, Packets).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wp_ni_targ``
     - Top level, fence counter, write response register, network cycle counter
   * - ``wp_ni_targ_pkg``
     - Internal types and the beat arithmetic shared by the W and R paths
   * - ``wp_ni_targ_intake``
     - One per class: head decode, command queue, two write slots of four data
       flits and 128 strobes each, and the urgency choice among the slots
   * - ``wp_ni_targ_cmd_queue``
     - Command queue of four entries: reads to issue, served in urgency order,
       and requests to answer, served in arrival order
   * - ``wp_ni_targ_issue``
     - AR and AW selection, table and buffer allocation, AR and AW registers
   * - ``wp_ni_targ_wgen``
     - W beats in AW order from the write slots
   * - ``wp_ni_targ_table``
     - Tracking table, used once for reads and once for writes
   * - ``wp_ni_targ_rdata``
     - R pipeline, flit assembly, the response assembly buffer RAM and its
       shared read port
   * - ``wp_ni_targ_inject``
     - One per class: response packet sequencer, fetch register, output queue
       and the queue of direct answers

Your file list must place ``rtl/ni/ni_targ.f`` after ``wp_pkg``,
``wp_axi_pkg`` and ``rtl/common``. The list starts with ``wp_ni_targ_pkg``.

Requests
--------

Each class stream feeds its own intake, so a full bulk queue never holds back a
latency request. A read head is placed in the command queue. A write head and
its data flits are placed in a write slot, and the write becomes eligible for
issue only when its tail flit has arrived, so W beats never wait on the mesh.
A head taken while the target answers every request is placed in the command
queue marked to answer (Fence and reset).

The AXI ID is ``{src, axi_id}``. The address, length, size, burst, lock, cache
and protection fields are copied from the head. AxQOS bit 3 is set for the
latency class and cleared for the bulk class, and bits 2 to 0 are taken from
the head, so a subordinate that serves higher AxQOS first serves the latency
class first.

A read is issued only when it holds a read table entry and an assembly buffer,
and a write only when it holds a write table entry and a place in the W job
queue. One AR and one AW can be issued per cycle. A latency-class request is
issued ahead of a bulk one whenever both are ready.

Within a class, reads are chosen from the command queue entries not marked to
answer and writes from the complete write slots. Only the oldest waiting request
of each AXI ID ``{src, axi_id}`` takes part, so a request is never issued ahead
of an older one with the same ID. Of those, the one with the highest urgency in
its head is issued, and the oldest among equals. A marked entry never reaches
the subordinate, so no read waits for it. Each unmarked queue entry and each
slot records at arrival which older ones share its ID, and the record is
cleared as they leave, so the choice needs no ID compare. Each W beat takes
its data from the data flit of its address (INCR and WRAP) or of its beat
number (FIXED), and its strobes are the packet's strobes limited to the beat's
own byte lanes.

Tracking table
--------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - HBM port
     - Other nodes
     - Held for the latency class
   * - ``RD_ENTRIES``
     - 64
     - 16
     - a quarter
   * - ``WR_ENTRIES``
     - 32
     - 16
     - a quarter
   * - Assembly buffers (``RD_ENTRIES / 2``)
     - 32
     - 8
     - an eighth

Each entry holds the response fields, the chunk's low address bits and burst
shape, an ``oldest`` bit, a ``has_next`` bit and the index of the next entry
with the same AXI ID. A new entry is linked behind the youngest live entry of
its ID. A response beat is matched by comparing its ID with every entry that
is in the chain and marked oldest, which finds at most one entry. When the last
beat or the B response of an entry arrives, the entry leaves the chain and its
successor becomes the oldest. An entry is freed only when its response packet
has been fetched and it has left its chain, so an answered entry can outlive
its packet (Fence and reset). The bulk class takes an entry only while more
than the reserve are free. The free count is registered, so it lags one
allocation, and one allocation is subtracted to make up for it.

Responses
---------

A read beat is registered at the port, matched against the table in the next
cycle and placed in its data flit in the cycle after. The beats of one data
flit are merged on their byte lanes into an assembly register that starts from
zero, and the flit is written into the buffer RAM with its last beat, so lanes
that no beat touched are zero. A WRAP burst that starts inside a flit of a
container wider than one flit comes back to that flit with its last beats. Its
first visit is held in a second register and merged into the final write. The
merge needs the beats of a burst to arrive together, which the subordinate
requirement above ensures.

The response code of each 4-byte word is the most severe code (DECERR, SLVERR,
OKAY, EXOKAY) of the beats that touched it. The codes of a read are gathered
in a register over its burst and stored in a register array with its last
beat. Words that no beat touched read EXOKAY. RREADY is held high outside reset
because every issued read owns its buffer, so a blocked bulk response never
stalls the R channel for a latency read. BREADY is held high as well because a
B response is kept in its table entry until its packet is sent.

Each class has its own sequencer. It picks, round robin, among complete reads,
completed writes and direct answers of its class. A read response has a head
with the codes in ``side`` followed by ``data_flits`` data flits. A write
response is one flit with the B code in ``side`` bits 1:0. ``tag``,
``axi_id`` and ``urgency`` are returned unchanged, ``dst`` is the request's
``src`` and ``inject_time`` is the target's network cycle counter. AxLOCK and
EXOKAY pass through unchanged.

Response assembly buffers
-------------------------

The buffers are one RAM of ``BUFFERS`` x 4 rows of 256 bits behind
``wp_ram_1r1w``, with one write and one read port. A row is addressed by the
buffer index joined to the data flit number. The RAM returns data only in the
cycle after a read enable, and never for a row written in the same cycle. A
buffer is read only after its last beat has been written, so the two ports
never meet on one row.

.. list-table::
   :header-rows: 1

   * - Array
     - HBM port
     - Other nodes
   * - Data RAM
     - 128 x 256 bits
     - 32 x 256 bits
   * - Codes register array
     - 32 x 64 bits
     - 8 x 64 bits

The two sequencers share the read port, which is granted round robin between
them. A head flit, a write response and a data flit of an answered read take
no read. A sequencer passes every flit through a fetch register, where the
read data is filled in one cycle after the grant, into an output queue of two
flits. It sends a flit only when the queue has room for it after the flit in
the fetch register, counting a flit that leaves the queue in the same cycle,
so each class can send one flit per cycle and a fetched flit is never dropped.
The node injects at most one flit per cycle across its four streams, so the
shared read port does not limit the response rate. The buffer is released, and
the entry's response marked sent, when the last flit enters the fetch register,
after its read has been issued. The entry itself stays allocated until it has
also left its chain.

Read throughput
---------------

An HBM port's reads in flight are limited by its 32 assembly buffers of 128
bytes, 28 of them available to the bulk class. A buffer is held from AR issue
until the last flit of the response is fetched, which is the memory latency
plus about twelve cycles. At a memory latency of 100 cycles the 28 bulk buffers carry
about one beat per cycle, and the response injection limits a stream of full
128-byte chunks to 0.8 beats per network cycle (five flits per four beats).
The tile port at 300 MHz delivers at most 0.67 beats per network cycle, so the
buffers do not limit the port. The figure is measured by the ``stream`` case
of the unit testbench.

The synthesis document (Arrays of a node) gives the macros that hold the
buffers.

Fence and reset
---------------

Two counters can set the fence. Both watch the handshakes on
``node_ni_count_port`` instead of the interface's own port. The node connects
the interface's own port there, except at a peripheral node, where it connects
the 64-bit side of the width converter. The converter's 256-bit side is ready
for W only on the last 64-bit beat of a 256-bit beat and valid on R only on the
64-bit beat that completes one, so it would show three held cycles for every
32-byte beat that the subordinate takes at full rate.

* The stall counter counts network cycles in which an AXI valid is high or a
  table entry waits for the subordinate, and no AR, AW, W, R or B transfer
  takes place. Any transfer clears it. The fence is set when it reaches
  ``stall_limit``.
* A wait counter per class runs while the head flit at the request stream is
  valid and not taken, and restarts with every head. It goes up in a cycle in
  which the subordinate holds the port back and down, to no less than zero, in
  any other cycle with work at the port, as the interface specification
  (Target fence) defines. The fence is set when the count of a waiting head
  passes ``stall_limit``, which catches a subordinate that makes some progress
  but too little. The age of a packet in the mesh (``inject_time``) plays no
  part, so a target that takes late requests at once is never fenced.

The port is held back when an AR, AW or W valid is high without its ready, or
when no valid is high, an ID chain holds an entry and neither RVALID nor BVALID
is high. Any other cycle in which the stall counter has something to wait for
(an AXI valid high or an entry in an ID chain) counts down. A head that waits
only for entries or buffers freed by the response sequencers therefore leaves
the count unchanged, because the subordinate owes nothing then. No separate
filter for the response path is needed. The hold and the work condition come
from the ID chain reductions, so both are registered, and a cycle at the port
changes the count one cycle later if the head still waits.
``assert_fence_wait_paused``, ``assert_fence_wait_counted`` and
``assert_fence_wait_reduced`` of the checker check that the count holds, rises
and falls in those cycles, and ``assert_fence_stall_zero`` and
``assert_fence_wait_zero`` that both counters are zero in the cycle after a
``stall_limit`` of 0.

The wait compare is registered, so ``ni_regs_fenced`` rises three cycles after
the held cycle that takes the count past the limit, and two cycles after the
stall counter reaches it. Both counters are held at zero while the target is
fenced, its tile is in reset or ``stall_limit`` is 0. A limit of 0 also masks
the wait compare, because that compare always holds against 0 and would
otherwise leave ``wait_over_q`` set for the first non-zero limit written.
``ni_regs_fenced`` stays set until ``regs_ni_fence_clear``. While the target is
fenced or ``tile_rst_sync_n`` is low:

* every entry still waiting for the subordinate is answered with SLVERR (reads
  with zero data and every word SLVERR, at full length),
* every queued request and every new request head is answered directly through
  a small queue in the sequencer, without a table entry, and the data flits of
  a new write are dropped, so the request streams keep draining,
* no new AR or AW is issued.

A request head taken in this state is placed in the command queue marked to
answer, a write without its data flits. The mark stays when the fence is
cleared or the release is synchronized, so such a request is always answered
and never issued. A marked entry is served only when it is the oldest of its
queue, so the entries behind it wait while the answer queue is full. A request
queued before the state began, a read in the command queue or a write in a
slot, is answered if its turn comes while the state lasts and issued
otherwise.

No new AR or AW is issued either while the port fence handshake (Port fence)
is under way, which lasts beyond the clear.

An entry answered during a fence stays in its ID chain until the subordinate
responds, and that response is dropped, so a late response never lands on a
younger transaction of the same ID. Every beat matched to an answered entry is
dropped at the match and writes neither the buffer RAM nor the codes. Its
buffer can be given to another read once the answer's last flit is fetched,
while the entry holds its place in the chain until the late last beat or B
arrives.

The answer takes only the entries still in a chain, and the match of a last
beat or B takes its entry out of the chain in the cycle after the handshake.
If both act on one entry in the same cycle, the match wins. A last R beat or a
B accepted in a cycle in which ``ni_regs_fenced`` is low therefore completes
its transaction with the subordinate's response, even when the fence is set
or ``tile_rst_sync_n`` falls in the next cycle. One accepted while
``ni_regs_fenced`` is high belongs to an entry that has been answered, and it
is dropped. Either way each request gets exactly one response packet.

A tile reset also removes the waiting entries from their chains, because the
subordinate has forgotten them. While ``tile_rst_sync_n`` is low, no AXI valid
or ready is driven, and the W job queue and the issued write slots are flushed.
Bursts already presented on AR, AW or W stay valid through a fence, as AXI
requires. Every issued AW still gets all its W beats. A beat loaded after the
fence was set carries no strobes, because its write has been answered with
SLVERR and must not change memory. The beat on the W channel when the fence is
set keeps its strobes, because it must stay stable until accepted.

After a network reset the tables are empty, so every R or B beat that arrives
matches no entry and is dropped. The request streams are held not ready during
the first cycle after the network reset ends.

Port fence
----------

The fence itself acts in ``wp_axi_port_fence``, which sits at the manager port
of the node, between the last unit on the path and the subordinate. That unit
is the clock crossing in the default build. In the minimum build it is the
width converter at a peripheral node and the interface at every other node.
The port fence runs on the port clock (``tile_clk`` with crossing, ``clk_noc``
without) and is reset with the port. ``wp_port_fence_sync`` selects that clock,
releases the tile reset on it through ``wp_rst_sync``, and carries the
handshake across through ``wp_sync``. The minimum build connects it directly.

.. list-table:: ``wp_axi_port_fence``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - port clock and reset
   * - ``fence_request``
     - in
     - the interface's ``ni_port_fence``, synchronized to ``clk``
   * - ``fence_active``
     - out
     - fence state of the port, from a flop
   * - ``mgr_req``, ``mgr_rsp``
     - in, out
     - bundle of the last unit on the path (``req_t``, ``rsp_t``)
   * - ``sub_req``, ``sub_rsp``
     - out, in
     - the subordinate port

The parameters are the bundle types, ``ANSWER_DEPTH`` (4) and ``COUNT_W`` (12).

Handshake
~~~~~~~~~

The interface and the port fence follow a four-phase handshake, so that the
port sees every fence and acts on exactly the requests issued before it.

.. list-table::
   :header-rows: 1

   * - Step
     - Condition
   * - ``ni_port_fence`` rises
     - with ``ni_regs_fenced``, from the same flop input
   * - ``fence_active`` rises
     - the synchronized request is high
   * - ``ni_port_fence`` falls
     - ``ni_regs_fenced`` is low, the synchronized ``fence_active`` is high,
       the interface presents no AR, AW or W and has no W job queued, and
       ``port_ni_idle`` is high
   * - ``fence_active`` falls
     - the synchronized request is low, both answer queues are empty, no
       dropped W burst is owed, no W burst is open and no AR or AW is held
       presented

``port_ni_idle`` is high when the width converter presents no AR or AW on its
64-bit side and the AR, AW and W FIFOs of the crossing are empty as their push
side sees them (``mgr_empty`` of ``wp_axi_cdc``). The push side sees a FIFO empty
only once the pop side has taken every entry, so nothing issued before the
fence can reach the port after the request falls. The interface issues no new
AR or AW while ``ni_port_fence`` or the synchronized ``fence_active`` is high.
Its SLVERR answers still follow ``ni_regs_fenced`` alone, so the delays of the
interface specification (Target fence) do not change.

Pass-through and fence
~~~~~~~~~~~~~~~~~~~~~~

The port is fenced while ``fence_request`` or ``fence_active`` is high. While it
is not, every channel passes through, and each valid, ready and strobe goes
through one AND gate or multiplexer whose other input is decoded from the
unit's own flops, so the path from the crossing to the port stays short.

While it is fenced:

* An AR or AW that was presented in the previous cycle without its handshake
  stays presented. A flag per address channel records this.
* An AW is also presented while more W bursts have started at the port than AWs
  have been issued there (``aw_lead_q`` below zero).
* Every other AR and AW is taken from the manager side while
  ``fence_request`` is high and the answer queue has room, and is not
  presented. Its ID and length (AR) or ID (AW) enter a queue of
  ``ANSWER_DEPTH`` entries. After ``fence_request`` has fallen, no new AR or
  AW is taken.
* ``aw_lead_q`` counts AWs first presented at the port less W bursts started
  there. A W burst that starts while it is positive goes to the port, one that
  starts while a dropped AW still owes its W burst is dropped beat by beat up to
  its WLAST, and any other waits. An open burst keeps its choice. While not
  fenced a burst may start ahead of its AW.
* Every W beat first presented while fenced has WSTRB zero. A beat presented
  when the fence arrives keeps its strobes until it is accepted.
* A dropped AR is answered with LEN+1 beats of zero data and SLVERR, RLAST on
  the last. A dropped AW is answered with one B SLVERR once its W burst has been
  dropped.
* An answer goes out only when every AR (for R) or AW (for B) issued at the
  port has had its last R beat or its B and none is held presented. Every
  dropped request is younger than every issued one, so each ID sees its
  responses in AXI order, and read data never interleaves. Two counters of
  responses owed by the subordinate replace a table by ID.

While ``rst_n`` is low the unit is empty and presents nothing. A tile reset
also resets the crossing, and the interface answers everything until the
release, as before.

Checker
~~~~~~~

``wp_axi_port_fence_checker`` is bound into every instance. It checks that AR,
AW and W at the subordinate port and the R and B answers at the manager side
hold valid and payload until accepted, that no AR is first presented while
fenced, that every W beat the unit zeroes has no strobes, that an AW is dropped
only while fenced, that R bursts and B responses never outnumber the ARs and
AWs taken, that dropped W bursts never outnumber dropped AWs, that no B answer
goes before its W burst was dropped, that answers go only while fenced, and
that the fence does not end with work outstanding.

Checkers
--------

``wp_ni_targ_checker`` is bound into every instance. It checks that AR, AW, W,
R and B hold valid and payload until accepted, that no AXI valid is driven
during a tile reset, that each burst has exactly AWLEN+1 W beats with WLAST on
the last, that table and buffer counts stay within their sizes and the bulk
class stays out of its reserve, that the buffer read port is granted to at
most one requesting class, that a fetched flit always finds room in its output
queue, that response packets never outnumber request packets, that response
flits are contiguous on the correct VC of each stream, and that the fence wait
count of a waiting head rises, falls and holds as the handshakes on
``node_ni_count_port`` require, and that both counts are zero after a cycle
with a stall limit of 0. These fence checks read the ID chain state and the
counts of the bound instance by hierarchical name. The checker keeps its own
list of the requests taken from each stream, each marked if the target was
fenced or its tile in reset when it was taken. It checks that every issued
request is on the list unmarked, that every answer is on it, and that no
request is issued ahead of an older unmarked one with the same AXI ID. An
issue takes the oldest unmarked entry with its write bit, ``src``, ``axi_id``
and ``tag``, an answer from a write slot the oldest unmarked write and an
answer from the command queue the oldest marked write. ``slot_release_now`` of
the bound instance tells the two answers apart. A read answer takes the one
read with its ``src`` and ``tag``, the initiator's data slot. The chunks of a
write burst share their tag, and those of a FIXED burst their address too.
They leave the command queue and the write slots in arrival order, so each
takes its own entry. The fence must need a non-zero stall limit, hold until
cleared and drop on a clear.

The R and B holds are checked as the AR, AW and W holds of the initiator
checker (initiator network interface document, Checkers). They are off while the
interface sees the tile in reset, and in the minimum build, where the tile
drops its valids two cycles before the interface sees its reset, they are
checked two cycles late and accept a hold that a tile reset ends within those
two cycles. The bind sets the checker's ``HAS_CDC`` parameter in the same way.

Unit testbench
--------------

``dv/ni_targ/tb_ni_targ.sv`` attaches the subordinate model to the interface
directly, so it ties ``port_ni_fenced`` to ``ni_port_fence`` and
``port_ni_idle`` high, as a port fence with nothing in front of it would. It
builds request packets from the packet format,
drives them with random gaps and answers them with a subordinate model that has
a byte memory, random latency and backpressure on every channel, out-of-order
responses across IDs, in-order responses within an ID and an exclusive monitor.
Every AR and AW is checked against the request packet, every W beat's data and
strobes against the write, and every response packet, with its urgency,
against the data and codes that the subordinate returned, merged by a
reference written from the packet format. The chunks of one write share a tag
and their responses can leave in any order, so a response of such a tag is
matched to a chunk by its code. A request whose last R beat or B
was taken while the target was neither fenced nor in tile reset must get the
subordinate's response, never SLVERR. A reference of the fence keeps the wait
count of each head from the handshakes on ``node_ni_count_port``, with its own
count of ARs and AWs that have not had their last R beat or their B, and
expects the fence within four cycles of a count past the stall limit. The longest wait
that a case prints is this count, taken without the hold at a stall limit of 0.
Every case except ``fence_dwc_rate`` drives ``node_ni_count_port`` from the
256-bit port. That case gives the 256-bit port the width converter's pattern
for a 64-bit subordinate that takes every beat at once (W ready on the fourth
cycle of each 32-byte beat, R valid after three cycles of 64-bit beats, AR and
AW at the 64-bit side one cycle after their handshake) and drives
``node_ni_count_port`` with the 64-bit side.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - ``random``
     - 4,000 reads and writes of every burst type and size, narrow and
       unaligned, with random subordinate errors
   * - ``exclusive``
     - exclusive read and write pairs, succeeding and failing after a write by
       another ID
   * - ``fence``
     - subordinate stops, the target fences and answers all outstanding and new
       requests with SLVERR, the subordinate resumes and its late responses are
       dropped, normal service after the clear
   * - ``tile_reset``
     - tile reset with transactions outstanding and new requests during reset,
       a request presented in the first cycle after the release
   * - ``first_cycle``
     - a read and a write presented in the first cycle after the network reset
   * - ``stream``
     - 600 bulk reads of 128 bytes at a fixed memory latency of 100 cycles,
       reports the read throughput figure
   * - ``isolation``
     - bulk response stream held not ready until the bulk buffers run out, then
       latency reads and writes must all complete while RREADY stays high
   * - ``fence_stall``
     - every request inside the interface when the subordinate stops, fenced by
       the stall counter between ``stall_limit`` and ``stall_limit`` + 4
       cycles after the last transfer
   * - ``fence_age``
     - 128-byte bulk writes to a subordinate that takes one W beat every 100
       cycles, stall limit 300: fenced by the wait of a head while transfers
       never pause for 300 cycles, queued requests answered, normal service
       after the clear
   * - ``fence_age_limit``
     - 300 requests with ``inject_time`` up to 60,000 cycles old taken at once
       do not fence, nor does a wait of 1,500 cycles at stall limit 0 or a wait
       of 994 to 1,000 cycles at stall limit 1,000. A wait of 1,001 cycles
       fences. The probe's AR is refused throughout, so every cycle of its wait
       is held
   * - ``fence_clear``
     - subordinate stopped under traffic until fenced, resumed, and the fence
       cleared while requests keep arriving: no SLVERR after the clear
   * - ``fence_wstall``
     - WREADY stopped after two beats of a four-beat write until fenced: the
       held beat keeps its strobes, the last beat has none, and a read-back
       after a second write matches the bytes written
   * - ``fence_late``
     - stall limit 300, a read of ID {3,5} held by the subordinate for 1,000
       cycles is answered by the fence. After the clear a read of another ID
       takes the freed buffer and is held at its response stream, and a second
       read of ID {3,5} is issued. The late beats must change neither read
   * - ``tile_reset_last``
     - 32 rounds of six reads or six writes, with the tile reset starting 0 to 3
       cycles after the first last R beat or B is taken. That transaction must
       complete with the subordinate's response and every other one exactly
       once
   * - ``tile_reset_same_id``
     - a six-chunk bulk write of one tag and ID {2,5} with the bulk response
       stream held: two chunks written before a tile reset, two taken during
       it, two after the release, then a second write of the ID. The two
       chunks taken in reset are answered with SLVERR and never issued. The
       others are issued in order while those answers wait, and answered with
       their B
   * - ``tile_reset_read_answer``
     - five bulk reads taken during a tile reset behind a held bulk response
       stream, still waiting 200 cycles after the release: no AR for any of
       them, and every one answered at full length with zero data and every
       word SLVERR. A read sent after the release is served
   * - ``fence_read_answer``
     - as ``tile_reset_read_answer``, with the reads taken while fenced and
       still waiting when the fence is cleared
   * - ``fence_limit_zero``
     - a read held at its stream behind a refused AR for 1,500 cycles at stall
       limit 0, then for 600 more after a limit of 1,000 is written, and three
       rounds of 300 and 200 cycles with limits from 4,096 to 0xFFFFF, must not
       fence. A subordinate stopped with reads open for 1,500 cycles at stall
       limit 0 is fenced between 1,000 and 1,004 cycles after a limit of 1,000
       is written
   * - ``fence_dwc_rate``
     - the width converter's pattern at stall limit 150, with 400 latency-class
       reads and writes of one to four 32-byte beats while bulk heads wait
       behind a response stream ready 2% of the time. No fence, and some head
       must wait more than twice the limit
   * - ``urgency``
     - 150 rounds of four reads and two writes per class behind blocked AR and
       AW channels, random urgency on four IDs per class: AR and AW order
       matches the reference order, latency class first. The first rounds
       hold rising urgency on distinct IDs (reverse order) and on one ID
       (arrival order, including two writes)

Run ``make test-ni_targ`` to build the testbench into ``build/<build>/ni_targ``
and run every case at ``SEED``.
