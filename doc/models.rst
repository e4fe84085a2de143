Protocol models
===============

Two Murphi models fix the protocol rules of the multi-hop bypass and of the
read reorder buffer before their RTL is written. ``model/bypass.m`` runs a row
of routers cycle by cycle through the pipeline planned for the network clock,
with every table the bypass control keeps. ``model/bypass_previous.m`` holds the
same row for the router as built and for the previous plan. ``model/reorder.m``
runs the read table, the per-class chunk walks and the data slots of one
initiator network interface message by message. Run them with ``make model``,
which needs the Debian package ``rumur``. It is not part of CI.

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
Pipeline for the network clock). Allocation runs one cycle ahead of setup and
registers the winner of each output whether or not it holds its resource. In
the setup cycle the candidate is qualified from the registered state and the
returns that arrive in that cycle, and its request goes out only if it passes,
so no request is withheld. Every router holds a registered candidate for its
east output and one for its local output. One network cycle starts with a step
that may inject a packet. The next steps pick the candidates of the following
cycle router by router, in any order the allocator could produce. The step of
the last router then runs the cycle from the state at its start: it qualifies
and sends the registered requests, ranks and grants them, finishes the
traversal registered in the previous cycle, registers the new decisions and
installs the new candidates. A router whose allocation has only one outcome is
taken within the previous step, which removes intermediate states and no
behavior. The choices open to the router that allocates next are kept in the
state, so that the rule guards read them once. They follow from the rest of
the state and never split it.

``model/bypass_previous.m`` is the model as it stood before this pipeline. Its
constant ``SETUP_FROM_FLOPS`` selects the previous plan, which qualified each
winner in allocation and withheld a request that failed at setup (``make
model-bypass-previous``, which is not part of ``make model``). Set to false, it
checks the router as built, which qualifies the registered candidate in its
setup cycle on counters that already hold the returns of that cycle (``make
model-bypass-qualify-at-setup``). The rules below are those of the planned
pipeline.

Each input VC offers one flit to allocation: the flit behind its own candidate
when that candidate applies (rule 5), otherwise its front flit, and the landing
flit when the VC holds no such flit. A flit written from the west input at the
end of a cycle is offered from the buffer in the next cycle. The choice of the
east candidate follows the input stage of the planned arbiters and leaves the
output stage free:

* An offer that holds its resource in the view, or has a return due in its
  setup cycle, is never passed over for a pending offer of the same input.
* An offer whose order is unknown wins over an offer of the same input and
  tier with a known order only as an aged pick, and its request then ranks as
  aged. A VC's order is known when it offered a buffered flit in the cycle
  before and now offers a flit of the same packet.
* Between offers with known orders the choice is free, which stands for every
  order that the order bits can hold.

The local output takes the lowest VC whose offer is routed to it. A west input
may hold a candidate for each of its two outputs in the same cycle, which the
router does not allow. This only adds behavior. The aged bit of a request is
otherwise chosen freely whenever another request wants one of the links that
its request wants, because only there can the bit change a ranking. A router
with a west input also chooses freely, for every VC whose local front flit is
a head, whether that head is aged and stops passing heads of its VC, whenever
a router upstream sends a request. A flit in the west buffer stops them
anyway, so only the local input needs the choice.

Allocation sees every input VC, credit counter, landing token and output VC as
registered, changed only by the current candidates that apply (rule 5). A
candidate that applies is assumed granted: its VC offers the flit behind it,
its credit or token is spent, and a head claims or a tail releases the output
VC. The model checks this view in every allocation step (Bypass properties).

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
   * - Registered east and local candidate (input, VC, head and tail bits,
       planned stop, ``stored``, ``behind``, ``again`` and the output of the
       candidate ahead), and for the east candidate its resource tier in
       allocation, whether it won as an aged pick and its output VC check
     - every router
   * - Position of the flit that each candidate names, and whether that flit
       has left (the model's own record, which the checks read)
     - every router
   * - Local grant of each output in the cycle before (``won_q``)
     - every router
   * - Order known, per input VC
     - every router
   * - Credit and token returns that arrive in the current cycle, per VC of
       the next router's west input
     - sender of each link
   * - Credit and token spends of the three cycles before, per VC of the next
       router's west input, cleared by a hand-back
     - sender of each link
   * - Registered credit counter and landing token per VC of the next router's
       west input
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

A return arrives in the cycle after the registration that frees its slot and
is added to the registered counter or token at the end of that cycle.
Allocation reads the registered values only. Qualification and the grant
check also count the returns that arrive in the setup cycle. Aged bits,
traffic classes and urgency only decide which flit is offered, how it ranks
and which passing heads stop, and the aged bits are free apart from aged
picks, so every threshold and aging history is covered.

The run ``bypass_reset`` adds one reset of the whole network between any two
cycles. Every register of the reset table (Router design, Candidates and setup
requests) takes its reset value, the packets in flight are lost and cleared
like delivered packets, and injection goes on in the first cycle after the
reset.

Bypass rules
~~~~~~~~~~~~

These rules pass the model. They are the specification of ``wp_router_bypass``
and of the bypass additions to ``wp_router_credit``. Cycle ``t`` is the
allocation cycle of a candidate, and ``t + 1`` its setup cycle.

#. The requests that want a link are the east request of the link's sender
   and every upstream request whose planned stop lies beyond the sender. Both
   ends of a link receive exactly these requests, including those that stop
   at the receiver, and rank them by one static order: aged before not aged,
   then nearer source before farther. The local request is at distance 0.
#. A router grants its output link only to the top-ranked request for that
   link. If the top request is its own, the grant is certain. A passing top
   request is granted only if it is also the top request of the router's
   incoming link, the router's input buffer for its VC is empty and has no
   write registered for the current cycle, the router holds a credit (the
   flit stops at the next router) or the landing token (it passes the next
   router), counting the returns of this cycle, and the output VC is free for
   a head or held by the west input for a body flit. A head also needs that
   no front flit of the router is an aged head routed to the same output VC.
   In every other case the link stays idle for the cycle. A lower-ranked
   request is never promoted.
#. The receiver of a link takes the top-ranked request of that link. If it
   stops here, the flit is written into the input buffer. If it passes and
   this router granted its own output to it, the bypass multiplexer is set.
   Otherwise the flit is cut short into the input buffer, on the landing slot.
   If no request wants the link, nothing is expected.
#. Allocation picks the candidate of each output for the next cycle. A VC
   offers the flit behind its own candidate when that candidate applies, its
   front flit otherwise, and the landing flit when it holds no such flit. The
   landing flit is described by its setup request, with the route and planned
   stop registered with the decision for a head and the held route and planned
   stop of the VC for a body flit. A flit written from the west input at the
   end of a cycle is in the VC's offer in the next cycle.
#. A VC's own candidate is the candidate that names the VC and passes the
   front condition (rule 6). It applies when its output VC check (rule 7)
   holds and it holds its credit or token in the registered counters, or a
   return is due in ``t``: a spend at the end of ``t - 3`` that was not handed
   back, or a token taken at the end of ``t - 1``. Allocation sees the output
   VC owner, the credit counter and the landing token as registered, changed
   only by a candidate that applies. A head that applies claims the output VC
   and a tail releases it. The candidate takes the token where its plan passes
   the next router and the token is registered or due straight back, and a
   credit otherwise. A head is offered when the output VC is then free, a
   body flit when its own input holds it.
#. Every winner is registered with ``stored`` (clear for a landing flit until
   it arrives), ``behind`` (offered behind its VC's own candidate, which
   applied), ``again`` (offered as its VC's own candidate, which did not
   apply) and the output of that candidate. It passes the front condition
   when ``stored`` is set, ``behind`` is clear or the candidate ahead was
   granted in ``t``, and ``again`` is clear or that candidate was not granted.
   A candidate that fails sends, spends, claims and releases nothing.
#. In ``t + 1`` the east candidate is qualified on the registered state and
   the returns that arrive in ``t + 1``. A candidate that stops at the next
   router needs a credit. A candidate that plans to pass it is sent with its
   planned stop when the token is registered or arrives, and otherwise with a
   stop at the next router on a credit. It must also pass its output VC
   check, a bit registered with the candidate in ``t``. The check finds the
   output VC free for a head, or held by its own input for a body flit, in
   the owner registered at the start of ``t`` as the grants registered at the
   end of ``t`` change it: a local head claims, a local tail releases and a
   passing head claims for the west input. The releases of the traversal in
   ``t`` (a passing tail that arrives, a claim handed back for a flit that did
   not come) are left out, because a head is offered in ``t`` only where the
   view shows its output VC free, which those VCs never are. The bit then
   equals the check on the registered owner in ``t + 1``, and the model
   asserts that it does for every candidate that passes the front condition
   at the front of its VC. The second build of the router (Router design,
   Second build) fails the check of a body flit on any release of its VC.
   The model checks the body flit without the release, and since the
   assertion holds, no release of its own VC ever meets a body flit at the
   front in the model, so both rules give the same outcome there. A sent
   request
   that is the top request of its link is granted, and a candidate that is
   not sent leaves its link to the passing requests. A local-output candidate
   qualifies on the front condition alone.
#. Allocation ranks an offer above the pending offers of its input when it
   holds its resource in the view, when its output VC spent a credit or token
   at the end of ``t - 2`` that was not handed back, or when the candidate
   that applies takes the token with a stop beyond the next router.
#. Every reservation is made when the setup decision is registered: the credit
   or landing token is spent, a head claims the output VC, a candidate sent
   from a buffer leaves it and its freed slot is returned, and a tail sent
   from a buffer frees the output VC.
#. When a router grants a flit that passes the next router, and the next
   router's registered decision lets that same request pass, the landing
   token comes straight back. It arrives in the next cycle and can be spent
   in that setup cycle. The next router returns the token for every request
   it lets pass, also for one that the sender stopped. Such a return must
   find the sender holding its token, or coincide with the refill of that
   token, and it is absorbed.
#. In the traversal cycle, a router whose registered bypass sees no flit on its
   west input gives back what it reserved for that grant (the credit, or the
   landing token unless it already came back), clears the spend from its
   history and frees the output VC it claimed. A router that expected a write
   and receives nothing gives back nothing, because the sender of its link
   either sent the flit or gives back its own reservation.
#. A router that registers a head, whether it stops, is cut short or passes,
   computes the head's route and planned stop from the request's destination.
   A head that is written or passes sets the held route and planned stop of
   its VC (straight through for a passing head), a body flit takes both when
   it is written, and a tail clears them. A passing tail also frees the output
   VC when it passes, not when it is granted.
#. A slot freed by a registered setup grant or by ejection is returned at
   that registration and arrives at the sender in the next cycle, where
   qualification counts it. Allocation counts it one cycle later, which closes
   the credit loop in three cycles. The freed slot refills the landing
   reserve before it returns a credit.

Rules 4 and 6 hold the fixes of two findings of the ninth design review, and
the model catches each finding as a planted fault. Without the term of
``again`` in rule 6 (P1), a candidate offered again while its own flit was
sent on a return of its setup cycle passes the front condition in the next
cycle although its flit has left. Without the write of rule 4 (P2), a VC whose
flit was written from the west input in the cycle before looks empty to
allocation, which hides that flit and can offer the next landing flit ahead of
it. Rule 12's refill order was not needed for safety in the model of the
previous plan (B6), and it is kept because it restores the landing token, and
with it bypass, as soon as possible.

The check for a registered write in rule 2 is needed in this pipeline as in
the previous ones (planted fault B4). Router 0 sends A to router 2, and router
1 lets it pass. Router 0 then sends B to router 3 on its straight-back token.
Router 1 lets B pass on its own token and returns router 0's token, and
router 2 cuts B short, because A is still in its buffer. In the next cycle
router 0 sends C to router 3 on that token, and router 1 stops C, because B
holds its token. Without the check, router 2, which A has just left, lets C
pass while B is still on the link and returns to router 1 the token that B
holds.

The pipeline plan leaves four points open, and the model decides them as
follows:

* A candidate that applies spends the token in the view where its plan passes
  the next router and the token is registered or due straight back, and a
  credit otherwise (rule 5).
* For the resource tier, a spend of the output VC at the end of ``t - 2``
  counts as due whichever resource it was and whichever the offer needs
  (rule 8).
* A straight-back token arrives as a return in the cycle after the grant, so
  allocation in that cycle does not see it in the registered token (rule 10).
* An offer that wins as an aged pick keeps the aged bit for its request.

Bypass properties
~~~~~~~~~~~~~~~~~

A message that a state does not expect stops the run with an error:

* a flit arrives at a router that expected nothing, or in place of the
  request that router expected, from another source or VC or with other head
  and tail bits (routers disagree),
* a candidate passes the front condition but does not name the front flit of
  its VC, so that its grant would take another flit,
* the output VC check of a candidate that passes the front condition and
  names the front flit of its VC differs from the registered owner,
* a candidate names the front flit of its VC, finds its output VC and holds
  its credit or token in the registered counters, and is not sent, or an aged
  request is not granted by its own router,
* a request is sent without the credit, token or output VC it needs, or a
  landing token is spent while not held,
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

The model records the position of the flit that each candidate names, and
whether that flit has left, apart from the front condition. The second and
third checks compare the two. The third is the step of the head-of-line bound
in which an aged pick that is eligible in its setup cycle is granted there
(Router design, Rules for verification).

A front flit is eligible here when it is routed east, is not named by its
VC's candidate, finds its output VC free (head) or held by its own input
(body flit), and holds a credit, or the landing token where its plan passes
the next router, in the registered counters. The exception covers a lost
claim: a head that takes effect may hide the other heads of its output VC,
and a candidate that takes effect may take the last credit or the token. This
is the allocation step of the head-of-line bound (Router design, Head-of-line
bound, step 3), which the front condition exists for. The check works out the
exception from the flit that the candidate names and the registered state,
not through the front condition or the view that it checks.

The straight-back check runs at registration, so a return that coincides with
a refill of the same token is counted once, as the one token wire of the link
carries it.

Five invariants hold in every state:

* for every link and VC the credits, the landing token, the returns on their
  way back, the buffer count and the outstanding reservation add up to the
  number of slots,
* the landing token is held, on its way back, in use or reserved exactly once,
* every injected flit that has not been delivered is in exactly one buffer or
  traversal register,
* a credit spent two cycles before, which allocation counts as due, belongs to
  a flit stored at the next router, whose grant will return it,
* a credit spent three cycles before, which ``applies`` counts as due now,
  belongs to a flit stored at the next router or is on its way back.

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
       longer than two flits; more than four flits in a run (three in the run
       with a reset); buffers of four slots (runs use two and three); ejection
       backpressure and the credits of the local output, so a local candidate
       spends nothing in the view; latency hints, traffic classes, urgency,
       the wait class, the rotation pick, the round robin and the output stage
       of allocation (the input stage keeps the resource tier and the rule for
       offers with no order, and every known order is a free choice); the
       one-candidate limit per input; more than one reset, and the reset in
       the full-size run; the minimum build and its allocation in the setup
       cycle; the count of cycles in the head-of-line bound (the view check
       holds only its allocation step and the step of an aged pick at setup,
       and liveness only asks that the row can drain)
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
     - 106,815
     - 150 s
   * - ``bypass_three_slots``
     - as above with 3 slots per VC (2 credits)
     - 69,703
     - 212 s
   * - ``bypass_row_of_five``
     - 5 routers, hop limit 4, 2 slots per VC, 2 packets
     - 21,204
     - 34 s
   * - ``bypass_reset``
     - as ``bypass`` with 2 packets, 3 flits and one reset of the network
     - 8,965
     - 14 s
   * - ``bypass_qualify_at_setup``
     - as ``bypass`` on ``model/bypass_previous.m``, qualified in the setup
       cycle as the router is built
     - 67,013
     - 79 s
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

Every run uses one thread. The bypass times are those that ``make`` printed
for each target, for the search and the liveness proof, on a shared machine at
a load of 17 to 26 on eight cores, while up to three other model jobs and the
jobs of other users ran on the same four cores. They vary with that load. A
first ``make model-bypass`` beside two fault runs reached the five-minute
limit in its liveness proof, and it passed in 150 s when no other model job
ran. At that load the model of the previous plan took 169 s for its 100,389
states (``make model-bypass`` before this pipeline), against 87 s at a load of
15 to 18. The reorder times are from an earlier ``make model`` at a load of 15
to 18. The run with a reset at the size of ``bypass`` passed about 220,000
states in its search and did not finish its liveness proof within five
minutes, so that run injects two packets of three flits in all. Runs of the
previous model with five or six flits ran past five minutes, so every other
run injects at most four flits, which reaches every counterexample below and
every planted fault that the table lists as caught. The runs clear delivered
packets and choose the aged bit only where it can change a ranking. Deadlock
detection is limited to states with no enabled rule, because a drained row
repeats its own state. Liveness still fails a row that stops moving.

The registered output VC check of rule 7 leaves every state count unchanged,
because the bit follows from the rest of the state. With it, ``bypass`` found
no error in 106,815 states and its check took 263 s, and ``bypass_reset``
passed in 29 s with 8,965 states (``make model-bypass-reset``). Both ran at a
load of 20 to 48 on eight cores. At that load Rumur alone took 26 minutes to
generate ``bypass``, so that run was generated, compiled and checked by hand
with the options of ``make model-bypass``. A ``make model-bypass`` of the
model before the change, at a load near 28, reached the five-minute limit in
its liveness proof. ``bypass_three_slots`` and ``bypass_row_of_five`` passed
on the model before the change (224 s and 68 s) and were not run again.

Three reads in three entries never fill the read table, so one reorder run
has two entries. Its slots cannot run out, so it drops the cover point of a
walk that takes the last free slot. The orphaned response is only reached in
the run with a reset, and entry reuse only with two entries. Every other
reorder cover point is reached in every reorder run.

At three slots per VC the last-free-landing-slot case needs more packets than
the model injects, so that cover point is dropped from the run. The row of
five and the run with a reset carry no cover points. Every other cover point
is reached in the runs that carry it. Besides the cases listed under
Counterexamples, the cover points show a candidate dropped behind a candidate
that a passing request outranked, a passing head cut short by an aged head, a
landing flit allocated in its traversal cycle for either output, a landing
flit that does not arrive with its candidate dropped, a planned stop cut to
one hop at qualification, and a candidate behind the front of its VC whose
claim or release the output VC forecast leaves out. For the planned pipeline
they also show requests sent on a credit and on a token that returned in
their setup cycle, a request sent on a return of its allocation cycle, a
candidate that applies on a return due now, a candidate offered again while
its own candidate sets up, and dropped when that candidate was granted, a
candidate not sent for want of a credit, of the landing token and of its
output VC, which a passing head took, an offer with no order picked as aged
over a known order, and a straight-back token for a stopped request absorbed
by a sender that holds its token. Two more show an output VC check that
takes a claim, and one that takes a release, registered at the end of the
candidate's allocation cycle. The runs of ``model/bypass_previous.m``
keep the cover points of that model (``make model-bypass-previous`` and
``make model-bypass-qualify-at-setup``).

Counterexamples
---------------

Each of these became a rule above and a directed test. The mesh testbench runs
the bypass cases as ``ce_naive_promotion``, ``ce_lost_upstream``,
``ce_aged_local_stop`` and ``ce_token_twice`` (test-mesh), the forecast case
as ``pipe_forecast_lock`` and the due-token case as ``pipe_due_token_cut``.
The reorder-buffer case is covered by ``ni_init_tables_full`` and
``ni_init_same_id_reverse`` (test-ni_init). With the rules above, the model of
the planned pipeline found no counterexample. The due-token trace comes from
planted fault B4 in the model of the previous plan, and the findings P1 and P2
of the ninth design review are planted faults of this model.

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
   * - Token of a flit cut short, due for the next flit (B4, previous plan)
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
specification (Router pipeline), with the front condition of rule 6 applied to
every effect of a candidate: the flit offered behind it, the credit or token
it spends, and the claim or release of its output VC. A cover point confirms
that the forecast leaves out the claim or release of a candidate behind the
front of its VC. The view check of the bypass properties holds the allocation
step of the head-of-line bound, so a fault in any of these effects that hides
an eligible flit, or shows it without its credit or token, stops the run
(planted faults B12 and B17, and in the model of the previous plan also B13,
B18 and B19). The model does not count cycles, so it still leaves out the
bound itself. The directed case ``hol_pending_candidate`` of the formal
testbench checks the bound (Router design, Head-of-line bound).

The architecture states that a router letting a flit pass returns the landing
token from its own registered decision. Taken literally, the token is returned
also when the flit never reached that router, so the sender holds it twice or
gets back a token it never spent. Rule 10 qualifies the return with the
sender's own grant and rule 11 removes the second hand-back. The architecture's
claim that the static order alone makes all routers agree also needs rule 2:
the order agrees, but a router that stops the top request for a reason only it
can see must not pass its link to the next request.

Planted faults
--------------

Each fault was applied by hand to a copy of a model with its cover points
removed, because a cover point that is not reached stops a run before the
liveness check, and run once on one thread. The table gives the property that
stopped it and the states searched until then. P1, P2 and P5 are the findings
of the ninth design review planted in this model, P1 and P2 on the
``bypass`` run and P5 on the run with one reset at the size of ``bypass``.
The B faults were first planted in the model of the previous plan. Those
marked with a number of states were applied again to this model on the
``bypass`` run. The rest were not run on it, so their earlier
result holds for ``model/bypass_previous.m`` only. V1 and V2 break the output
VC check of rule 7 and were run on the ``bypass`` run with the check that
compares it with the registered owner also removed, so that the protocol
checks alone must catch them. O1 to O8 were run on the reorder model described
here, O7 with one tile reset.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Caught by
   * - P1
     - Front condition without the term of ``again``, as planned before the
       ninth design review
     - candidate passes the front condition but does not name the front flit
       of its VC (105,201 states)
   * - P2
     - A flit written from the west input reaches the offer of its VC one cycle
       late, which the plan allowed before the ninth design review
     - allocation hides an eligible front flit (6,747 states)
   * - P5
     - The grant register and the traversal flit keep their values through
       reset, in the run with one reset at the size of ``bypass``
     - slot conservation invariant (590 states)
   * - B1
     - Promote the local request when the top passing request cannot pass
     - not run on this model. Previous plan: flit arrived in place of the
       expected one
   * - B1c
     - Promote the local request when the top request lost the incoming link
     - not run on this model. Previous plan: flit arrived in place of the
       expected one
   * - B2
     - A passing head records no straight-through route
     - not run on this model. Previous plan: body flit written with no held
       route
   * - B3
     - Bypass with a non-empty input buffer
     - straight-back landing token for a request that the sender did not
       grant, while its token is lent (55,310 states)
   * - B4
     - Ignore the write registered for the current cycle in the empty check
     - straight-back landing token for a request that the sender did not
       grant, while its token is lent (32,356 states, Bypass rules)
   * - B5
     - Hand the landing token back on an unused link after it came back
     - not run on this model. Previous plan: landing token handed back while
       held (row of five), and not caught in the row of four, where a link
       whose token came straight back never goes unused
   * - B6
     - Return a credit before refilling the landing reserve
     - not run on this model. Not caught in either row of the previous plan
       (Bypass rules)
   * - B7
     - Spend the credit when the flit arrives, not at the setup decision
     - not run on this model. Previous plan: slot conservation invariant
   * - B8
     - Keep the output VC claimed when the granted link goes unused
     - not run on this model. Previous plan: liveness (the row cannot drain)
   * - B9
     - Do not advance the local buffer head at the setup decision
     - not run on this model. Previous plan: every injected flit is in
       exactly one place
   * - B10
     - Send the request of a candidate without the front condition
     - candidate passes the front condition but does not name the front flit
       of its VC (26,945 states)
   * - B11
     - Cut the planned stop to one hop without checking the credit
     - not applied, because this pipeline cuts the stop only at
       qualification, which checks the credit with it. Previous plan: not
       caught with setup from flops, and caught in the router as built by the
       range check on the credit counter
   * - B12
     - Count the claim or release of a candidate that passes the front
       condition in the output VC forecast, without its owner and resource
       terms
     - allocation hides an eligible front flit (33,186 states)
   * - B13
     - B12 without the front condition
     - not run on this model. Previous plan: allocation hides an eligible
       front flit
   * - B14
     - Qualification without the credit or token, and no check of the sent
       request
     - range check on the credit counter, a credit spent at zero
       (541 states)
   * - B15
     - A handed-back grant keeps its spend in the history
     - a credit counted due belongs to a flit stored at the next router
       (6,859 states)
   * - B16
     - Qualification without the output VC, and no check of the sent request
     - head flit interleaved into an open packet (53,579 states)
   * - B17
     - Spend the credit in the view for every candidate, without the front
       condition
     - allocation shows an eligible front flit without its credit or token
       (14,515 states)
   * - B18
     - Take the token in the view for every candidate, without the front
       condition
     - not run on this model. Previous plan: allocation shows an eligible
       front flit without its credit or token
   * - B19
     - Spend the credit in the view for a candidate that passes the front
       condition but does not apply
     - not run on this model. Previous plan: allocation shows an eligible
       front flit without its credit or token
   * - V1
     - The output VC check leaves out the claim of a head that passes in the
       candidate's allocation cycle
     - request sent without its credit, token or output VC (33,322 states)
   * - V2
     - The output VC check leaves out the local grant of the candidate's
       allocation cycle, both the claim of a head and the release of a tail
     - eligible candidate at the front of its VC not sent (1,980 states)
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
