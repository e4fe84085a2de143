Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan found six more cases.
Each row gives the failing case, its severity, the fix now in the design or the
reason for none, the test or run that covers it, and its result on the current
RTL, which last changed in commit 7da7ef3.

The results of test cases, figures, cover points and the proofs of the
per-landing subset come from one per-landing run of
``make lint test elab coverage formal-ci`` at seed 1 on that RTL, and a result
cell names the make target that gave it. A target that runs on both builds
passed on both, except for the cases that the minimum build leaves out (the
bypass cases of test-mesh and the regulator figures), which ran on the default
build only. Every cover point, those of the review findings (``review_*``)
included, was reached in that run (38 of 38, make coverage). The Murphi
results come from a run of ``make model`` on the same tree, in which all six
runs passed with the state counts of the Murphi models document.

Synthesis, layout and the proof tasks of ``make formal`` outside the
per-landing subset were not rerun. Their cells say so and give the last
recorded result with the RTL it ran on, as the synthesis document and the
Results section of the formal document record them. The router of commit
c872d6d is the router of the current RTL, and the register-array router is the
earlier one that the formal document names. A finding without a test that runs
is named as a gap.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - R1
     - A router with one credit left grants flit A in one setup cycle and, since
       the credit was spent only on arrival, flit B in the next, which lands in
       a full buffer. Two heads can claim one output VC in consecutive cycles in
       the same way, and two flits can take one landing slot.
     - high
     - Every reservation (credit, landing token, output VC, buffer head) is made
       when the setup decision is registered. An unused reservation is handed
       back by exactly one router.
     - ``router_last_credit`` (test-router), the no-full-buffer assertions of
       the router checker in every router and mesh case, the buffer proofs
       (``buffer_mesh2x2_hop1`` of formal-ci, the others in ``make formal``)
       and the Murphi bypass model (``make model``)
     - router_last_credit passes, make test-router. buffer_mesh2x2_hop1
       proved, make formal-ci. The other buffer tasks not rerun,
       buffer_mesh2x2_hop3 last proved on the router of c872d6d. make model
       passes.
   * - R2
     - A body flit is cut short at a router that its head bypassed. That router
       holds no route for the packet, so the flit leaves on a stale route or
       waits for ever.
     - high
     - A router that lets a head pass records the straight-through output as
       the held route of that input VC. The tail clears it.
     - ``r2_body_cut`` (test-mesh), the Murphi bypass model (``make model``)
     - r2_body_cut passes, make test-mesh. make model passes.
   * - R3
     - Three credits and a four-cycle credit loop cap one VC at 0.75 flits per
       cycle, below an HBM port's read rate.
     - high
     - The credit is returned from the downstream router's registered setup
       grant, closing the loop in three cycles. The local input advertises four
       slots.
     - ``chain_stream`` (test-mesh): one VC through a row of four routers.
       ``router_stream`` (test-router)
     - chain_stream 1.000 flit per cycle, make test-mesh. router_stream
       passes, make test-router.
   * - R4
     - Bulk flits that win locally on every router of a latency flit's path cut
       it short at each one, and bulk flits waiting for credits age and outrank
       it, so the aggressor scenario misses its 16-cycle budget.
     - high
     - Latency hints keep non-aged bulk flits out of local allocation for one
       cycle along a latency flit's path. Aging counts only cycles with a credit,
       with a threshold per class.
     - Aging rule: the router checker, ``hol_row1x4_hop1`` (formal-ci) and
       ``hol_mesh2x2_hop1`` (``make formal``). Hints: ``row_random``,
       ``row_random_1x6_h3``, ``mesh_2x2_random`` and ``mesh_6x6_random``
       (test-mesh) with the router checker, and ``top_figure_aggressor`` and
       ``top_figure_aggressor_regulated`` (test-top). See also T4.
     - top_figure_aggressor 9 cycles, regulated 10 (target 16), make
       test-top. Mesh cases pass, make test-mesh. hol_row1x4_hop1 proved,
       make formal-ci. hol_mesh2x2_hop1 not rerun, last proved on the
       register-array router.
   * - R5
     - A tile reset leaves a request without a table entry alive, so a stale
       read or write is issued after reset and the tile's first new request
       links behind it.
     - high
     - A tile reset flushes untagged requests, incomplete writes and the write
       buffer, refunds their tokens and orphans tagged entries. The ports stay
       not ready until the flush and the synchronized release are done.
     - ``ni_init_tile_reset`` (test-ni_init) and ``top_reset_tile_initiator``
       (test-top)
     - passes, make test-ni_init and make test-top
   * - R6
     - A request accepted before a region change is checked only at
       acceptance, so a tenant that stalls W or its token bucket writes or reads
       a region that now belongs to another tenant.
     - high
     - Every packet is checked when it is injected. A failing chunk is answered
       locally. A drain status bit tells software when older packets are done.
     - ``ni_init_fw_write`` and ``ni_init_fw_read_held`` (test-ni_init),
       ``top_firewall_write_midburst``, ``top_firewall_write_wstall`` and
       ``top_firewall_read_held`` (test-top)
     - pass, make test-ni_init and make test-top
   * - R7
     - A network reset alone clears only the network half of a clock-crossing
       FIFO, so the tile half replays old entries.
     - high
     - Each domain's reset is synchronized into the other, and either reset
       clears both halves of every FIFO through a handshake (see case 2 of the
       second review).
     - The reset cases of test-cdc (``fifo_*_reset*``, ``axi_cdc_*_reset*``
       and ``axi_cdc_first_access``), and ``top_reset_noc_idle`` and
       ``top_reset_noc_tiles_traffic`` (test-top)
     - pass, make test-cdc and make test-top
   * - R8
     - The reorder buffer counted packets, so reads split into two chunks
       allowed only 32 outstanding reads.
     - medium
     - A 64-entry read table per AR and 64 data slots per chunk, allocated in
       AR acceptance order, and a 32-entry write table.
     - ``ni_init_tables_full`` and ``ni_init_write_table_full``
       (test-ni_init), ``top_outstanding_limits`` (test-top)
     - pass, make test-ni_init and make test-top
   * - R9
     - The four-link traversal path and the setup path are near or over the
       2,222 ps cycle and were never timed with wires.
     - high
     - Head-flit registers, a buffered bypass write fan-out, a feedthrough
       budget in the SDC, and a routers-only 1x5 row in the layout runs, which
       is not built.
     - ``make synth-router`` (the router alone at the slow corner, without
       wires) and ``make synth-bypass`` (four-link traversal and setup paths
       with link wires). ``make pnr`` has no 1x5 row.
     - synth-router on the router with its link drivers: -520 ps, -358 ps
       sized. synth-bypass on the same router, unsized: +246 ps traversal
       over four links, -474 ps setup over three. No 1x5 layout, a gap.
   * - R10
     - A router is about 60,000 cells and the 6x6 routers about 2.1 million, too
       many for flat synthesis, and a router block needs about 18 GB to lay
       out.
     - medium
     - Each distinct module is synthesized once and the 6x6 top assembled from
       them. Blocks are laid out one at a time.
     - ``make synth`` (every distinct block of the 6x6 design) and
       ``make pnr``
     - not rerun. The last block runs (synth-router, synth-node_*,
       synth-regs) sum to 12,995,026 cells. The whole make synth was not
       run. make pnr has routed only router_credit, a gap.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - S1
     - Routers R0 to R3 in a row. R0's aged flit A plans to stop at R3. R1 must
       stop A for a reason only R1 can see (its buffer for A's VC is not empty,
       or it lacks A's landing token) and gives its east link to its local flit
       B, which plans to turn at R2. R2 ranks A above B by the static order and
       sets its bypass for A, so B is carried on to R3 with no slot reserved.
     - high
     - The Murphi bypass model reproduced the fault and settled the rule. A
       router grants an output only to the top-ranked request for it, and if
       that request cannot pass for a local reason the link stays idle for the
       cycle. No lower-ranked request is promoted. Both ends of a link rank the
       same set of requests, including those that stop at the receiver.
     - ``s1_top_stopped_local`` and ``corner_unused_grant_turn`` (test-mesh,
       6x6 mesh) with the port-level agreement check of the mesh testbench,
       the bypass agreement assertion of the router checker, and the Murphi
       bypass model (``make model``)
     - pass, make test-mesh. make model passes.
   * - S2
     - A network reset alone clears the network-side pointers of an idle FIFO at
       once. If the cleared pointer reaches the tile clock before the reset
       does, the tile side sees a full FIFO and replays old entries. A reset
       asserted asynchronously into the running domain can make it metastable.
     - high
     - Each reset resets only its own domain. The other domain learns of it
       through a synchronizer, blocks its side, and the crossing pointers are
       cleared only after both sides have blocked.
     - ``fifo_stale_pointer_push_reset`` and ``fifo_stale_pointer_pop_reset``
       (test-cdc), and the other reset cases of test-cdc and test-top
     - pass, make test-cdc and make test-top
   * - S3
     - A tenant whose target tile holds AWREADY low fills every buffer of one
       VC on the path with its own writes, and another tenant's requests on the
       same links never get a credit.
     - high
     - A target interface that makes no progress for the stall limit is fenced
       and answers every request with SLVERR, so the mesh drains. The fence is
       logged and cleared by software.
     - ``ni_targ_fence`` (test-ni_targ) and ``top_target_fence`` (test-top).
       A subordinate that makes some progress is covered by T2.
     - pass, make test-ni_targ and make test-top
   * - S4
     - After a network reset alone the firewall came back disabled, so every
       tenant could read every other tenant's memory until software
       reprogrammed it.
     - high
     - The firewall resets enabled with every region disabled, so every access
       is refused until software has programmed it.
     - ``regs_reset_values`` and ``regs_reset_values_after_reset``
       (test-regs)
     - pass, make test-regs
   * - S5
     - Bulk reads queued at an HBM port ahead of a victim's latency-class read
       add six network cycles each, and bulk responses blocked in the mesh stall
       the shared R channel.
     - high
     - The target interface issues a read only with a response buffer reserved
       for it, issues latency-class requests first, and marks them with AxQOS
       bit 3 for a subordinate that serves higher AxQOS first.
     - ``ni_targ_isolation`` (test-ni_targ), ``top_figure_aggressor`` and
       ``top_figure_aggressor_regulated`` (test-top)
     - ni_targ_isolation passes, make test-ni_targ. top_figure_aggressor 9
       cycles, regulated 10 (target 16), make test-top.
   * - S6
     - The four-link traversal path has no margin and is never timed at its real
       length, because the 1x5 row holds only routers and the 3x3 mesh has at
       most two links in line.
     - high
     - Open. No layout run holds the 1x5 row. The layout plan must place it
       at the full node pitch.
     - ``make synth-bypass`` with link wires, and ``make pnr``
     - open, no layout of the path, a gap. Last synth-bypass, before the
       injection-time tier: -657 ps.

Third review
------------

The bypass control with landing tokens and latency hints, the regulators, and
the target fence with its condition for a subordinate that makes too little
progress were reviewed before their RTL against the requirements and the
specification sections that describe them.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - T1
     - Two writes with AWID 3 to one address wait at a stalled HBM target. The
       younger one arrived with higher urgency because its initiator's bucket
       had refilled, so the target issues it first and the older data wins.
     - high
     - Urgency chooses only among the oldest waiting request of each
       subordinate ID. A checker assertion compares the issue order per ID with
       the arrival order.
     - ``ni_targ_urgency`` (test-ni_targ), ``assert_issue_id_order`` of the
       target checker in every test-ni_targ and test-top case, and
       ``top_regulator_same_id_order`` (test-top)
     - pass, make test-ni_targ and make test-top
   * - T2
     - The fence measured a request's age from its injection. Reads to a fast
       target queue behind a slow target's requests on a shared VC and arrive
       older than the stall limit, so the fast target is fenced too.
     - high
     - While the head of a request packet waits at the target's own intake,
       the fence counts the cycles in which the subordinate holds the port
       back less the cycles in which it moves, and fences the target when
       the count passes the stall limit. Time spent in the mesh never counts.
     - ``ni_targ_fence_age`` and ``ni_targ_fence_age_limit`` (test-ni_targ),
       ``top_slow_target`` (test-top)
     - Both ni_targ cases pass at seeds 1, 2, 7 and 9, make test-ni_targ.
       top_slow_target 687 cycles against its limit of 1,555 (99 alone), make
       test-top at seed 1. The limit does not follow from the specification,
       which gives 176,583 (test plan, Slow-target bound).
   * - T3
     - A fence fired while the subordinate had taken an AW and two of its four
       W beats. The rest were dropped, so the subordinate took the first beats
       of the next write as the end of the old one.
     - high
     - A raised AxVALID stays high until its handshake and every issued AW gets
       all its W beats, with zero strobes for beats offered after the fence.
     - ``ni_targ_fence_wstall`` (test-ni_targ)
     - passes, make test-ni_targ
   * - T4
     - Hints kept bulk flits out of allocation at routers where the latency
       flit turned or had no credit, and the masked cycles did not count toward
       aging, so a bulk flit could starve. Used in the cycle it arrived, a hint
       put two more links on the setup path.
     - high
     - A hint carries the planned stop distance and is obeyed only by routers
       the flit would pass. It is asserted only while the flit is eligible, is
       registered by the receiver and applied in the next cycle, and a masked
       cycle counts as a lost eligible cycle for aging.
     - Head-of-line assertion of the router checker in the random cases of
       test-mesh (``row_random``, ``row_random_1x6_h3``, ``mesh_2x2_random``,
       ``mesh_6x6_random``), ``hol_row1x4_hop1`` (formal-ci), and the setup
       path of ``make synth-bypass``
     - Mesh cases pass, make test-mesh. hol_row1x4_hop1 proved, make
       formal-ci. Setup path not rerun, last synth-bypass -372 ps before the
       injection-time tier.
   * - T5
     - With unequal rates, small-rate initiators waited longer on their own
       buckets, escalated and outranked the large-rate ones, which then fell
       17 percent short of their hotspot share.
     - medium
     - Escalation counts only cycles in which the bucket passed the packet and
       the mesh did not take it.
     - ``qos_escalate`` (test-qos), ``ni_init_reg_escalate`` (test-ni_init),
       ``top_figure_hotspot`` (test-top)
     - qos_escalate and ni_init_reg_escalate pass, make test-qos and make
       test-ni_init. top_figure_hotspot 6.3% (target 10%), make test-top.

Fourth review
-------------

Allocation one cycle ahead of setup, which moves local allocation off the setup
path, was reviewed before its RTL against the requirements and the Links and
credits, Router pipeline and Bypass control sections of the microarchitecture
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - P1
     - With returns arriving at 20 percent of the cycle and qualification after
       them, a setup request from four links upstream reached the distance
       ranking too late to meet 2,222 ps on the measured wire and ranking
       delays.
     - high
     - Returns leave flops and arrive by 15 percent, setup requests leave by 25
       percent, and the route and planned stop of a landing head are computed
       for every distance beside the ranking.
     - Setup path of ``make synth-bypass`` (synthesis document, Four-link traversal and setup paths)
     - not rerun. Last synth-bypass, before the injection-time tier: -372 ps
       (known issues).
   * - P2
     - Allocation counted the returns of its own cycle, which put a port input
       in front of the whole allocation, and hints waited for qualification.
     - high
     - Allocation reads only registered counters less the candidate's own
       spend. Hints leave from the candidate register.
     - Flop-to-flop path of ``make synth-router``, ``pipe_credit_taken`` and ``pipe_vc_taken`` (test-mesh)
     - Both pipe cases pass, make test-mesh. synth-router not rerun, last
       -520 ps flop to flop on the router of c872d6d.
   * - P3
     - A head passed a router and took the last credit there, and its body flit
       was cut short at that router. The body flit had a held route but no
       planned stop, so it could be sent past the head's turn.
     - high
     - A passing head registers its planned stop and urgency at every router
       it passes, and body flits take them from the held values.
     - ``pipe_body_turn`` (test-mesh, 4x2 mesh)
     - passes, make test-mesh
   * - P4
     - A latency VC streaming on three credits is always at zero credits when
       allocation runs, so a rank below every credit holder let a bulk flit
       take one output cycle in four.
     - medium
     - A flit waiting for a resource ranks with the holders when its output VC
       spent two cycles earlier, so its return is due, and below every other
       flit otherwise.
     - ``pipe_class_pending`` (test-mesh)
     - passes, latency share 1.000, make test-mesh
   * - P5
     - The rotation pick named an aged head that the allocation could not offer
       because the candidate beside it was assumed to claim the same output VC,
       and the pointer moved past it.
     - medium
     - The pick keeps its turn until its flit becomes a candidate, and the
       head-of-line bound counts the allocation cycle and the two cycles of a
       candidate that is not granted.
     - ``router_head_bound`` (test-router) and the head-of-line assertion of the router checker
     - passes, make test-router

The Murphi model of the new pipeline then found a deadlock that the review had
not: a candidate that can never qualify kept the forecast of its output VC
alternating between claimed and free, so the body flit of the packet that held
the VC was never offered. Allocation now applies a candidate's effects only
where it passes the matching check on the registered state. The case is in the
counterexamples of the Murphi models document and is the mesh case
``pipe_forecast_lock``, which passes in make test-mesh.

Fifth review
------------

With a hop limit above 1 an aged head could lose its output VC to passing heads
without bound. A passing tail releases the output VC at the end of its
traversal cycle, so allocation in that cycle offers no head for it, and in the
next setup cycle the next passing head claims the free VC. The router case
``router_claim_stream`` lost 32 claims after aging against the limit of four,
and the mesh case ``mesh_pass_stream_starve`` delivered the waiting packet only
when the stream stopped. A first fix, an output VC reserved by aged heads, was
dropped after its review showed a new endpoint after the failing setup path,
eligibility left on the old definition, and one grant every two cycles for
aged single-flit heads at different inputs. The rule adopted stops a passing
head at a router where an aged head waits for its output VC. It was reviewed
before its RTL against the requirements and the Bypass control, Aging and
Head-of-line bound sections of the router design and the bypass rules of the
Murphi models document.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - A1
     - The bypass rules, which specify ``wp_router_bypass``, still let a single
       flit from router 0 to router 3 of a row pass router 1 while an aged head
       there waits for the same output VC, so the new stop contradicts its own
       specification, and the Murphi model has no aged front flit.
     - medium
     - Rule 2 of the bypass rules names the aged head. The bypass model has a
       free aged-wait bit per router and VC that can only stop a passing head,
       with the cover point of a head cut short by it.
     - ``make model-bypass``; ``router_claim_stream``,
       ``router_single_flit_pass`` (test-router); ``mesh_pass_stream_starve``,
       ``mesh_pass_single_starve``, ``mesh_pass_two_stream_starve`` (test-mesh)
     - model-bypass passes with the cover point, make model. Router cases
       pass, make test-router. Mesh cases pass on the 1x4 row at hop limits 4
       and 1 and the 1x6 row at 3, none starved, make test-mesh.
   * - A2
     - The mask read the front flit of the input unit, which follows the grant
       multiplexer at the start of the worst allocation path.
     - low
     - The mask reads the head registers. An aged VC was not granted in the
       cycle before, so its front flit is in the head register, and the router
       checker asserts that no VC is aged while its grant is in traversal.
     - Router checker assertions (every router and mesh case);
       ``make synth-router``
     - checker holds in every case, make test-router and make test-mesh.
       synth-router not rerun, last -520 ps on the router of c872d6d.

Sixth review
------------

With a hop limit above 1 the head-of-line bound did not hold. Allocation
counted the credit of every registered candidate as spent, also of a candidate
that stood behind another flit of its VC and could never qualify. On the 1x4
row at hop limit 3 the local output of router 1 got such a candidate from the
west and the east input in turn, each taking the single credit of an eligible
head from the node in the allocation view. The head ranked as waiting for its
credit in every cycle, never reached the rotation and lost 120 cycles in a row
against the bound of ``T(c) + 43``. The fix, which applies a candidate's
effects only where it is the front flit of its VC, was reviewed before its RTL
against the requirements, the Allocation, Aging and Head-of-line bound sections
of the router design and the pipeline rules of the Murphi models document.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - H1
     - Gating the effects with the front check of the allocator puts the grant
       register, the check and a select in front of the credit and output VC
       view, which feed the worst allocation path.
     - medium
     - Two bits are registered with each input pick (the pick stands behind its
       VC's own candidate, the pick is stored or lands), and the front of the
       candidate in the next cycle follows from them and the grant register in
       about three gates.
     - ``make synth-router``; a simulation observer compared the registered
       front with the allocator's front check over 603,705 candidates of the
       formal simulations without a mismatch (not part of the testbench)
     - synth-router on the router with its link drivers: -520 ps, -358 ps
       sized. No testbench check compares the registered front with the
       front check, a gap.
   * - H2
     - A front head that finds its output VC owned by another input still
       spent the credit in the view, which cost the owner's tail one more
       eligible cycle.
     - low
     - The credit, token and output VC effects all need the candidate to find
       its output VC as qualification needs.
     - ``formal_sva_row1x4_hop3``, ``formal_sva_mesh2x2_hop3`` (formal-sva of
       formal-ci)
     - pass, 194 and 192 of 200 watched packets delivered, make formal-sva
   * - H3
     - The microarchitecture specification and the Murphi model rule still
       stated the spend without the front condition.
     - medium
     - Both state it, and the bypass model checks its forecast rule with it.
       The model applies the condition to the credit, token, claim and
       release of a candidate and checks that allocation offers every
       eligible front flit with its resource.
     - ``make model``
     - the seven runs pass, make model. The view check stops the planted
       faults B12, B13 and B17 to B19.
   * - H4
     - The directed case only printed a trace and relied on the router's
       assertion.
     - low
     - The case watches the head and requires its delivery within
       ``N(0) + 3`` cycles of its credit, with a verdict line.
     - ``hol_pending_candidate`` (formal-sva of formal-ci)
     - passes, H delivered 7 cycles after its credit (limit 49), make
       formal-ci

Seventh review
--------------

The planned pipeline for the network clock (Router design, Pipeline for the
network clock) was reviewed before its RTL against the requirements and the
router design, the Murphi models document and the microarchitecture
specification. The review found the consensus between neighbours with withheld
requests, the last landing slot, the returns around qualification, the bound
formulas apart from N1, reset in mid-traffic, the budget sums and the zero-load
figures sound. The section was corrected and shortened after it. Cases that
need the new RTL name the step of that section (RTL changes) that adds them.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - N1
     - Row R0 to R3, hop limit 4, east VC 2. Aged head H waits at R1's local
       input for VC 2, planned to R3, with three credits. R1's west VC 2 holds
       K0 and K, cut short there earlier. K0 passes R2 on the token and K is
       sent on K0's straight-back return. H qualifies in the next allocation
       on the token that K's stop beyond R2 makes due and is sent with
       ``hops`` of 2. R2's own local flit cuts K short, no token comes back,
       and H is withheld while eligible and loses its rotation turn. With 19
       more picks at two cycles each it can lose about ``T(c) + 81`` cycles
       against the bound of ``T(c) + 43``, and the plan's claim that an aged
       pick is never withheld was false.
     - high
     - An aged winner is sent with its planned ``hops`` only on a token it
       holds (registered, or arriving and not taken in the view). With only a
       due token and a held credit it is sent with ``hops`` of 1. Non-aged
       winners keep the due-token rule. The bound states that an eligible aged
       pick is not withheld and lists the aged pick that holds nothing as an
       assumption.
     - ``pipe_aged_due_token`` (test-mesh) on the current router, which
       counts the head's lost eligible cycles against ``T(c) + 43``. Step 5
       adds the checker assertion that an aged candidate holding a credit or
       token at qualification is never withheld, and the case then runs the
       new pipeline.
     - passes on the current router, make test-mesh. Step 5 not built.
   * - N2
     - Setup requests arrive at about ``260 + 178·d + 50·(d - 1)`` ps (438,
       666, 894 and 1,122 ps for distances 1 to 4) while the constraints
       assume 1,000 ps (45 percent) for all. Returns arrive at about 348 ps
       against 333 ps. The 3x3 mesh of ``make pnr`` has no straight path
       over two links, so the three- and four-link paths are never timed
       with real wires.
     - medium
     - Input delays per distance on ``link_rtr_ssr`` (488 to 1,172 ps) and on
       the flit (736 to 1,639 ps), a 170 ps flit feedthrough, and a return
       budget of 17 percent. Paths over two links are signed off only against
       these constraints.
     - The router SDC carries these budgets since step 2. ``make
       synth-router`` reports the worst path of every link port group against
       them, and ``make synth-bypass`` the paths over three and four links
       (Router design, Timing).
     - misses. Sized (``make synth-router``): setup-request output -239 ps
       from an incoming token, flit feedthrough -1 ps, flit launch +1 ps.
       ``make synth-bypass``, unsized: setup over three links -474 ps, over
       four -563 ps, four-link traversal +246 ps.
   * - N3
     - At a merge where a west VC and a local VC of equal class and urgency
       are eligible in every cycle, the wait class lets them alternate
       whatever their injection times, where the time tier preferred the
       older packet. No step measured the hotspot share.
     - medium
     - The hotspot share is measured at the priority register step and is
       listed under the effects. If it falls, the wait tier takes a coarse
       age carried in the head flit, a 3-bit log2 of the cycles since
       injection.
     - ``top_figure_hotspot`` (test-top), rerun by step 3
     - 6.3% (target 10%) on the current router, make test-top. Step 3 not
       built.
   * - N4
     - The setup endpoints were not budgeted. From a grant at about 1,790 ps,
       decode, buffering to about 44 selects, the input unit, the front
       multiplexer and setup time end at about 2,060 ps, not 1,870 ps, and no
       row held clock skew or uncertainty.
     - low
     - The setup table has these rows and every stage a 100 ps uncertainty
       row. The grant endpoints close at about 2,160 ps.
     - The grant endpoints in ``make synth-router``, reported from step 5
     - not run, step 5 not built
   * - N5
     - R1 lets X (R0 to R2, VC 1) pass on its last credit in ``s``. X is
       withheld, and R1 hands the credit back at the end of ``s + 1``. The
       spend history still shows the spend, so allocation in ``s + 2``
       counts a return due in ``s + 3`` that never comes, and the next VC 1
       flit is sent on it and withheld.
     - low
     - A handed-back grant clears its history bit.
     - ``pipe_handback_stream`` (test-mesh) on the current router: a stream
       started right after a handed-back last credit keeps one flit per
       cycle and every flit is delivered. Step 5 adds the checker assertion
       that no return is due for a handed-back grant. The bypass model
       requires every credit counted as due to belong to a flit stored at the
       next router, which stops the planted fault B15.
     - passes on the current router, make test-mesh. Step 5 not built.
       make model-bypass passes, and B15 fails it (Murphi models document,
       Planted faults).
   * - N6
     - ``front_q`` and ``next_q`` have 19 bits each and ``prio_q`` 6, so the
       new registers are 880 flops and about 4,400 cells, not 2,000, and the
       router about 96,100 cells, not 93,700.
     - low
     - Recounted in the cell table.
     - Cell count of ``make synth-router`` at step 3
     - not run, step 3 not built. Last synth-router, router of c872d6d:
       100,647 cells.
   * - N7
     - The worked case of the last landing slot blamed R2's aged flit for
       cutting B short, but B cannot pass R2 in any case, because R2's buffer
       of VC 3 holds three flits and the bypass rule needs it empty.
     - low
     - The case gives the full buffer as the reason.
     - Documents only. ``corner_cut_last_slot`` (test-mesh) covers the
       landing on the last slot.
     - corner_cut_last_slot passes, make test-mesh

Eighth review
-------------

Node storage above the flow's memory limit moved into RAM wrappers: the
reorder buffer data, the read requests and the write buffer data of the
initiator interface, and the response assembly buffers of the target
interface, which the two class sequencers share through a fetch register and a
two-flit output queue. The wrapper's read data is registered and defined only
in the cycle after a read enable. This review came after the RTL. It had the
requirements and the two interface documents, without the RTL, and worked
throughput, reads around writes, ordering, resets and backpressure through
them. Every case was then checked against the RTL, which already handled it.
The faults were in the documents, which now state each rule, and new checker
assertions and cases hold the RTL to them.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - M1
     - A bulk write chunk in one buffer and a latency write chunk in the other
       make both injection stages read the single RAM read port in one cycle,
       so one loads undefined data.
     - high
     - None needed. Only the head chunk is offered, and it stays at the head
       until its tail flit is loaded, so one stage reads at a time. The
       document says so.
     - ``wbuf_one_reader`` of the initiator checker in every test-ni_init
       case
     - holds in all 18 cases, make test-ni_init
   * - M2
     - A tile reset leaves accepted reads in the per-class queues, the ready
       queues or the walks. A new read takes a freed entry that a stale queue
       place still names, and the entry is walked twice.
     - high
     - None needed. The flush clears those queues, the walks, a request RAM
       read in flight and the R sequencer. The document lists them.
     - ``ni_init_reg_tile_reset`` (eight held reads, reuse of the freed
       entries) and ``flush_clears_reads`` of the initiator checker in every
       test-ni_init case
     - pass, make test-ni_init
   * - M3
     - A read of the request RAM is in flight when a new request of the same
       class bypasses into a ready queue with one free place.
     - medium
     - None needed. The room check counts the read in flight, and the bypass
       needs no read of the class in flight. The document says so.
     - ``ready_push_room`` of the initiator checker in every test-ni_init
       case
     - holds in all 18 cases, make test-ni_init
   * - M4
     - With RREADY low, a beat is read from the data RAM while the R queue
       holds three beats, and the next beat is read before the first lands.
     - medium
     - None needed. A beat is issued only while the queue occupancy plus the
       beat in flight is below 4. The document says so.
     - ``r_push_room`` of the initiator checker in every test-ni_init case
     - holds in all 18 cases, make test-ni_init
   * - M5
     - Stall limit 300. A read of ID {3,5} is answered by the fence, and the
       document released its entry and buffer when its last flit was fetched.
       After the clear a younger read of ID {3,5} is marked oldest and takes
       the late beats of the answered read, which also address a buffer that
       another read may own.
     - high
     - The RTL keeps an answered entry in its chain until its late last beat
       or B and drops every beat matched to an answered entry before the RAM
       and the codes. Only the buffer is released at the fetch. The document
       now says so.
     - ``ni_targ_fence_late`` (test-ni_targ)
     - passes, make test-ni_targ
   * - M6
     - A last R beat is taken at the port, and in the cycle of its match the
       fence is set or the tile reset begins, so the entry could be answered
       with SLVERR and completed by the match as well.
     - medium
     - The answer takes only entries still in a chain, and the match of the
       last beat wins over it. The rule is stated at the port: a last beat or
       B taken while the target is not fenced completes with the subordinate's
       response.
     - ``ni_targ_tile_reset_last``, and the testbench check of the rule in
       every fence and reset case of test-ni_targ
     - pass, make test-ni_targ
   * - M7
     - The synthesis document still showed the read chunk requests of the
       initiator as flops over the memory limit, a wrong size for the reorder
       slot codes and no macro count per node.
     - medium
     - Documents corrected, with the macros of every node kind.
     - Documents only. The macro counts come from ``make synth-node_compute``,
       ``synth-node_hbm``, ``synth-node_host`` and ``synth-node_periph``.
     - not rerun. Last runs, with the RAM macros of the current RTL: 8 and
       16 macros per compute node, 4 per HBM node.

Ninth review
------------

The replanned pipeline for the network clock (Router design, Pipeline for the
network clock) was reviewed before its RTL. The review had the requirements,
the router design, the bypass rules of the Murphi models document, the
interface and microarchitecture specifications and the OpenSMART slides
(Managing Distributed Arbitration), and did not read the RTL. No tool was run,
and the Murphi bypass model was not run because it does not yet follow this
plan. Cases were worked cycle by cycle on a row R0 to R4 at a hop limit of
four: consensus between neighbours with a return at the sender, the last
landing slot, returns in the cycle before, during and after qualification, an
aged head against passing two-flit packets, a packet boundary inside one VC
under contention, reset in mid-traffic, the merges in front of the HBM port and
every budget table. Consensus, the last landing slot, the aged head and the
packet boundary held as planned. The hotspot argument held as well, because the
heads in front of the port wait about six cycles per credit (one 128-byte read
every six network cycles at the port data rate), so they carry order bits when
it returns. The budget rows add up as written, and the credit loop keeps one
flit per cycle on three credits. The router testbench runs the aged head
against passing two-flit packets as ``router_aged_pass_returns``, and the parts
of the packet boundary that one router shows as ``router_order_changed`` (a VC
that offers a new packet ranks after every VC of known order) and
``router_owner_same_cycle`` (no head takes an output VC that a tail still
holds, also when the VC is claimed or released in the cycle the head becomes
a candidate). All three pass in both builds (make test-router).

The plan was then fixed for every finding and built once (Router design, First
build), and the Murphi bypass model follows the fixed plan (Murphi models
document). That build is not in the RTL. Every case in the table also passes
on the router as built (``make test-mesh`` and ``make test-router``, both
builds).

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - P1
     - Row R0 to R3, VC 1. R1's node sends a five-flit packet to node 2
       while node 2 stops ejecting. Its first three flits fill R2's west VC
       1, so R1 holds no east credit of VC 1 and none is due when the fourth
       flit W, a body flit, is picked in cycle ``t``. Ejection resumes and
       credits reach R1 in ``t + 1`` and ``t + 2``. W is sent on the first and granted in
       ``t + 1``. Allocation in ``t + 1`` finds W its VC's own candidate but
       not applying, offers W again from ``front_q`` and registers it. In
       ``t + 2`` that candidate has ``stored`` set and ``behind`` clear, so
       it passes the front condition, qualifies on the second credit and is
       granted. The traversal sends the tail W2, but the setup acts on W's
       body bit, so east VC 1 is never released and every later packet on it
       waits. The worked case of a
       return in the setup cycle expects this candidate to fail, but no term
       of the front condition makes it fail.
     - high
     - Every candidate registers the one-hot output of its VC's current
       candidate whenever ``own`` held, with ``behind`` where that candidate
       applied and ``again`` where it did not. The front condition needs
       that output in ``won_q`` for ``behind`` and absent from it for
       ``again``. The extra AO21 ends before the output VC check (Router
       design, Pipeline for the network clock, Candidates and setup
       requests). The count of candidates that were not sent includes
       these.
     - ``pipe_return_setup_twice`` (test-mesh)
     - Plan fixed, and fixed in the first build, which is not in the RTL
       (Router design, First build). Passes on the 1x4 row and the 1x6 row at hop
       limit 3, with the own-flit assertion of the checker on.
   * - P2
     - The plan puts a local flit into ``front_q`` in the cycle it is
       written and gives no rule or budget for a flit written from a mesh
       input. If that flit reaches ``front_q`` only from the buffer entries,
       one cycle later, two failures follow. In the default build R0 sends
       single-flit packets P (to node 1) and Q (to node 3) on VC 0, which
       land on R1's empty west VC 0 at the ends of ``t`` and ``t + 1``. P is
       offered as the landing flit in ``t`` and loses R1's local output to
       an older flit from the east input. In ``t + 1`` ``front_q`` is still
       empty, so the VC offers Q, which becomes the candidate of ``t + 2``
       with ``stored`` set, passes the front condition and is granted east.
       The traversal then sends P to R2. In the minimum build a flit written
       at the end of ``t`` is first allocated in ``t + 2``, so the credit
       loop takes five cycles on four credits (0.8 flit per cycle on one VC)
       and a corner-to-corner flit takes 29 cycles against the limit of 20.
     - high
     - A flit written from a mesh input at the end of a cycle is loaded into
       ``front_q``, or into ``next_q`` behind a front flit, in that cycle.
       Its fields come from the registered decision and the held plan, and
       its valid bit from its arrival, as for ``landed_q``. The timing budget
       gets the row from the flit at the end of the link through the input
       link buffer, an AND2 and the AO22 of the grant select to the register
       setup, about 190 ps after an arrival at 1,639 ps (distance 4 in the
       router constraints), so near 1,830 ps, and 1,929 ps with the
       uncertainty of P3. The minimum build loads the link flit the same
       way, which keeps its loop at four cycles.
     - ``pipe_landed_skip`` (test-mesh), and ``zero_load_6x6`` and
       ``chain_stream`` in the minimum build
     - Plan fixed, and fixed in the first build, which is not in the RTL
       (Router design, First build). ``pipe_landed_skip`` passes on both rows and in the
       minimum build, where ``zero_load_6x6`` takes 20 cycles and
       ``chain_stream`` 1.000 flit per cycle.
   * - P3
     - The seventh review gave every stage a 100 ps uncertainty row (N4).
       The plan drops it and takes clock skew out of the 222 ps kept for
       wires. With the row, the four-link setup path ends at 2,000 ps and
       keeps no margin beyond the wire share, against the 100 ps that the
       plan states. Two wide selects are also one buffer level short. The
       input pick drives about 60 loads (five output requests, the code
       select, 20 pair-order select inputs and about 30 candidate fields)
       where the row has one BUFx2 at a fanout of 10, and each read pointer
       bit of a circular buffer drives 256 AO22 inputs with no buffer row.
       Each adds about 40 ps (BUFx4f and BUFx2 against one BUFx2), so the
       traversal with circular buffers ends at about 1,995 ps and allocation
       at about 1,790 ps with the uncertainty. Any return or flit later than
       the constraints assume then fails the setup or traversal path.
     - medium
     - Every budget table ends with a 100 ps uncertainty row and has the
       buffer levels of the input pick and the read pointer. The router
       constraints carry the 100 ps as setup uncertainty, so a measured path
       meets the plan with at least 222 ps of slack. The four-link setup
       path has no margin left, and step 6 is built only if the traversal
       still ends by 2,000 ps after sizing.
     - ``make synth-router``, ``make synth-router_min`` and ``make
       synth-bypass`` after sizing, with the uncertainty in the router
       constraints, at step 5 and again at step 6
     - Plan fixed. Not met: ``make synth-router`` gives -620 ps as
       synthesized and -458 ps sized with the uncertainty, and ``make
       synth-bypass`` -236 ps across four links without it, so no stage keeps
       the margin that the budget asks.
   * - P4
     - Three bulk heads of equal urgency meet at one arbiter with injection
       times 0, 21,846 and 43,691, which heads held for more than 43,691
       cycles behind a slow target can carry. Modulo 2\ :sup:`16` each time is
       earlier than the next and the last is earlier than the first, so
       every request is outranked in ``order_q`` and none survives the order
       step. The arbiter grants nothing. The router as built skips the time
       tier in this case, and the plan has no such rule. The heads lose
       every cycle until they age, up to 1,024 cycles at the largest bulk
       threshold, and the output stays idle meanwhile.
     - medium
     - When no request of the highest code survives, each stage grants by
       its round robin over every request of that code. Both round robins
       run side by side and the OR of the survivors selects their result,
       one AO22 (39 ps) per stage. Allocation ends at 1,868 ps with P3
       included.
     - ``router_time_wrap`` (test-router)
     - Plan fixed, and fixed in the first build, which is not in the RTL
       (Router design, First build). ``router_time_wrap`` passes in both builds.
   * - P5
     - The reset rule lists the new registers that reset, and neither the
       four copies of the grant register and crossbar selects nor the
       position and tail bits registered beside ``order_q`` are in the list.
       With ``rst_noc_n`` asserted while R1 has a flit in traversal, as in
       the worked reset case, a copy that keeps its value drives the VC
       multiplexer and the crossbar in the first cycle after reset. If the
       link valid follows that copy, a flit leaves in that cycle, which the
       reset rule forbids.
     - low
     - The reset rule is a table of every new register with its value after
       reset, with the grant and select copies at no grant and the offer
       position and tail bits invalid. The packet time registers hold data
       only and are not reset.
     - ``router_reset`` (test-router) and ``mesh_2x2_reset`` (test-mesh)
     - Plan fixed, and fixed in the first build, which is not in the RTL
       (Router design, First build). ``router_reset`` and ``mesh_2x2_reset`` pass in
       both builds. The checker asserts the reset values in the first cycle
       after reset.
   * - P6
     - In the third run of the worked case of a return in the cycle a
       request is qualified, R0's flit takes R1's last credit at the end of
       W's allocation cycle and W is not sent. Allocation in W's setup cycle
       reads a counter of zero with no return due, so W does not apply and
       its VC offers W again, not the flit behind it. The plan expects the
       flit behind W to fail the front condition, so a test written to that
       outcome fails on a router built as planned.
     - low
     - The worked case now expects that W is not sent, is offered again
       and is sent on the next return.
     - ``pipe_credit_setup`` (test-mesh)
     - Fixed. ``pipe_credit_setup`` passes on the 1x4 row and the 1x6 row
       at hop limit 3.

Tenth review
------------

The plan that moves the target fence to the subordinate port (interface
specification, Target fence, and target interface design, Port fence) was
reviewed before its RTL. The review had the requirements, the plan, the
interface specification and the target interface, clock crossing and
microarchitecture documents. It worked through the fence with an AW presented
and its W burst partly sent, W ahead of AW, several requests queued in the
crossing, an R burst of the subordinate in progress when an answer is ready,
a clear during an answer or a dropped W burst, a tile reset during a fence, a
split FIXED burst at a peripheral node and the minimum build. W ahead of AW,
the presented flag, R switching at burst boundaries, the merged B of the width
converter, one response per request while fenced, a full answer queue, tile
and network resets and the minimum build held as planned.

The RTL of the fixed plan ran ``make lint`` and ``make elab`` on both builds,
and ``make test-ni_targ``, ``make test-cdc``, ``make test-dwc`` and ``make
test-top HARNESS_SIZES=2x2`` on both builds at seed 1. The 6x6 harness cases,
coverage, formal, mutants, synthesis and layout were not run for it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - F1
     - At an HBM target AW_0 (four beats) is presented with AWREADY and
       WREADY low, AW_1 waits in the crossing and the W FIFO holds W_0 with
       its strobes, then W_1. The fence answers both writes. The port keeps
       AW_0 and queues AW_1 as answered, and W_1 waits behind W_0. The fence
       is cleared, nothing is in progress, and the port passes through again.
       W_0 then writes all four beats, W_1 reaches the subordinate without an
       AW and shifts every later burst, and no B for AW_1 comes, so the next
       write of its ID hangs. A queued R answer can also follow the
       subordinate's R for a read issued after the clear, so a live read
       takes the SLVERR.
     - high
     - The port fence is a four-phase handshake. The interface holds its
       request until the fence is cleared, the port has acknowledged, and no
       request issued before the fence is still in the interface, the width
       converter or the crossing FIFOs (their push side sees them empty). The
       port stays fenced until that request is low and its answers, dropped
       bursts, open burst and presented AR or AW are done, so W_0 goes out
       with zero strobes after its presented beat and W_1 is dropped.
     - ``fence_port_discard`` (test-top), the checker of
       ``wp_axi_port_fence`` in every top-level case
     - Fixed. ``fence_port_discard`` fails on the RTL before the port fence
       (210 mismatches in the default build, among them 36 addresses
       issued and 161 W beats with strobes after the fence) and passes on both builds with it (make
       test-top, 2x2). No assertion of the port fence checker fired in the
       20 cases of the default build or the 19 of the minimum build.
   * - F2
     - The clear needs up to three tile cycles to reach the port, and a read
       issued right after it needs one network flop and two tile flops. With
       the tile clock slower than half the network clock both arrive in the
       same tile cycle, and a port that registers its mode answers the live
       read with SLVERR.
     - medium
     - The interface issues no new AR or AW while its request or the port's
       fence state, synchronized back to the network clock, is high.
       Answers to the initiators still follow the fence flop, so the delays
       of the specification do not change.
     - ``fence_port_discard`` (test-top), ``fence_clear`` and ``fence_late``
       (test-ni_targ)
     - Fixed. ``fence_port_discard`` passes on both builds, and
       ``fence_clear`` and ``fence_late`` pass on both builds (make
       test-ni_targ). No case issues a request right behind a clear at a slow
       tile clock, which is a gap.
   * - F3
     - At a peripheral node of the minimum build the fence counts would look
       at the port, behind the port fence. After a clear the port sends up to
       four R answers of 16 beats while nothing moves at the port, so the
       no-progress count runs for about 64 cycles and a legal stall limit of
       50 fences a healthy target again.
     - medium
     - The counts look at the 64-bit side of the width converter in both
       builds, which is the manager side of the port fence. The node leaves
       that bundle unchanged for them.
     - the peripheral traffic case of the fence count change
     - Not run here. The counts are not part of this change.
   * - F4
     - The plan says that one 32-byte beat moves over four consecutive
       64-bit cycles at a peripheral node. In the default build the crossing
       drains at the tile rate, so a beat takes about six network cycles, two
       of them held.
     - low
     - The plan gives both rates. The count still falls, so no fence
       follows.
     - none (a statement of the plan)
     - Plan fixed.
   * - F5
     - For two to three tile cycles after the fence the port still passes
       through, so up to three W beats write with their strobes and a read
       presented in that window executes. The specification gave no bound.
     - low
     - Target fence states the delay to the port, and that transfers
       presented before it complete as presented. The Errors row names the
       exception.
     - ``fence_port_discard`` (test-top), which allows three tile cycles
     - Specification states it. ``fence_port_discard`` passes with
       three tile cycles in the default build and none in the minimum build
       (make test-top, 2x2).
   * - F6
     - An answer of the port can overtake the subordinate's R for an earlier
       read with the same ID. The interface drops both, but the 64-bit port
       of the width converter sees AXI order broken.
     - low
     - The port sends an answer only when every request it issued has had
       its response and none is held presented. Dropped requests are younger
       than every issued one.
     - ``assert_r_count`` and ``assert_answers_apart`` of the checker,
       ``fence_port_discard`` (test-top)
     - Fixed. The count assertions held in every top-level case of both
       builds (make test-top, 2x2). No case sends same-ID requests across a
       fence at a peripheral node, which is a gap.
   * - F7
     - A four-beat exclusive write whose first beat is presented at the fence
       writes that beat, and the rest go out with zero strobes. The monitor
       can still pass it.
     - low
     - None. The interface zeroes the strobes of the beats it loads after
       the fence by the same rule, and keeping a locked burst whole would
       need its AWLOCK carried in W order through the crossing and the width
       converter. Target fence states the outcome.
     - none
     - Specification states it.

Eleventh review
---------------

The change to the budgets of the unit ports and the layout constraints
(synthesis document, Constraints and Budgets of the unit ports) was reviewed
before its layouts ran. The review had the requirements, the Layout section of
the synthesis document as it stood before the change, and the changed budget
script and constraint files. It worked through a path between two units, a
path through a unit, a path from a port with a fixed fraction, and netlists
whose worst slack is below the launch allowance or negative. It found that
setup is not relaxed on any of them: a chain of units pays the setup
uncertainty once, whatever the split.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 18 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - L1
     - The 70 ps minimum input delay went to every unit input, also to inputs
       driven by logic of a unit top that no layout checks (``now`` of
       ``tgt_inject``, ``issue_hold`` of ``tgt_issue``), so no layout paid
       the hold uncertainty on those paths.
     - high
     - The budget script marks the inputs whose driver lies in another layout
       unit (``unit_held``), and only those take 70 ps. Every other input
       keeps 20 ps.
     - ``make pnr-budgets``, the constraint line of each layout log
     - Fixed. The fragments list the held inputs, and ``tgt_issue`` keeps
       20 ps on ``tile_live``, ``answer_mode`` and ``issue_hold``.
   * - L2
     - A receiving unit keeps at least its netlist delay only while the worst
       slack of the netlist is at least the launch allowance, not while it is
       positive.
     - medium
     - The script and the document state the condition, and the script
       warns for a netlist below it.
     - ``make pnr-budgets``
     - Fixed. The router netlist prints the warning.
   * - L3
     - The count of ports short of their delay changed meaning with the
       allowance and counts rows of instances, not ports.
     - low
     - Reworded as rows of instances.
     - ``make pnr-budgets``
     - Fixed.
   * - L4
     - The comments of the budget script and the constraints gave the launch
       allowance and the 50 ps allowance two accounts of the setup
       uncertainty.
     - low
     - One account: the two 50 ps allowances give back the uncertainty that
       both layouts of a path take, and the launch allowance pays for the
       load, buffer and clock tree of a launching flop.
     - none (comments)
     - Fixed.
   * - L5
     - The port fence rows claimed the node's tile budget on the network
       clock, and the minimum build's direct path from the fence to the
       target units is covered by neither side.
     - medium
     - The fence is laid out on the tile clock of the default build with the
       node's tile budget, and the document states that the minimum build is
       not laid out.
     - ``make pnr-port_fence``
     - Fixed for the default build. The minimum build is listed as not run.
   * - L6
     - The synthesis document still gave the earlier formula, factors and
       minimum delays, and the measurement changed the RTL and the formula at
       once, so their effects cannot be told apart.
     - low
     - The document gives the new formula and factors and says that the
       effects were not measured apart.
     - none (document)
     - Fixed.
