Protocol models
===============

Two Murphi models fix the protocol rules of the multi-hop bypass and of the
read reorder buffer before their RTL is written. ``model/bypass.m`` runs a row
of routers cycle by cycle with every table the bypass control keeps.
``model/reorder.m`` runs the read table, the per-class chunk walks and the data
slots of one initiator network interface message by message. Run both with
``make model``, which needs the Debian package ``rumur``. It is not part of CI.

Bypass model
------------

The model is a row of routers numbered from west to east. Traffic flows east
only. A flit leaves the row at its destination router through the local output,
which stands for a turn or for ejection, so the planned stop of a flit is the
nearest of its destination and the hop limit. Routers 0 to 2 inject packets of
one or two flits on two VCs into their local inputs, at most four flits in a
run. Every router except the last has an east link, and every router except
the first has a west input.

The model follows the pipeline planned for the network clock (Router design,
Pipeline for the network clock). Local allocation runs one cycle ahead of
setup and qualifies each east winner in the same cycle, and the setup request
of the winner is registered with the candidate. Every router holds a
registered candidate for its east output and one for its local output. One
network cycle starts with a step that may inject a packet. The next steps pick
and qualify the candidates of the following cycle router by router, in any
order the allocator could produce. The step of the last router then runs the
cycle from the state at its start: it sends the registered requests that pass
the front condition, ranks them, runs the grant check, finishes the traversal
registered in the previous cycle, registers the new decisions and installs the
new candidates. A router whose allocation has only one outcome is taken within
the previous step, which removes intermediate states and no behavior.

The constant ``SETUP_FROM_FLOPS`` selects this pipeline. The run
``model-bypass-qualify-at-setup`` sets it to false and checks the router as it
is built now, which qualifies the registered candidate in its setup cycle on
the registered state, sends only requests that pass and therefore never
withholds one.

An east candidate may be any flit at the front of a VC that is routed east and
whose output VC suits it. Credits and landing tokens do not limit the choice,
because the ranking among offered flits decides performance, not safety. They
decide only whether and with which ``hops`` the winner's request is sent
(rule 6). The local output takes the lowest VC whose front flit is routed to
it. A west input may hold a candidate for each of its two outputs in the same
cycle, which the router does not allow. This only adds behavior. The aged bit
of a candidate matters in two places. Where the aged and the not-aged rows of
the ``hops`` rule differ (a due token beside a held credit), it is chosen in
the allocation step and kept for the ranking. Otherwise it is chosen freely in
the setup cycle whenever another request wants one of the links that its
request wants, because only there can the bit change a ranking. A router with a west input also chooses freely, for
every VC whose local front flit is a head, whether that head is aged and stops
passing heads of its VC, whenever a router upstream sends a request. A flit in
the west buffer stops them anyway, so only the local input needs the choice.

Allocation sees every input VC, credit counter, landing token and output VC
as they will be if the current candidate is granted. The current candidate
changes this view only where it takes effect (rule 5), and the view holds
every effect that the router applies: the flit behind it is offered, its
credit or token is spent, and a head claims or a tail releases the output VC.
The model checks this view in every allocation step (Bypass properties). In
the run of the router as built the spend feeds only that check, because the
model leaves the ranking among offered flits free.

A packet that has been delivered is cleared to fixed values, so that states
that differ only in the history of delivered packets are one state. The state
holds these tables:

.. list-table::
   :header-rows: 1

   * - Table
     - Held by
   * - Input VC buffers (west and local) with the route and planned stop of
       each flit
     - every router
   * - Registered east and local candidate (input, VC, position in the VC,
       head and tail bits, planned stop), and for the east candidate its
       setup request (sent or not, its ``hops``, and the aged bit where the
       ``hops`` rule fixed it)
     - every router
   * - Credit spends of the two cycles before, per VC of the next router's
       west input, cleared by a hand-back
     - sender of each link
   * - Credit counter and landing token per VC of the next router's west input
     - sender of each link
   * - Landing slot in use, per west input VC
     - receiver of each link
   * - Output VC owner (free, west input or local input) per east VC
     - sender of each link
   * - Held route and planned stop per west input VC
     - receiver of each link
   * - Registered east-link grant and registered west-input decision, with
       the route and planned stop of a head
     - every router
   * - Flit read out of a buffer for traversal
     - every router

The credit counter and the token bit in the model already hold the returns
that arrive in the current cycle. Qualification in allocation and the grant
check both count them, as the planned router does. Aged bits, traffic
classes and urgency only decide which flit is offered, how it ranks and which
passing heads stop, and the aged bits are free, so every threshold and aging
history is covered.

Bypass rules
~~~~~~~~~~~~

These rules pass the model. They are the specification of ``wp_router_bypass``
and of the bypass additions to ``wp_router_credit``.

#. The requests that want a link are the qualified east candidate of the
   link's sender and every upstream request whose planned stop lies beyond
   the sender. Both ends of a link receive exactly these requests, including
   those that stop at the receiver, and rank them by one static order: aged
   before not aged, then nearer source before farther. The local request is at
   distance 0.
#. A router grants its output link only to the top-ranked request for that
   link. If the top request is its own candidate, the grant is certain. A
   passing top request is granted only if it is also the top request of the
   router's incoming link, the router's input buffer for its VC is empty and
   has no write registered for the current cycle, the router holds a credit
   (the flit stops at the next router) or the landing token (it passes the
   next router), and the output VC is free for a head or held by the west input
   for a body flit. A head also needs that no front flit of the router is an
   aged head routed to the same output VC. In every other case the link stays
   idle for the cycle. A lower-ranked request is never promoted.
#. The receiver of a link takes the top-ranked request of that link. If it
   stops here, the flit is written into the input buffer. If it passes and
   this router granted its own output to it, the bypass multiplexer is set.
   Otherwise the flit is cut short into the input buffer, on the landing slot.
   If no request wants the link, nothing is expected.
#. Allocation picks the candidate of each output for the next cycle as if the
   current candidate were granted. When the current candidate of a VC names
   its front flit, the VC offers the flit behind it. Otherwise it offers its
   front flit. If the VC holds no such flit, it offers the flit that the
   registered decision writes into it at the end of the cycle. That landing
   flit is described by its setup request, with the route and planned stop
   registered with the decision for a head and the held route and planned stop
   of the VC for a body flit.
#. Allocation sees the output VC owner, the credit counter and the landing
   token as registered, changed by the current candidate only where it takes
   effect: it is the front flit of its VC, finds the registered owner as
   qualification requires (free for a head, held by its own input for a body
   flit) and, with setup from flops, sends a request. The candidate is the
   front flit when it names position 0 and its VC holds a flit, so a
   candidate behind one that was not granted, and a landing flit that did not
   arrive, change nothing. A head that takes effect claims the output VC, a
   tail releases it, and the spend of rule 6 is taken. The router as built
   spends the token where the plan passes the next router and the token is
   registered, and a credit otherwise. A head is offered when the output VC
   is then free, a body flit when its own input holds it.
#. In its allocation cycle ``t`` the east winner is qualified against the
   view of rule 5. A credit is held when the counter less the spend of the
   candidate of ``t`` is at least one, and due when the output VC spent a
   credit at the end of ``t - 2`` and that grant was not handed back. The
   token is held when it is registered or returned in ``t`` and the candidate
   of ``t`` does not take it, and due when that candidate takes it with a stop
   beyond the next router. The candidate of ``t`` spends only where it takes
   effect (rule 5). A winner that stops at the next router is sent on a
   credit held or due. A winner that is not aged and plans to pass the next router is
   sent with its planned stop on a token held or due, and otherwise with a
   stop at the next router on a credit held or due. An aged winner is sent
   with its planned stop on a held token, or on a due token when it holds no
   credit, and otherwise with a stop at the next router on a credit held or
   due. A winner with no resource sends nothing. In the setup cycle the
   request goes out when the position it names is the front of its VC and
   holds a flit (the front condition). If it is the top request of its link,
   it is granted only when it passes the grant check: the credit (stop at the
   next router) or the landing token (beyond it) held now, counting this
   cycle's returns, and its output VC free for a head or held by its own
   input for a body flit. A request that fails the check is withheld. Nothing
   is sent or reserved and the link goes to no other request, while the
   routers downstream rank it as sent and treat it as a granted request whose
   flit does not come (rule 9). A local-output candidate qualifies on the
   position check alone.
#. Every reservation is made when the setup decision is registered: the credit
   or landing token is spent, a head claims the output VC, a candidate sent
   from a buffer leaves it and its freed slot is returned, and a tail sent
   from a buffer frees the output VC.
#. When a router grants a flit that passes the next router, and the next
   router's registered decision lets that same request pass, the landing
   token comes straight back and can be spent in the next setup cycle. The
   next router returns the token for every request it lets pass, also for one
   that the sender withheld or stopped. Such a return must find the sender
   holding its token, and it is absorbed.
#. In the traversal cycle, a router whose registered bypass sees no flit on its
   west input gives back what it reserved for that grant (the credit, or the
   landing token unless it already came back) and frees the output VC it
   claimed. A router that expected a write and receives nothing gives back
   nothing, because the sender of its link either sent the flit or gives back
   its own reservation.
#. A router that registers a head, whether it stops, is cut short or passes,
   computes the head's route and planned stop from the request's destination.
   A head that is written or passes sets the held route and planned stop of
   its VC (straight through for a passing head), a body flit takes both when
   it is written, and a tail clears them. A passing tail also frees the output
   VC when it passes, not when it is granted.
#. A slot freed by a registered setup grant or by ejection is returned in the
   same registration and can be counted in the next setup cycle, which closes
   the credit loop in three cycles. The freed slot refills the landing reserve
   before it returns a credit.

Note that rule 11's refill order is not needed for safety (planted fault B6
passes). It is kept because it restores the landing token, and with it
bypass, as soon as possible. The check for a registered write in rule 2 is
necessary in both pipelines (B4). With setup from flops, a request sent on the
token of a flit that was cut short at the next router is withheld, and
without the check the next router lets it pass while that flit is still on
its way to the landing slot, so the straight-back return would give the
sender a second token (Counterexamples). In the router as built, router 0
sends A to router 3, router 1 lets A pass on its own token and returns router
0's token straight back, and router 2 cuts A short. In the next cycle router 0
sends B to router 3 on that token. Router 1 stops B, because A holds its
token, and without the check router 2 lets B pass while A is still on the
link and returns to router 1 the token that A holds.

Bypass properties
~~~~~~~~~~~~~~~~~

A message that a state does not expect stops the run with an error:

* a flit arrives at a router that expected nothing, or in place of the
  request that router expected, from another source or VC or with other head
  and tail bits (routers disagree),
* a granted candidate takes a flit other than the one it named,
* a flit is written into a full buffer,
* a credit, landing token or slot is returned while already held,
* a straight-back landing token for a request that the sender did not grant
  arrives while the sender's token is lent or in use,
* a credit is spent at zero (range check of the counter),
* a body flit is written with no held route, or a head is written or passed
  into an open packet,
* a flit is delivered at the wrong router, out of order within its packet,
  ahead of an earlier packet of the same source and VC, or interleaved with
  another packet at the sink,
* allocation does not offer an eligible front flit, or offers it without the
  credit or token it holds, unless the current candidate takes effect on the
  same output VC.

A front flit is eligible here when it is routed east, is not its VC's own
candidate, finds its output VC free (head) or held by its own input (body
flit), and holds a credit, or the landing token where its plan passes the
next router. The exception covers a lost claim: a head that takes effect may
hide the other heads of its output VC, and a candidate that takes effect may
take the last credit or the token. This is the allocation step of the
head-of-line bound (Router design, Head-of-line bound, step 3), which the
front condition exists for. The check works out the exception from the
registered state itself, not through the view that it checks.

The straight-back check runs at registration, so a return that coincides with
a refill of the same token is counted once, as the one token wire of the link
carries it.

Four invariants hold in every state:

* for every link and VC the credits, the landing token, the buffer count and
  the outstanding reservation add up to the number of slots,
* the landing token is held, in use or reserved exactly once,
* every injected flit that has not been delivered is in exactly one buffer or
  traversal register,
* a credit that the spend history shows as due belongs to a flit stored at
  the next router, whose grant will return it. The router as built counts
  no credit as due, so this invariant holds trivially in its run.

A liveness property requires that from every state all packets can still be
delivered, which rules out deadlock. Cover points confirm that each listed
case is reached.

Reorder buffer model
--------------------

The model holds the read side of one initiator network interface: the read
table with its ID links, one queue of accepted reads and one chunk walk per
traffic class, a chunk queue of two entries per class, the data slots, the
responses in the network and the R sequencer. It runs message by message, not
cycle by cycle. Reads have one of two AXI IDs, one of the two classes and one
or two chunks. The pool has four slots, twice the largest read, as the 64
slots of the design are twice a 4 KiB read of 32 chunks. Fewer slots break
the rules below (planted fault O3). With three table entries, both classes can
be part-way through a read while an older read holds the other slots, which is
the smallest case in which the walks collide.

#. An AR waits until no live entry of its ID belongs to the other class. It
   then takes the lowest free entry, is linked behind the live entry of its ID
   that has no successor, and joins the read queue of its class.
#. The walk of a class takes the oldest read in its queue and gives its next
   chunk the lowest free slot and a place in the chunk queue. It starts a new
   read only when the chunk queue of its class is empty. The two walks run in
   any order.
#. The chunk at the head of a class's chunk queue is sent, or answered locally
   into its own slot when the firewall refuses it. Both wait for the class's
   regulator pass.
#. A response carries its slot in its tag and fills the slot at once.
#. A read is eligible for R when all of its chunks have left the injection
   stage, its first chunk is filled and it has no live predecessor. One
   eligible read is sequenced at a time, chunk by chunk, each chunk once it is
   filled.
#. A slot is freed when its chunk is delivered on R. An entry is freed with its
   last chunk, and its successor stops waiting.
#. A tile reset clears the read and chunk queues, frees every entry and every
   slot with no response in flight, and orphans the slots with a response in
   flight. A response to an orphaned slot is discarded and frees it.

These rules restate the initiator network interface document (Ordering and
allocation rules, Tile reset). The model found no violation of them. With
three slots the held-class liveness property fails, because a held read keeps
both of its slots for good and the other class cannot gather two. The pool
must therefore hold twice the largest read, as the 64 slots of the design do.

Modeling choices
~~~~~~~~~~~~~~~~

These decisions keep the model small. All but the last only add behavior or
drop state that cannot change an outcome:

* The AR queue is not modeled. An AR that waits at its head holds no entry
  and no slot, so its wait is the same as a later issue by the manager. An AR
  that would wait for good shows up as a table that cannot drain, which the
  liveness properties reject.
* Responses return in any order. This includes every order that two targets
  answering independently can produce, so the target is not part of the
  state.
* A regulator hold is a pass that is withheld for good, on one class, from any
  point at which that class has a chunk waiting. A shorter hold is only a
  delay, and every delay is already covered because the injection of a chunk
  may happen at any point.
* The alternation of the two walks and the round robin among eligible reads
  are free choices.
* The two IDs are a scalarset, so an error trace may swap their numbers.
* A tile reset that has not happened yet can always drain the table, which
  satisfies both liveness properties at once. The run with a reset therefore
  checks liveness only after it, and the runs without a reset check it
  everywhere else.
* At most one chunk per run is refused by the firewall, one class hold and one
  tile reset may happen, and three reads are issued in all. Four reads ran
  past five minutes on one thread, even without the reset and the hold.

Reorder properties
~~~~~~~~~~~~~~~~~~

A message that a state does not expect stops the run with an error: a response
to a slot that is not waiting for one, a second request in flight on one slot,
an R beat for a read that the manager does not have open, with the wrong ID,
out of order within its burst, ahead of an older read with the same ID,
interleaved with another read, or carrying another read's data, and a slot
freed twice. These invariants hold in every state:

* every slot in use belongs to exactly one live chunk that names it, and every
  walked chunk that has not been delivered holds its own slot,
* a response in the network always has its slot reserved, in flight or
  orphaned, and no slot is in flight without one,
* every chunk waiting for injection is in the chunk queue of its class,
* the live reads of one ID belong to one class,
* a class holds slots for the unsent chunks of one read at most.

Two liveness properties rule out deadlock. With no class held, every read
completes or is abandoned, the table drains and every slot is freed. With a
class held, every accepted read of the other class still completes. Cover
points confirm that a walk takes the last free slot while the other class
waits for one, that an orphaned response is discarded, that a younger read
with the same ID is answered first, that a read is sequenced while the other
class is held, that a refused chunk is delivered (also as the second chunk
only), and, in the run with two entries, that an entry is reused.

What the models leave out
-------------------------

.. list-table::
   :header-rows: 1

   * - Model
     - Left out
   * - Bypass
     - Westward and Y traffic (a turn is an exit to the local output); packets
       longer than two flits; more than four flits in a run; buffers of four
       slots (runs use two and three); ejection backpressure and the credits of
       the local output, so a local candidate spends nothing in the view;
       latency hints,
       traffic classes, urgency, round robin, the wait class and the
       resource ranks of allocation (any east candidate whose output VC suits
       it, the lowest VC on the local output, and any aged bit); the
       one-candidate limit per input; reset; the minimum build and its
       allocation in the setup cycle; the count of cycles in the head-of-line
       bound (the view check holds only its allocation step, and liveness
       only asks that the row can drain, so the aged row of the ``hops`` rule
       is checked for safety only)
   * - Reorder buffer
     - Beats and cycle timing (a chunk is walked, sent and delivered in one
       step each); the write table, write chunks, B merging and the choice
       between read and write chunks at injection; the AR queue and ARREADY;
       decode errors, which are answered without the pass (a refused chunk
       stands for every local answer, at most one per run); RAM port
       conflicts; R backpressure and the completion queue of the statistics;
       regulator budgets other than a pass withheld for good; network reset;
       more than one tile reset or class hold; reads of more than two chunks;
       more than three reads in total
   * - Both
     - Sizes beyond the smallest at which requests collide, as listed under
       Runs

In the row of four routers a hop limit of three never cuts a path short, and a
link whose landing token came straight back can only go unused when the flit
stops two routers before it, which needs a hop limit of four. The row of five
covers this with two packets.

Runs
----

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - ``bypass``
     - 4 routers, hop limit 3, 2 slots per VC (1 credit), 3 packets, 4
       flits
     - 100,389
     - 87 s
   * - ``bypass_three_slots``
     - as above with 3 slots per VC (2 credits)
     - 76,597
     - 63 s
   * - ``bypass_row_of_five``
     - 5 routers, hop limit 4, 2 slots per VC, 2 packets
     - 27,902
     - 21 s
   * - ``bypass_qualify_at_setup``
     - as ``bypass``, qualified in the setup cycle as the router is built
     - 67,013
     - 49 s
   * - ``reorder``
     - 3 entries, 4 slots, 2 classes, 2 IDs, 3 reads, 1 refused chunk, 1
       class hold
     - 471,523
     - 42 s
   * - ``reorder_tile_reset``
     - as above with 1 tile reset
     - 601,117
     - 55 s
   * - ``reorder_two_entries``
     - as ``reorder`` with 2 entries
     - 97,123
     - 6 s

Every run uses one thread. The times are those that ``make model`` printed for
the search and the liveness proof of each run, measured together on a shared
machine at a load of 15 to 18 on eight cores, and they vary with its load. The
whole ``make model``, which also generates and compiles the seven models, took
691 s. The front condition of every effect changed the states of the runs with
setup from flops only slightly, because a candidate that sends no request now
also leaves the output VC forecast alone. The run of the router as built
reaches exactly the states of the model before the setup from flops. With
three packets of up to two flits each, six flits in all, the four-router run
took 265 s without the front condition of rule 5 and ran past five minutes
with it. With the front condition of every effect, five flits (three
packets) were tried once on one thread: the search passed 310,000 states in
103 s, and the liveness proof after it did not finish within five minutes.
The runs therefore inject at most four flits, which reaches every
counterexample below and every planted fault that the table lists as caught.
They clear delivered packets and choose the aged bit only where it can change
a ranking. Deadlock detection is limited to states with no enabled rule,
because a drained row repeats its own state. Liveness still fails a row that
stops moving.

Three reads in three entries never fill the read table, so one reorder run
has two entries. Its slots cannot run out, so it drops the cover point of a
walk that takes the last free slot. The orphaned response is only reached in
the run with a reset, and entry reuse only with two entries. Every other
reorder cover point is reached in every reorder run.

At three slots per VC the last-free-landing-slot case needs more packets than
the model injects, so that cover point is dropped from the run. Every other
cover point is reached in the runs that carry it. Besides the cases listed
under Counterexamples, the cover points show a candidate dropped behind a
candidate that a passing request outranked, a head candidate that finds its
output VC taken by a passing head, a passing head cut short by an aged head,
a landing flit allocated in its traversal cycle for either output, a landing
flit that does not arrive with its candidate dropped, a planned stop cut
to one hop at qualification, and a candidate behind the front of its VC whose
claim or release the output VC forecast leaves out. With the setup from flops
they also show requests sent on a due credit and on a due token, an aged
winner sent with one hop beside a due token, a request withheld for want of
a credit, of the landing token and of its output VC, a withheld request let
pass by the next router, and its straight-back token absorbed by a sender
that holds its token. The run of the router as built carries none of these,
and it no longer has the cover point of a head candidate that finds its
output VC taken by a passing head, which the model of the planned pipeline
counts as a withheld request.

Counterexamples
---------------

Each of these became a rule above and a directed test. The mesh testbench runs
the bypass cases as ``ce_naive_promotion``, ``ce_lost_upstream``,
``ce_aged_local_stop`` and ``ce_token_twice`` (test-mesh), the forecast case
as ``pipe_forecast_lock`` and the due-token case as ``pipe_due_token_cut``.
The reorder-buffer case is covered by ``ni_init_tables_full`` and
``ni_init_same_id_reverse`` (test-ni_init). With the rules above, the model of
the planned pipeline found no counterexample, and the due-token trace comes
from planted fault B4.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Directed test
   * - Naive promotion
     - Cycle 1: router 1 sends the head of a two-flit packet on VC0 to router 3
       and claims its east VC0, and router 2 sets its bypass. Cycle 2: router
       0 sends an aged single flit on VC0 to router 2, which outranks router
       1's body flit on the link from router 1. Router 1 cannot pass the aged
       flit because its east VC0 is held, and gives its link to the body flit.
       Router 2 expects the aged flit. Cycle 3: the body flit arrives at router
       2 in its place.
     - Router 1 with a packet in flight on VC0 while an aged single flit from
       router 0 meets its body flit. The link from router 1 must stay idle and
       the aged flit must land at router 1.
   * - Promotion after the top request lost upstream
     - The top request for router 2's output lost router 1's link to a flit
       that stops at router 2. Router 2 promotes its own local winner, which
       router 3 does not expect, because router 3 cannot see the flit that
       stops at router 2.
     - A flit from router 1 that turns at router 2, a non-aged flit from router
       0 to router 3, and a local winner at router 2 in the same cycle.
   * - Aged flit stopped for a local reason
     - An aged flit from router 0 to router 3 cannot pass router 1 (its input
       buffer holds a flit, or it has no landing token for router 2), and
       router 1's non-aged local winner turns at router 2. Under rule 2 the
       link from router 1 stays idle, router 2's grant goes unused and is
       given back, and the aged flit lands at router 1. Reached in both
       rows of four (cover point).
     - The same case in the router testbench, with both local reasons.
   * - Landing token given back twice
     - Row of five: a flit from router 0 to router 4 is granted by routers 2
       and 3 but stops at router 1. Router 3's bypass decision returned router
       2's landing token at once. When the flit does not arrive, router 2 gives
       the token back again.
     - A flit stopped at router 1 for a local reason while routers 2 and 3
       grant it. Check router 2's token count after the traversal cycle.
   * - Forecast hides the output VC owner
     - Router 0 sends the head of a two-flit packet on VC0 to router 2, and
       router 1 lets it pass and claims its east VC0 for the west input. In the
       same cycle router 1 allocates the head of its own two-flit packet on
       VC0, because the claim is not registered yet. The passing tail is cut
       short at router 1 for lack of a credit. From then on router 1's
       candidates alternate between its own head, which fails on the held VC,
       and its own tail, which fails behind it. Allocation assumes the head
       claimed the VC and then that the tail released it, so it never sees the
       west input as owner and never offers the cut-short tail, which is the
       only flit that can free the VC. Found by the liveness property.
     - Router 1 with a two-flit local packet on VC0 while a packet from router
       0 passes it on VC0 and its tail is cut short at router 1. The tail must
       leave router 1 within the head-of-line bound.
   * - Token of a flit cut short, due for the next flit (B4)
     - Router 0 sends A to router 1, then B to router 2 on its landing token.
       Router 1 cuts B short onto its landing slot, because A is still in its
       buffer. In the same cycle router 0 qualifies C (to router 2) on the
       token that B takes, which is due to come straight back, and sends C
       with ``hops`` of 2 in the next cycle. C fails the grant check and is
       withheld. Without the check for a registered write, router 1 finds its
       buffer empty, because A has left and B is still on the link, lets C
       pass and returns the token to router 0, whose token lies on router 1's
       landing slot.
     - Router 2's west VC holds two or three flits when node 1 sends B and C
       to node 3 at most two cycles apart. B is cut short at router 2, and C
       must wait there or land on a credit, never pass.
   * - Younger read takes the slots
     - Two reads of one ID with two chunks each and three slots. If the
       younger read is served first it holds two slots and waits for the
       older one, which waits for a slot.
     - Fill all 64 slots with younger reads queued behind an older same-ID
       read that still needs slots.

Rule 5 is the model's form of the output VC forecast of the microarchitecture
specification (Router pipeline), with the front condition of the router design
(Allocation) applied to every effect of a candidate: the flit offered behind
it, the credit or token it spends, and the claim or release of its output VC.
A cover point confirms that the forecast leaves out the claim or release of a
candidate behind the front of its VC. The view check of the bypass properties
holds the allocation step of the head-of-line bound, so a fault in any of
these effects that hides an eligible flit, or shows it without its credit or
token, stops the run (planted faults B12, B13 and B17 to B19). The model does
not count cycles, so it still leaves out the bound itself. The directed case
``hol_pending_candidate`` of the formal testbench checks the bound (Router
design, Head-of-line bound).

The architecture states that a router letting a flit pass returns the landing
token from its own registered decision. Taken literally, the token is returned
also when the flit never reached that router, so the sender holds it twice or
gets back a token it never spent. Rule 8 qualifies the return with the
sender's own grant and rule 9 removes the second hand-back. The architecture's
claim that the static order alone makes all routers agree also needs rule 2:
the order agrees, but a router that stops the top request for a reason only it
can see must not pass its link to the next request.

Planted faults
--------------

Each fault was applied by hand to a copy of a model with its cover points
removed, because a cover point that is not reached stops a run before the
liveness check, and run once on one thread. The table gives the property that
stopped it. Every B fault was run on the ``bypass`` run as described here. B5
and B6 were also run on the row of five, and B4, B11, B12, B13 and B17 to B19
also with ``SETUP_FROM_FLOPS`` false (the router as built). B17 to B19 test
the front condition of the credit and token effects. O1 to O8 were run on the
reorder model described here, O7 with one tile reset.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Caught by
   * - B1
     - Promote the local winner when the top passing request cannot pass
     - flit arrived in place of the expected one
   * - B1c
     - Promote the local winner when the top request lost the incoming link
     - flit arrived in place of the expected one
   * - B2
     - A passing head records no straight-through route
     - body flit written with no held route
   * - B3
     - Bypass with a non-empty input buffer
     - straight-back landing token for a request that the sender did not
       grant, while its token is lent
   * - B4
     - Ignore the write registered for the current cycle in the empty check
     - straight-back landing token for a request that the sender did not
       grant, while its token is lent, in both pipelines (Bypass rules)
   * - B5
     - Hand the landing token back on an unused link after it came back
     - landing token handed back while held (row of five). Not caught in the
       row of four, where a link whose token came straight back never goes
       unused (What the models leave out)
   * - B6
     - Return a credit before refilling the landing reserve
     - not caught in either row, see Bypass rules
   * - B7
     - Spend the credit when the flit arrives, not at the setup decision
     - slot conservation invariant
   * - B8
     - Keep the output VC claimed when the granted link goes unused
     - liveness (the row cannot drain)
   * - B9
     - Do not advance the local buffer head at the setup decision
     - every injected flit is in exactly one place
   * - B10
     - Send the request of a candidate without checking that it names the
       front of its VC
     - candidate names a flit that has left
   * - B11
     - Cut the planned stop to one hop without checking the credit
     - not caught with setup from flops, where it is harmless: the request
       goes out with ``hops`` of 1 and fails the grant check, so the VC loses
       the two setup cycles of a withheld candidate, which a winner without a
       resource also loses. The router as built has no grant check apart from
       qualification. With the model's grant check also removed from that
       run, which leaves its 67,013 states unchanged, the fault is caught by
       the range check on the credit counter (a credit spent at zero).
   * - B12
     - Apply the current candidate's claim or release to the output VC
       forecast even when it finds the owner wrong
     - allocation hides an eligible front flit, in both pipelines. The trace
       is the forecast case under Counterexamples with the inputs swapped.
       Router 1's local packet holds its east VC 0 and its tail waits at the
       front, while the head of a packet from router 0, cut short at router
       1, is the east candidate. The forecast lets that head claim the VC and
       hides the tail.
   * - B13
     - B12 without the front condition of rule 5
     - allocation hides an eligible front flit, in both pipelines
   * - B14
     - Grant check without the credit or token
     - range check on the credit counter (a credit spent at zero)
   * - B15
     - A handed-back grant keeps its bit in the spend history
     - a credit counted due belongs to a flit stored at the next router
   * - B16
     - Grant check without the output VC
     - head flit interleaved into an open packet
   * - B17
     - Spend the credit in the view for every candidate, without the front
       condition
     - allocation shows an eligible front flit without its credit or token,
       in both pipelines
   * - B18
     - Take the token in the view for every candidate, without the front
       condition
     - allocation shows an eligible front flit without its credit or token,
       in both pipelines
   * - B19
     - Spend the credit in the view for a front candidate that finds its
       owner wrong
     - allocation shows an eligible front flit without its credit or token,
       in both pipelines
   * - O1
     - Start a new read while the chunk queue of its class holds chunks
     - a class holds slots for the unsent chunks of one read at most. With
       that invariant removed, a held class never stops the accepted reads of
       the other class
   * - O2
     - Accept an AR while live reads of its ID belong to the other class
     - live reads of one ID share a class. With that invariant removed, both
       liveness properties (the two walks deadlock on slots)
   * - O3
     - Three slots, or two
     - a held class never stops the accepted reads of the other class
   * - O4
     - Make a read eligible for R once all of its chunks hold slots
     - a held class never stops the accepted reads of the other class (a
       read held part-way is sequenced and stops R)
   * - O5
     - Link a new read behind no predecessor
     - read returned ahead of an older read with the same ID
   * - O6
     - Free the slot when the response arrives
     - every walked chunk not yet delivered holds its own slot
   * - O7
     - Free in-flight slots at a tile reset instead of orphaning them
     - a response in flight always has its slot reserved
   * - O8
     - Select another read for R while one is sequenced
     - beats of two reads interleaved on R
