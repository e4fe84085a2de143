Clock crossing and reset handshake
==================================

Every AXI4 port of a node crosses between its tile clock and the network clock
in ``wp_axi_cdc``. The crossing holds one ``wp_async_fifo`` per channel: AW, W
and AR run from the manager side to the subordinate side, B and R run back. For
an initiator port the manager side is the tile, and for a target port it is the
network. Each FIFO keeps its storage in flops on the push side and passes
Gray-coded pointers through ``wp_sync`` synchronizers of two flops. The minimum
build connects the tile ports directly and keeps only ``wp_rst_sync``.

Ports
-----

.. list-table:: ``wp_axi_cdc``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``mgr_clk``, ``mgr_rst_n``
     - in
     - manager-side clock and asynchronous reset
   * - ``mgr_req``, ``mgr_rsp``
     - in, out
     - AXI4 bundle of the manager side (``req_t``, ``rsp_t``)
   * - ``mgr_peer_rst_n``
     - out
     - low while the subordinate side is in reset or the crossing is clearing,
       on ``mgr_clk``
   * - ``mgr_empty``
     - out
     - the AW, W and AR FIFOs are empty as the manager side sees them, so the
       subordinate side has popped every entry, on ``mgr_clk``
   * - ``sub_clk``, ``sub_rst_n``
     - in
     - subordinate-side clock and asynchronous reset
   * - ``sub_req``, ``sub_rsp``
     - out, in
     - AXI4 bundle of the subordinate side
   * - ``sub_peer_rst_n``
     - out
     - low while the manager side is in reset or the crossing is clearing, on
       ``sub_clk``

The parameters are the bundle types ``req_t`` and ``rsp_t`` and the depths
below. The resets may be raw. The crossing releases each of them through its
own ``wp_rst_sync``.

Depths
------

A beat written on one side becomes visible to the other side after the pointer
synchronizer, and its slot is free again only after the reading side's pointer
has been synchronized back. At equal clocks this round trip is about seven
cycles, so a FIFO of eight entries streams one beat per cycle.

.. list-table::
   :header-rows: 1

   * - Channel
     - Entries
     - Sustained rate
   * - W, R
     - 8
     - one beat per cycle of the slower clock at every ratio
   * - AW, AR, B
     - 4
     - one transfer per cycle of the slower clock at 450:300, 0.8 per cycle at
       equal clocks

Address and write-response channels carry one transfer per burst, so four
entries are enough for bursts of two or more beats at any clock ratio.

Reset handshake
---------------

Each half of a FIFO runs a small phase machine in its own clock domain. Its own
reset sets it to ISOLATE at once and resets nothing else, and it learns of the
other half only through its own synchronizer. The crossing pointers are never
reset. They are cleared by the handshake, so a half that is still running never
sees the other half's pointer jump. The phases form a ring:

.. list-table::
   :header-rows: 1

   * - Phase
     - Interface
     - Pointers
     - Moves on when the other half is in
   * - ISOLATE
     - VALID and READY low
     - held
     - ISOLATE or CLEAR, to CLEAR
   * - CLEAR
     - VALID and READY low
     - set to zero
     - CLEAR or SETTLE, to SETTLE
   * - SETTLE
     - VALID and READY low
     - zero
     - SETTLE or RUN, to RUN (ISOLATE sends it back to CLEAR)
   * - RUN
     - normal
     - moving
     - ISOLATE or CLEAR, to ISOLATE

A half therefore clears its pointers only after the other half has blocked its
interface, and it starts running only after the other half has cleared. The
ring is Gray coded, so every synchronous step changes one bit of the phase seen
by the other half. The asynchronous jump of a reset from SETTLE to ISOLATE
changes two bits, and a half accepts a new phase of the other half only when two
successive synchronized samples agree. A half enters RUN at least one cycle of
its own clock after the sample that showed the other half in SETTLE, and that
half had cleared its pointer a cycle before it entered SETTLE. The pointer
synchronizer therefore holds the cleared value before it is used.

Each side of ``wp_axi_cdc`` opens when all five of its halves run. A flop
records this, and it gates every VALID and READY of that side, so the five
channels of a side open together in the cycle its peer reset output
(``mgr_peer_rst_n`` or ``sub_peer_rst_n``) rises. A half cannot leave ISOLATE
before the other side has seen it, so a reset pulse shorter than a cycle of the
other clock is never missed.

What the handshake requires
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Both clocks must run from the release of a reset until the handshake ends.
  Neither clock needs to run while a reset is asserted.
* A reset may be as short as the minimum reset pulse of the flops, and either
  side may be reset at any time, also during a handshake.
* After the later release the crossing opens again within about fifteen cycles
  of the slower clock (two for the reset synchronizer, three phase steps of
  about four cycles each, and the flop that opens a side).
* The side whose reset is asserted blocks its own interface at once. The other
  side blocks within five cycles of its own clock (two synchronizer flops, the
  agreement sample, the phase flop and one cycle for a reset edge that lands on
  a clock edge). A transfer accepted in that window is cleared with the FIFO
  and gets no response, as the interface specification states for transactions
  in flight.

After either reset every READY and VALID of the crossing stays low until both
halves run, and the first cycle in which READY is high can carry a transfer.
Entries written before a reset never appear after it, because the pointers of
both halves restart together from zero.

Verification
------------

The FIFO testbench checks order, integrity and count of every item against a
model. Each item records how often each side had left RUN and how often the pop
side had been reset when it was pushed. The model rejects a duplicate, an item
popped after the pop side has left RUN or has been reset, an item pushed into a
FIFO that the pop side was already clearing, and a gap without an intervening
reset. The bound checker ``wp_async_fifo_checker`` asserts Gray steps of one
bit, occupancy within the depth, zero pointers in CLEAR and SETTLE, legal phase
steps and held pop data.

The port testbench drives all five channels of a wide initiator port with the
tile at 300 MHz and the network at 450 MHz. Its model keeps one queue per
channel, drops a queue when the popping side closes, and accepts the loss of
items pushed between a reset and the reopening of both sides, because such an
item is delivered or cleared depending on when the other side notices the
reset. It also checks that a side closes within six of its cycles of the other
side's reset and that no handshake completes on a closed side.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - ``fifo_ratio_450_300``, ``fifo_ratio_300_450``, ``fifo_ratio_1_1_offset``,
       ``fifo_ratio_7_3``, ``fifo_ratio_3_7``
     - random traffic with random push and pop stalls at each clock ratio
   * - ``fifo_push_reset_traffic``, ``fifo_pop_reset_traffic``,
       ``fifo_push_reset_fast_pop``, ``fifo_pop_reset_fast_push``
     - one side reset alone in mid-traffic, 20 to 30 times, with pulses from a
       fraction of a cycle to many cycles
   * - ``fifo_both_resets_traffic``
     - overlapping resets of both sides in mid-traffic
   * - ``fifo_first_access_push_reset``, ``fifo_first_access_pop_reset``
     - VALID and READY held high across a reset, so the first cycle with READY
       high carries a transfer, which must arrive
   * - ``fifo_stale_pointer_push_reset``, ``fifo_stale_pointer_pop_reset``
     - an idle FIFO with both pointers at 5, one side reset alone at varied
       clock ratios and phases. Nothing may be popped, and the FIFO must then
       take exactly its depth.
   * - ``fifo_throughput_1_1``, ``fifo_throughput_450_300``
     - sustained rate without stalls, printed as a figure
   * - ``axi_cdc_traffic``
     - all five channels with random stalls
   * - ``axi_cdc_manager_reset``, ``axi_cdc_subordinate_reset``,
       ``axi_cdc_both_resets``
     - resets of each side alone and of both in mid-traffic, then traffic on
       every channel
   * - ``axi_cdc_first_access``
     - resets with every VALID and READY held high
