Mineola-GTD design review
=========================

The architecture was reviewed before any RTL was written. Each reviewer worked
concrete cases through the plan (operations meeting on one node or list, full
queues, errors and resets in mid-operation) and recomputed its budgets. Every
fault below was shown with a failing case, and the plan was changed as the
table says. The last column names the test or run that checks the case, and
the Known issues of the Mineola-GTD overview give what is still open.

Rows 20 to 26 come from later work. The request-protocol model found the case
of row 20. The changes to the emitter's reply handling were then reviewed in
the same way from the design and the specification (rows 21 to 25), and row
26 was found by reading the arbiter's fault hold. The scrubber's bounded walk
changed the audit unit's design, so its design and specification were given
to one more reviewer, who saw only those two documents. Rows 27 to 40 are that
review's findings. Rows 27 to 30 were shown with failing cases, and rows 31 to
40 are points where the text allowed two different builds.

Rows 41 to 43 cover the move of the emitter's gone compare from S5 to S4, which
was reviewed from the design, the specification and the change. The review
found no case with wrong behaviour at the ports. Row 41 was then shown by the
list proof, whose front end is free, and rows 42 and 43 are gaps in checking
and wording.

Rows 44 to 46 cover two later changes, the close queue sorted by close tick
and the conversion of expiry times from cur's edge. Both were reviewed from
the design, the specification and the RTL changes, with their cases worked
through the RTL, and the top-level tests were searched for cases that depend
on the old behaviour. Neither change showed wrong behaviour at the ports.
Row 44 covers two top-level tests that expected the old queue, row 45 is the
front end's cell budget for its layout, and row 46 is a known issue that the
conversion has removed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Test or run
   * - 1
     - INSERT n at the tail t of a list, then CANCEL t one cycle later. With
       node words corrected only at S2, the cancel treats t as a middle node,
       writes through its stale next, and n is lost.
     - high
     - Node words are corrected again at S4 and S5 from every older write,
       and neighbours are chosen at S5.
     - dv/unit/list (every pair of operations at issue distances 1 to 7, and
       the model-check cases), ``make model`` (list pipeline)
   * - 2
     - A list drains H, N, M. POP H issues, CANCEL N next, then POP N with the
       head that POP H read. A request goes out for the cancelled N and the
       count ends one short.
     - high
     - Every POP and MOVE carries its expected head and checks it at S5
       against the forwarded head. On a mismatch it writes nothing and its
       sequencer continues from the real head.
     - dv/unit/list (pairs and random interleavings), top-level
       ``race_cancel``, ``kill_waiting_request`` and ``amend_cascade``.
       At the top level the neighbour rounds of ``kill_waiting_request`` aim
       a CANCEL, FILL or AMEND at the order behind a head around its POP, and
       no test aims one at the next head of a cascade.
   * - 3
     - Tick Q*256-1 pushes level 0 slot 255 and the drain runs slowly. The
       cascade of page Q starts and moves an order for Q*256+255 into the list
       being drained, where it is requested 255 ms early.
     - high
     - The cascade into level 0 waits until no level 0 list is on the due
       queue or checked out by the emitter.
     - top-level ``page_end_drain``, dv/unit/tick
   * - 4
     - Two replicas with different reply latencies. A cancel catches an order
       before it is popped in one and after it is sent in the other, so the
       request streams differ.
     - medium
     - None, because the race is inherent. The interface specification states
       the determinism contract and the exact race window.
     - top-level ``dual`` and ``close_timing``
   * - 5
     - After a forward step only a far level 0 slot is marked. An INSERT for a
       tick in between is in flight when a TICK skips over it using the
       bitmap, and the order waits a whole page.
     - high
     - Every emptiness decision is checked at issue against the in-flight link
       scoreboard, and a find-next-set result is used within eight cycles.
     - top-level ``skip_insert``, dv/unit/list (range check)
   * - 6
     - Grants withheld for 3 ms with ticks and a CLOSE due, then a fault and a
       rebuild. All snapshot records go onto one overdue list and leave in
       snapshot order rather than (tick, sequence) order.
     - high
     - The rebuild keeps the due queue and the session state and links each
       due record into the list it was due on. Only lost orders use the
       overdue list.
     - top-level ``rebuild_due``, ``rebuild_slot`` and ``rebuild``
   * - 7
     - CLOSE 3 twice pushes its pool list twice, it returns to the pool twice,
       and at the next ROLL a bucket and a date share it.
     - high
     - A CLOSE of a closed bucket is rejected and pushes nothing.
     - top-level ``close_roll``, dv/unit/session
   * - 8
     - A double-bit error in the current cascade head. The cascade can neither
       continue nor restart, so after the rebuild the deferred tick waits
       forever.
     - high
     - An operation that meets an uncorrectable word writes nothing, FAULT
       abandons cascades and checkouts, and cascades are scheduled from the
       frontiers, not from an edge.
     - top-level ``rebuild_cascade`` and ``ecc_double``
   * - 9
     - A stream of nothing but amends at the full rate needs every list slot,
       so no TICK, POP or MOVE issues while it lasts.
     - high
     - None is possible with 1R1W pointer arrays on one clock. The slot budget
       is stated: events take (1+a)/2 of the slots and background work waits
       under a sustained all-amend stream.
     - top-level ``perf_event_rate`` (0, 25, 50 and 100 % amends, with the
       scrubber off), ``perf_event_rate_scrub`` (the same mixes with the
       scrubber on at SCRUB_INTERVAL 0), ``scrub_traffic`` and
       ``scrub_guarded`` (full-rate events with the scrubber on, up to 80 %
       amends)
   * - 10
     - With the front end at its threshold, a serializing CHECKOUT stalls the
       pipeline and the first POP of a tick waits about 63 cycles.
     - high
     - CHECKOUT and CHECKIN are ordinary pipelined operations, and the
       first-expiry operations outrank the front end unless its queue is
       nearly full.
     - top-level ``perf_first_request`` and ``perf_first_request_pages``,
       idle and under full-rate traffic without amends. No test measures
       the latency under 25 or 100 % amends.
   * - 11
     - Window entries held while requests wait for a grant stretch the tag
       period, and a 65,536-order drain at one grant in two takes 147,456
       cycles.
     - high
     - Popped orders wait in a four-entry prefetch queue outside the window,
       and tags are bound when a request is sent.
     - top-level ``perf_drain``, dv/unit/emitter
   * - 12
     - The execute stage held a SECDED decode, forwarding and the count update,
       and the chained POP address ran through a decoder.
     - high
     - Seven stages with separate correction and execute stages, and a
       chained head taken from the raw pointer with a check at S5.
     - ``make synth`` at 600 MHz
   * - 13
     - Catch-up walked page by page with a checkout and checkin even for empty
       slots, about 4.7 million cycles over the whole horizon.
     - medium
     - now_tick is stepped by constant multiples of 10^6 ns, and an empty slot
       costs one ADVANCE and no checkout. Catch-up still takes a TICK and an
       ADVANCE for every empty page, so it grows with the elapsed pages,
       which is listed as a known issue.
     - top-level ``horizon_empty``, ``horizon_sparse``, ``step_l1`` and
       ``step_l2``

Second review
-------------

A second review of the plan and the requirements worked six more cases
through the design. Each is listed with the change that answers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Test or run
   * - 14
     - The book amends an order whose request is out and stale-rejects the
       request. The reply needs no list slot and overtakes the AMEND, which
       waits in the skid queue. The reply frees the node, the AMEND is found
       stale, and the order rests in the book without an expiry.
     - high
     - A stale-reject waits, with its tag outstanding and the order live,
       until every event taken up to the reply's cycle has taken effect. The
       book's contract puts its own events ahead of the reply. The opposite
       race (an accept, then an INSERT that reuses the handle) was already
       closed by the contract that the accept comes no later than the
       INSERT's last beat.
     - top-level ``stale_overtake`` and ``reuse_after_accept``,
       dv/unit/emitter
   * - 15
     - A CLOSE or ROLL that arrives in FAULT is rejected, so after the rebuild
       the bucket is still open and its orders outlive their session. DAY
       records of yesterday's session name only the bucket, so they join the
       reopened bucket and expire a day late.
     - high
     - CLOSE and ROLL take effect in FAULT and during a rebuild, because they
       change only registers that the rebuild keeps. DAY records carry their
       trading date and GTD records for past dates their bucket, and each
       bucket keeps the date of its last reopening and its previous list.
     - top-level ``close_in_fault``, ``roll_in_fault`` and
       ``roll_before_fault``, dv/unit/session
   * - 16
     - Orders popped into the prefetch queue let their list drain and return
       to the pool. A fault then drops the prefetch queue, and their snapshot
       records join a list that is no longer due, or go onto the overdue list
       in snapshot order.
     - high
     - A list stays on the due queue, and a pool list out of the pool, until
       the request of its last order is committed. A fault rewinds the due
       queue to the oldest such list.
     - top-level ``rebuild_prefetch_day`` and ``rebuild_prefetch_time``,
       dv/unit/emitter
   * - 17
     - Two replicas whose clocks differ by a few nanoseconds order a CLOSE and
       a tick differently, and a block that is catching up queues a CLOSE
       ahead of the ticks it has not processed yet.
     - high
     - A CLOSE carries its close time. Its list is due right after the slot
       of its close tick, and cur waits at that tick until the list is due. A
       CLOSE that takes effect with cur at or past its tick is late and due
       at once.
     - top-level ``close_replicas``, dv/unit/tick (close queue)
   * - 18
     - CANCEL of an order whose request is offered with TVALID high and
       TREADY low would withdraw the request, against the AXI4-Stream rules.
     - medium
     - Already handled: a request is committed when its TVALID rises, and a
       later event only marks its window entry. The emitter checker asserts
       that TVALID and TDATA hold until the handshake.
     - top-level ``withdrawn_request``, dv/unit/emitter
   * - 19
     - A scrubber walk that restarts on every unlink never finishes a long
       list under steady cancels, so its count is never checked.
     - medium
     - A walk is never restarted. Every node carries a mark and every list a
       polarity, and an unlink or pop of a visited node shortens the walked
       length.
     - top-level ``scrub_long_list`` and ``scrub_traffic``, dv/unit/list
   * - 20
     - The book accepts a request whose order an AMEND had refiled, and an
       INSERT reuses the handle at once. It takes effect while the emitter's
       UNLINK of the refiled node is still held back by a drain, finds the
       node linked and is refused with HANDLE_LIVE. The request-protocol
       model found this case.
     - high
     - The window answers a lookup by the handle at the head of the skid
       queue with the accepted, refiled entry whose UNLINK is not yet
       granted. An INSERT that hits is issued as an UNLINK and LINK pair, the
       UNLINK half with the old generation.
     - top-level ``reuse_ahead_of_unlink``, ``reuse_during_drain`` and
       ``reuse_race_random``, ``make model`` (request protocol)
   * - 21
     - All 32 tags are out and the oldest holds the request of a refiled order.
       The book accepts it, the drain POPs the refiled copy and the emitter's
       UNLINK is granted, and the freed tag is bound to the next request two
       cycles later. The POP's result then finds another order in that window
       entry, the copy is not marked gone, and it is sent after an INSERT has
       reused the handle, a stale generation.
     - high
     - A granted UNLINK carries its own handle and generation down to S5, so
       the gone check does not read them back from the window entry. The
       LINK of a new order on the handle drops every gone copy of it that is
       not yet committed.
     - top-level ``accept_refiled_wrap`` and ``accept_refiled_second``
   * - 22
     - The book executes a second AMEND of an order whose refiled request it
       then accepts. The AMEND takes effect a few cycles after the accept,
       before the emitter's UNLINK, finds the refiled node linked and could
       file it again.
     - medium
     - No change. The accept is applied first and the event is stale, as the
       specification says. In the test the AMEND, CANCEL or FILL takes effect
       up to 11 cycles after the accept in 615 rounds, is counted stale, and
       no request for its expiry leaves.
     - top-level ``accept_amend_behind``
   * - 23
     - A request is offered with TVALID high and TREADY low when a fault is
       raised. Dropping it at SNAP_BEGIN breaks the AXI4-Stream rules, and
       keeping it past the snapshot sends its order twice.
     - medium
     - The specification says that a request offered at a fault stays
       offered and counts as sent, and that the book takes it before it sends
       SNAP_BEGIN. No new request is offered from the fault until SNAP_END.
     - top-level ``rebuild_tvalid_held``
   * - 24
     - The specification said that the block never sends a request for an
       order already answered with accept, while its races table allows the
       second request of a refiled order that left its list before the
       accept's removal. A model written from the first sentence flags that
       request.
     - medium
     - The sentence names the exception, and the paragraph on refiled orders
       says when the second request is sent.
     - top-level ``accept_refiled_second``
   * - 25
     - A whole bucket of 65,536 DAY orders is deferred by a rebuild. Sending
       every deferred request takes about 131,000 cycles after SNAP_END, so
       REBUILD_REQ to the last request is about 327,700 cycles, against the
       specification's 300,000 counted to the last deferred request.
     - medium
     - The target is stated as the requirement words it, from REBUILD_REQ to
       leaving FAULT at SNAP_END. The deferred requests follow in order at
       the drain rate.
     - top-level ``perf_rebuild_close`` (``METRIC rebuild_close_snap_end``
       against 300,000 and ``rebuild_close_drain_65536`` against 140,000)
   * - 26
     - A fault result reaches S5 in the cycle the UNLINK half of an AMEND or
       reusing INSERT pair is granted. The hold rises behind it, the arbiter
       grants the front end only CLOSE and ROLL, and the LINK half waits in
       the op register for good with SNAP_BEGIN behind it, so the rebuild
       never reaches SNAP_END.
     - high
     - The pair lock is served ahead of the hold, so the LINK half is granted
       in the first hold cycle and the op register is freed. The clear pass
       empties the lists anyway.
     - top-level ``pair_fault_hold``, dv/unit/list (``arb_pair_hold``),
       ``make formal`` (list integrity with the reusing pair)
   * - 27
     - A LINK, UNLINK or CHECKOUT of list L reaches S5 one to five cycles
       before L's start step. Nothing said that the start step resets the
       walk. Read one way, a node linked just before the start keeps the old
       mark, is never visited, and raises a false mismatch one round later.
       Read the other way, a cascade CHECKOUT just ahead of the start step is
       missed and the walk follows nodes that MOVEs are taking away.
     - high
     - The walk of L begins with the start step's result, which sets the walk
       count to 0, no first new node, no last visited node and next to the
       head, dropping earlier notices. A CHECKOUT hands the list over from
       the moment the walk moves to it, so a start step in flight comes back
       STALE.
     - dv/unit/list (``scrub_link_order``, LINK against the start step at
       distances 1 to 5 in both orders), top-level ``scrub_round_cascade``
   * - 28
     - CTRL.SCRUB_EN is cleared in the middle of a walk and set again.
       Restarting the list flips its polarity back, so visited nodes look
       unvisited. Resuming while ignoring notices finds a node cancelled
       meanwhile FREE. Both raise a false mismatch.
     - high
     - Clearing SCRUB_EN only stops new steps. The walk keeps taking results,
       notices and handovers and resumes where it stopped, and a partly
       walked list is never restarted.
     - top-level ``scrub_stop`` (pause and resume on an idle block) and
       ``scrub_cancel_paused`` (cancels around the walk's position and at the
       tail while it is paused)
   * - 29
     - An UNLINK that finds its node with another generation removes nothing
       (a stale CANCEL, the UNLINK half of a reusing INSERT), yet the text
       sent a notice for every UNLINK of a LINKED node. The same held for a
       LINK refused with HANDLE_LIVE and a MOVE whose expected head did not
       match. The walk then skips or miscounts a node and raises a false
       FAULT from ordinary book races.
     - high
     - Notices come only from an UNLINK that removes its node and from a LINK
       or MOVE that links its node.
     - top-level ``scrub_traffic`` (seeds 74 and 7001 to 7024, stale events
       and amends under traffic), ``scrub_round_inserts``
   * - 30
     - The specification said a round is bounded under any traffic. A
       sustained all-amend stream, or any stream that keeps the skid queue
       above its threshold, holds the scrubber for its whole length.
     - medium
     - A round ends within the stated steps and cycles plus H, the cycles
       taken by work that outranks a waiting step, and H is bounded only
       while the amend share stays below 1 and the skid queue falls back to
       its threshold.
     - top-level ``scrub_round_inserts`` and ``scrub_guarded`` (rounds
       measured against the bound)
   * - 31
     - The live check of a step in flight could compare the whole walk state.
       Every append would then make the step STALE, and a bucket list fed at
       one insert every two cycles would never finish its walk.
     - high
     - The live check compares list, step kind, node and back pointer only,
       which an append never changes.
     - top-level ``scrub_round_inserts``
   * - 32
     - The background turn that a guarded step wins was never defined. With
       an idle front end, a drain and a cascade could take every slot ahead
       of it while H stays zero.
     - high
     - The background order is guarded step, emitter, tick engine, and a
       guarded step counts as background work in the alternation.
     - top-level ``scrub_round_cascade``, ``scrub_round_drain`` and
       ``scrub_guarded`` (c_scrub_guarded). The guard's timing is asserted by
       mg_audit_checker.
   * - 33
     - It was unclear whether a guarded step goes ahead of the first-expiry
       path, which would move the first-request latency.
     - medium
     - A guarded step is behind the pair lock, the first-expiry path, the
       front end above its threshold and the front end's own turn.
     - dv/unit/list, which checks every grant against an arbiter model that
       puts a guarded step behind the first-expiry path. The top-level
       ``perf_first_request`` and ``perf_first_request_pages`` run with the
       scrubber off.
   * - 34
     - H was defined by effects (a tick, a first request) rather than by what
       wins arbitration, so an empty CLOSE list's CHECKOUT and POP were not
       counted.
     - medium
     - H is the cycles granted to the arbitration classes above a guarded
       step while it waits.
     - top-level ``scrub_round_inserts``
   * - 35
     - The design counted step spacing from the result, the specification
       from the issue, and a 16-bit counter cannot hold SCRUB_INTERVAL + 1.
     - medium
     - Steps are spaced issue to issue, at least SCRUB_INTERVAL + 1 and never
       fewer than 7 cycles, from a 16-bit counter loaded at issue that
       requests at zero.
     - top-level ``scrub_round_inserts`` at SCRUB_INTERVAL 0, 3 and 64, and
       ``scrub_step_spacing`` (the spacing of every pair of steps at nine
       intervals from 0 to 150 and at about 4,100)
   * - 36
     - A step could carry its back pointer from issue or take it from the
       live walk at S5, which changes the STALE rate.
     - low
     - The step carries the back pointer it issued with, and the live check
       keeps it equal to the walk's.
     - dv/unit/list (``scrub_walk_end``)
   * - 37
     - A start step issued during the initialization pass reads an entry not
       yet written and raises a double-bit FAULT.
     - high
     - The scrubber starts after INIT_DONE.
     - top-level ``scrub_enable_in_init``
   * - 38
     - The mismatch FAULT rose a cycle after the step's result, which left
       open which younger operations take effect and which cause wins.
     - medium
     - Every check is made at the step's S5, so a mismatch is a fault result
       at S5 like a double-bit error, and the step writes nothing.
     - top-level ``scrub_back_pointer``, ``scrub_count``, dv/unit/list
       (``scrub_planted``)
   * - 39
     - Whether a STALE step reports the errors it read was not stated.
     - low
     - A STALE or skipped step uses none of the words it read and reports
       nothing. The reissued step reads them again.
     - top-level ``scrub_double``, ``scrub_correct``
   * - 40
     - Wording of the walk's end and start allowed more than one reading.
     - low
     - The text speaks of old nodes, ends a walk at the last old node still
       in the list, and starts a walk when its first step takes effect.
     - none, a change of wording in the Scrubber section of the interface
       specification
   * - 41
     - The front end links node n again, with a new generation, into the list
       the emitter holds checked out, one stage ahead of the emitter's POP of
       n. The POP takes the new generation by forwarding at S5, while the
       register copy of S4 behind the gone compare still holds the old one.
     - medium
     - None in the RTL. Placement never files a LINK or MOVE into a list the
       emitter holds checked out (Replies in the design), so the block cannot
       issue this sequence. The rule is asserted in every top-level test and
       assumed by the list proof of the POP order.
     - ``a_no_link_into_drained`` and ``a_no_move_into_drained`` in the
       placement checker and ``pop_order_from_s4`` in the emitter checker, in
       every top-level test, ``list:pop_order``
   * - 42
     - No proof tied the new gone hit to the compare it stands for, and in a
       scratch fault that tied it low only one of 18 race and reuse tests
       failed.
     - medium
     - The window proof rebuilds the S5 compare from the window's own state
       and a delayed copy of the S4 order and asserts that the gone hit
       equals it, and the window order checker does the same in simulation.
     - ``window`` (``a_gone_hit``), ``win_gone_hit`` in every top-level test
   * - 43
     - The design gave a wrong reason for the S4 rule (that the node at the
       head of a checked-out list is LINKED, so a LINK is refused).
     - low
     - The Replies section gives the placement rules that keep LINKs out
       of a list the emitter holds checked out.
     - none, a change of wording in the design
   * - 44
     - ``ninth_close`` and ``close_past_horizon`` were written for the old
       queue. In ``ninth_close``, with time standing still, eight CLOSEs wait
       for close ticks 100 to 240 ahead of cur, a ROLL reopens the buckets
       and eight more CLOSEs follow. The test then waits up to 20,000 cycles
       for the 24 DAY orders of the first eight, which the old queue made due
       at once. The sorted queue makes no close due early and cur stays below
       every close tick, so no request comes and the test fails. In
       ``close_past_horizon`` a CLOSE for cur + H - 1 waits, and with time
       standing still eight CLOSEs for cur + 50 to cur + 120 follow. The test
       waits 20,000 cycles for the far CLOSE's orders and fails the same way,
       and its last check puts them ahead of the eight lists, where the
       sorted queue serves them last.
     - medium
     - Both tests expect every list right after the slot of its own
       close tick. ``ninth_close`` checks that nothing leaves while sixteen
       closes wait with time standing still, and ``close_past_horizon`` waits
       through the catch-up to the far CLOSE's tick, with its watchdog raised
       to 3,000,000 cycles. The top-level testbench document places lists by
       close tick and describes both tests that way.
     - top-level ``ninth_close`` and ``close_past_horizon``,
       ``close_no_forced``, ``close_tick_order``
   * - 45
     - Before the change the flow's synthesis put the front end 119 cells
       below the 40,000 that one layout is allowed, at SESS_BITS=2 and
       DATE_BITS=4. The serial product of cur's edge adds 230 flops (source,
       product, reference tick and edge, column history, carry, count and
       start flag), more than that margin before any logic, and ASAP7 has no
       flop with an enable, so each held register also takes a mux. The
       flow's synthesis of the merged tree put the front end past the limit.
     - medium
     - The front end is laid out at SESS_BITS=1 and DATE_BITS=2. Synthesis
       and layout (Units) gives that reduction and the cell counts of the
       sizes tried.
     - the flow's synth target for the front end unit, then
       ``make pnr PNR_UNIT=frontend``
   * - 46
     - The Known issues of the Mineola-GTD overview said that a TIME expiry
       more than 2^48 ns from now_tick is rejected as PAST_HORIZON or
       ELAPSED. After a backward step of 2^49 ns, now_tick lies that far below
       cur, and an INSERT for cur + 5 is 2^49 ns ahead of now_tick's edge.
       The converted block files it and requests it at its tick, so a reader
       who trusts the list expects a rejection that never comes.
     - low
     - The entry is removed. The far marks count from a recent copy of cur
       (Front end in the design).
     - top-level ``far_time_backward`` and ``far_time_forward``
