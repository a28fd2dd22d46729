Mineola-GTD verification plan
=============================

We verify the block against its interface specification in layers. The
top-level tests drive mg_sweeper at its ports and compare every handshake with
a transaction-level reference model written from the specification. Each
complex unit also has its own bench against a C++ model of that unit. Bound
checkers watch the internal contracts in every simulation, formal proofs
cover the properties that random stimulus reaches poorly, and coverage and
mutants measure how much of this actually bites.

Where each property is checked
------------------------------

==================  ==========================================  =====================================
Layer               Checks                                      Where, how run
==================  ==========================================  =====================================
Reference model     requests, replies, counters, error log,     ``dv/model``, ``dv/tb``,
                    registers and interrupt at the ports,       ``dv/tests/list.txt``, ``make test``
                    with both outcomes of every stated race
Unit benches        one unit against its own C++ model, at      ``dv/unit/*``, ``make test``
                    full size and at the formal size
Bound checkers      internal contracts: handshakes, queue       ``dv/checkers``, in every top-level
                    limits, pipeline ordering, ownership of     and unit build
                    lists and nodes, audit sequencing
Formal              the same contracts at the formal size       ``dv/formal``, ``make formal``
                    (NODE_AW=4, four-slot levels), POP order
Coverage            RTL line and branch coverage and the        ``dv/coverage``, ``make coverage``
                    cover points below
Mutants             planted one-line bugs that a named test     ``dv/mutants``, ``make mutants``
                    must catch
==================  ==========================================  =====================================

The reference model decides what the block must send and what each register
must read. Where the specification names a race window (event latency of 4
to 64 cycles, the 72-cycle request window, an insert near cur, a CLOSE against
its tick, the check window of an error log entry against a pop), the model
keeps both outcomes open until a later observation settles it, and counters
that depend on such a race are checked against a range. The top-level
testbench notes describe how the testbench feeds it.

Unit benches
------------

=============  ================================  =================================================
Bench          Unit                              Checked against
=============  ================================  =================================================
convert        mg_tick_convert, mg_fe_place      ceil(expiry / 10^6) in C++, every width corner,
                                                 and the CLOSE placement rules
regs           mg_regs, mg_errlog                register map, side effects and the 16-entry log
session        mg_session, mg_fe_place           a model of the bucket and date bindings and pool
storage        node store, slot table, RAM,      a model of each array, with bit flips, and the
               find-next-set                     ASAP7 wrapper with the macro models
list           mg_list_engine with storage       a list model, every pair of operations at issue
               and mg_audit                      distances 1 to 7, random interleavings, the
                                                 arbiter order and the scrubber's walk
tick           mg_time_track, mg_tick_engine     time steps of every size, catch-up, cascades,
                                                 close order, a CLOSE taken in each cycle
                                                 around a PUSH grant of the due head, against a
                                                 behavioural list engine
emitter        mg_emitter                        drain order, first-request latency, kills, tags,
                                                 faults, against a behavioural list engine
=============  ================================  =================================================

Bound checkers
--------------

Every checker is bound into its unit through ``dv/checkers/checkers.f``, so
the top-level build carries all of them, and the unit benches add their own.
A failed assertion fails the test in which it fires.

=========================  ==================  ===============================================
Checker                    Bound into          Main properties
=========================  ==================  ===============================================
mg_frontend_checker        mg_frontend         event stream, skid queue occupancy, list engine
                                               handshake, snapshot markers and error log
mg_list_checker            mg_list_engine      grants, pair lock, placement bubble, results,
                                               writes, range check against the link history,
                                               S2 decode flags and raw next pointer
mg_placement_checker       mg_sweeper          no LINK or MOVE into the list the emitter holds
                                               checked out
mg_storage_checker         RAM, node store,    read-during-write, read words held between
                           slot table, FNS     reads, checkouts, find-next-set
mg_tick_checker            mg_tick_engine      wheel position, frontiers, operation handshake,
                                               close queue sorted from cur and never full, a
                                               PUSH only of its due head
mg_emitter_checker         mg_emitter          request stream, outstanding tags, due and
                                               prefetch queues, list operations
mg_emitter_gen_checker     mg_emitter          no request for a killed or retired order, a
                                               committed request held until its handshake
mg_window_order_checker    mg_emitter          request window against a tag tracker, tag
                                               order, replies, in-flight count tied to the
                                               emitter's
mg_queue_order_checker     skid, due and       order, count and pointers against a model
                           prefetch queues,    queue, first set bit of the find-next-set
                           FNS
mg_session_checker         mg_session          issued commands, lists handed to the drain,
                                               one place for every pool list
mg_audit_checker           mg_audit            every CLEAR of the init and rebuild passes, in
                                               order, the INIT_DONE edge, fault entry and
                                               rebuild sequence, scrubber steps and guard
mg_regs_checker            mg_regs             APB protocol and register side effects
mg_list_integrity_checker  mg_sweeper          links in both directions, insertion order, every
                                               member on the list its info word names, list
                                               ends and counts
mg_expiry_checker          mg_sweeper          (tick, sequence) order of TIME requests,
                                               insertion order in a session list, no stale
                                               generation, first request within 40 cycles of
                                               an idle tick edge
mg_cover_checker           mg_sweeper          the cover points of this plan, no assertions
=========================  ==================  ===============================================

Formal
------

The proofs run at the formal size, where every list, slot and pool entry can
be reached in a few cycles. Each proof property is a single clocked
expression with explicit past-valid guards, because the formal front end takes
no implications or sequences, and the full concurrent form of the same
property stays in the checker for simulation.

Scrubber round
--------------

The Scrubber section of the Mineola-GTD interface specification bounds a
round in steps and in cycles, with a term F for handles met again and a term
H for cycles in which a guarded step loses its slot. The top-level tests
measure a round between the reads at which CNT_SCRUB_LISTS passes a multiple
of 512, reading it every 32 cycles, and round 1 after reset from the CTRL
write that sets SCRUB_EN. Each round is held against the bound while it runs,
so a round that never ends fails at the bound or at the watchdog of its test.

F and H cannot be seen at the ports, so we take both at their largest. F
counts every AMEND and every INSERT of a handle used before whose last beat
falls in the round or in the 64 cycles ahead of it. When every order rests in
one list no handle can be met twice, and F is 0. H counts a list slot for
every such event (two for an AMEND or a reusing INSERT), every tick that cur
can have processed, every request sent and 255 for the due lists that LEVELS
can still hold. For example, a round at SCRUB_INTERVAL 64 with F = 0 and
50,000 DAY inserts and cancels, no request and time standing still, is held
to 131,584 steps of 129 cycles plus 50,255, which is 17,024,591 cycles.

This bound is loose, so the tests also watch how the count moves. The walk of
the list that holds by far the most old nodes keeps CNT_SCRUB_LISTS at that
list's own id, modulo 512, longer than any other list in every round, which
shows that every list ahead of it, a handed-over one included, was counted
exactly once per round. A checkout meant for the middle of a walk must find
the walk still on the list while more of its old orders rest there than
steps can have visited since the walk started.

=======================  ======================================================
Test                     Scenario
=======================  ======================================================
scrub_round_inserts      400 orders in one list (DAY bucket 5, one level 0 tick
                         or one level 1 tick, by seed), kept there by INSERTs of
                         fresh handles and CANCELs or FILLs at one event every
                         two cycles. Two rounds each at SCRUB_INTERVAL 0, 3 and
                         64, then every order expires in insertion order
scrub_round_cascade      cur two ticks before a page, and 1,500 TIME orders for
                         the last tick of that page, the one tick still filed at
                         level 1, under the same feed. 2,000 DAY orders rest in a
                         bucket that no event touches. During the walk of the
                         level 1 list or just before it, time crosses the next
                         tick edges at the real rate until the orders move down,
                         and the round of the cascade and the next are held to
                         the bound
scrub_round_drain        CLOSE of a bucket of 1,500 DAY orders during its walk or
                         just before it. CLOSE and ROLL pairs bring the list
                         back from the pool for a new ring date, where it gets
                         1,000 GTD orders, and the next round must pass it
scrub_traffic            the random mix of four phases at SCRUB_INTERVAL 0, 3, 0
                         and 20, each of which must also see a whole round
                         within the bound
scrub_guarded            full-rate events with 60 to 80 % amends and a bucket
                         closed and drained at a time, so that steps wait 64
                         cycles and go ahead as guarded steps (c_scrub_guarded)
scrub_enable_in_init     SCRUB_EN set during the init pass, round 1 held to the
                         bound from INIT_DONE
scrub_cancel_paused      nodes around the walk's position and the tail
                         cancelled while SCRUB_EN is clear, with or without a
                         drain of the paused list, then the round resumed
scrub_step_spacing       an idle, empty block, where each list is one step, at
                         three intervals from 0 to 150 (by seed) and one above
                         4,096. Steps keep max(SCRUB_INTERVAL + 1, 7) cycles
                         apart, and an idle round of 512 steps ends within
                         512 x (spacing + 64) cycles
scrub_round_restart      a 1,200-order DAY list marks its place in the round.
                         The place must move only by the count that a
                         COUNTER_CLEAR in mid-round removes, and after SNAP_END
                         the list holds the count at the count seen in FAULT
                         plus its place, because the next round starts at
                         list 0
=======================  ======================================================

The seed of scrub_round_cascade and scrub_round_drain picks SCRUB_INTERVAL
(0, 3 or 64) and whether the checkout comes during the walk or ahead of it.
Each round is printed as an INFO line with its bound, and the longest round
at each interval as ``METRIC scrub_round_cycles_intervalN`` with its own bound
as the limit. scrub_step_spacing reads CNT_SCRUB_LISTS back to back rather
than once in 32 cycles, because on an empty block each step finishes a list.

Code coverage
-------------

``make coverage`` builds every unit bench and the top-level testbench with
Verilator line, branch and cover-property coverage and with assertions on,
and runs them. Each model writes its counts just before it is freed, and
``verilator_coverage --write-info`` turns every such dump into an lcov
tracefile. lcov merges the tracefiles and keeps the files under ``rtl/``,
its summary gives the figures, and genhtml writes the annotated sources. The
configuration file ``dv/coverage/coverage.vlt`` turns the line and branch
counters off in the checkers, the bench tops and the ASAP7 macro models, so
only the RTL is measured. The cover properties of the checkers keep their
counters.

The figures are lcov's reading of Verilator's points:

- A line is any source line that a point covers, which is the line of the
  point and every line of its statement. It is hit when any point on it is
  hit, so the line of an ``if`` is hit when either arm runs.
- A branch is a point on a line that holds two or more points. Both arms of
  an ``if`` and of a conditional operator are branches of their line, and an
  ``else`` arm counts again on its own line when that line holds another
  point. A statement block or a case item is a branch when it shares its
  line with another point.
- A module built with several parameter sets in one model has a point for
  each set on every line, and each of them counts as a branch.
- lcov adds up the branches of a line across tracefiles that agree on their
  number and names, so the top-level tests and the unit benches add to the
  same branches wherever they build a module alike. Where the tracefiles
  disagree, as for a module that one bench builds at other sizes, the line
  gets a further group of branches.

For example, a module with ``always @(posedge clk) begin`` on line 10,
``if (a) q <= 1'b1;`` on line 11 and ``else q <= b;`` on line 12 has three
lines and two branches (the ``if`` and ``else`` of line 11). Built at two
parameter sets in one model, it has the same three lines and eight
branches: two blocks on line 10, four arms on line 11 and two ``else`` arms
on line 12. If a unit bench then builds it at one parameter set, that
bench's two arms of line 11 form a second group, and the module has ten
branches.

The target is 90 % of lines and 90 % of branches in total. ``check.py``
reads both from the lcov summary and fails below either. It also fails when
a cover point is missed, when a bench left no dumps, when an RTL file with an
``always`` block has no line data, and on any line of the summary or of a
tracefile it cannot read. A tool that fails, a failing or crashing unit bench
or test, and a test that passed without writing its counts fail the target
as well. The last line of the run is "coverage: PASS" or "coverage: FAIL".
The run leaves these files in ``build/coverage``:

====================  ============================================================
File                  Contents
====================  ============================================================
``summary.txt``       lcov summary of the RTL, from which the figures are read
``list.txt``          lines and branches of each RTL file, also printed by the run
``html/index.html``   genhtml report with the annotated sources
``rtl.info``          merged tracefile of the RTL
``cover.info``        merged tracefile of ``dv/checkers/mg_cover_checker.sv``
``info/``             one tracefile for each dump
``lcov.log``          messages of lcov and genhtml
====================  ============================================================

Every cover property sits on one line of the checker, and Verilator counts
it on that line. ``check.py`` reads the point names from the Cover points
section below, finds the line of each label in the checker and takes its
count from ``cover.info``. It fails when a point there has no cover property,
when a cover property is not a point of the section, and when a property
left no count. The one exception is a property that a generate condition
leaves out of the build, such as c_err_handle_range at full size, which the
run lists as "not built".

We exclude only what no stimulus can reach by design, never a point that is
merely hard to reach. These are the constant functions, which run at
elaboration only, and the default item of the cascade state case. The
exclusions are ``coverage_off`` rules in ``dv/coverage/coverage.vlt``, each
with a line range and a comment giving the reason. A line range does not
follow the RTL, so ``check.py`` fails when a range no longer starts at a
``function`` or ``default`` line and ends at its ``endfunction`` or ``end``,
and the range must then be moved with the code. A rule of the .vlt file is
applied only where Verilator first reads the file, which misses the later
includes of ``rtl/include/mg_func.vh``. Its constant functions are therefore
switched off by ``verilator coverage_off`` pragmas in the file itself.

Cover points cannot be excluded either way, because ``coverage_off`` leaves
the counter of a cover property in place. ``check.py`` therefore holds the
three unreachable cover points with their reasons, lists them as excluded
and fails if one is hit.

The coverage build goes through ``dv/coverage/bin/verilator``, which adds the
coverage options and a small module that writes the counts of every model
just before the model is freed, because the benches create and delete their
models without writing coverage themselves. It also splits the generated
functions, because the function that registers the coverage points holds a
call for each of several thousand points, and the C++ compiler took minutes
over it in one piece. The dump files are named after the program, test and
seed.

Every dump gets its own tracefile before the merge, because the name of a
Verilator point holds its hierarchy. Merged by ``verilator_coverage``, the
points of the testbench (``dut.mg_sweeper``), of the dual tests, whose two
instances share one dump (``*.mg_sweeper``), and of each unit bench would
stay apart, and lcov would count each of them as a branch of its line. The
unit benches name the RTL by an absolute path or by one relative to their
build folder, and the merge turns both into the path in the repository.

The coverage run does not take ``dv/tests/list.txt``. It runs its own list,
``dv/coverage/tests.txt``, with each top-level test once and with the first
seed that ``dv/tests/list.txt`` gives it, because the coverage run measures
what the stimulus reaches and the further seeds of ``make test`` are there to
find wrong behaviour. The run checks the two lists against each other and
fails on a test left out, a test named twice, another seed or a line that is
not a name and a seed. The list is kept longest first, by the times of a
coverage run, so that the horizon tests and the full-size scrub test do not
start last.

CI does not run the whole coverage list. ``make coverage-pick`` runs it once,
and ``dv/coverage/pick_tests.sh`` passes every dump of that run to
``verilator_coverage --rank``. The rank takes the dumps greedily, each by the
points it adds to those taken before it, and gives rank 0 to a dump that
adds none. The tests with a ranked dump go into ``dv/coverage/selected.txt``
in the order of ``tests.txt``, and the others go on "# left out" lines, and
``make coverage`` runs that selection. The rank keeps points of different
hierarchies apart, so it may keep a test for a point that the merged figures
already have from another hierarchy, and it does not weigh run time. A test
of ``dv/coverage/tests.txt`` that the selection names neither way fails the
run, so the selection must be made again after the tests change, and it
should be made again after a change to the RTL or the testbench too.

The unit benches run under one ``make`` with half of ``JOBS`` job slots,
the list bench first because it is the longest. Each bench builds its
configurations side by side as slots come free, each build with one compile
job. The testbench builds beside them with the other half, and the tests
then run ``JOBS`` at a time while the last unit benches finish. When ccache
is installed, the builds go through it with a cache in
``build/coverage/ccache``, because every bench compiles the same Verilator
runtime files and a rerun needs only what changed. Without ccache the run
says so and builds everything.

Cover points
------------

The cover points are cover properties in ``dv/checkers/mg_cover_checker.sv``,
bound into mg_sweeper, so they are counted in the top-level tests only. Each
point is one condition in one cycle, and its label is its name in the run.
Events are seen at the handshake of their last beat, requests at their
handshake and replies at theirs. We count in the checker rather than with
covergroups, because Verilator's covergroups report no figures of their own.

Opcodes, classes, framing, requests and replies:

==========================  ==========================================================
Point                       Condition
==========================  ==========================================================
c_insert_time, _day, _gtd   INSERT of each class
c_insert_class3             INSERT with class 3
c_cancel, c_fill            CANCEL, FILL
c_amend_time, _day, _gtd    AMEND to each class
c_close, c_roll             CLOSE, ROLL
c_snap_begin, c_snap_end    SNAP_BEGIN, SNAP_END
c_snap_time, _day, _gtd     SNAP_ORDER of each class
c_opcode_zero, _high        opcode 0, opcode 10 to 15
c_framing_first             a first beat with TLAST set
c_framing_missing           a second beat without TLAST
c_request_time, _day, _gtd  a request of each class
c_request_overdue           a request with the overdue bit
c_reply_accept, _stale      an accept, a stale-reject
c_reply_protocol            a reply that matches no request
c_grant_withheld            TVALID high without TREADY for 256 cycles
c_request_disabled          a request sent while CTRL.ENABLE is 0
==========================  ==========================================================

Every error code is logged at least once: c_err_framing, c_err_opcode,
c_err_not_enabled, c_err_elapsed, c_err_past_horizon, c_err_handle_live,
c_err_handle_range, c_err_class, c_err_session_closed, c_err_date_range,
c_err_close_closed, c_err_roll_date, c_err_roll_open, c_err_roll_pool,
c_err_snap_misplaced and c_err_recovering. HANDLE_RANGE cannot occur at full
size, where the 16-bit handle field names exactly the 65,536 handles, so
c_err_handle_range exists only in builds with NODE_AW below 16.

A CANCEL, FILL or AMEND racing an expiry, one point for each row of the race
table of the specification. The checker keeps the handle and generation of
every outstanding tag, the last four CANCEL, FILL and AMEND events and the
last accept.

==========================  ==========================================================
Point                       Condition
==========================  ==========================================================
c_race_kill_cancel          a CANCEL or FILL reaches an order the emitter has popped
c_race_kill_amend           an AMEND reaches an order the emitter has popped
c_race_dropped              a waiting request is dropped (CNT_DROPPED)
c_race_cancel_committed     CANCEL or FILL of the order whose TVALID is high
c_race_amend_committed      AMEND of the order whose TVALID is high
c_race_cancel_sent          CANCEL or FILL of an order with an outstanding tag
c_race_amend_sent           AMEND of an order with an outstanding tag
c_race_rise_after_event     TVALID rises for an order within 72 cycles of its event
c_race_accept_same_cycle    an accept in the cycle of an event for the same order
c_race_stale_same_cycle     a stale-reject in the cycle of an event for the order
c_race_stale_after_event    a stale-reject within 64 cycles after such an event
c_race_event_after_accept   an event for an order within 1,024 cycles of its accept
c_race_request_again        a request for an order within 1,024 cycles of a reply for it
==========================  ==========================================================

Time, cascades and the wheel. A time step is seen as a change of
floor(time_ns / 10^6) from one cycle to the next, and cur at its page,
superpage and hyperpage starts.

==========================  ==========================================================
Point                       Condition
==========================  ==========================================================
c_step_in_page              forward step of more than one tick within a page
c_step_page                 forward step across a page boundary only
c_step_super                forward step across a superpage boundary only
c_step_hyper                forward step across a hyperpage boundary, under H
c_step_horizon              forward step of H ticks or more
c_step_back_in_page         backward step within a page
c_step_back_page            backward step across a page boundary
c_catching_up               STATUS.CATCHING_UP
c_cur_page, _super, _hyper  cur starts a page, a superpage, a hyperpage
c_cascade_l1, _l2, _l3      the tick engine checks out a slot of level 1, 2, 3
c_advance                   an ADVANCE for an empty slot
c_page_end_pending          cur at the last tick of a page while level 0 lists wait
c_l0_no_room                the due queue has no room for another level 0 list
==========================  ==========================================================

Sessions, queues and pipeline hazards:

==========================  ==========================================================
Point                       Condition
==========================  ==========================================================
c_close_waits               CLOSE whose close tick is ahead of cur
c_close_late                CLOSE whose close tick is at or behind cur
c_close_at_zero             CLOSE with close time 0
c_close_behind_insert       CLOSE right behind a DAY INSERT into the same bucket
c_close_push                the tick engine pushes a close list
c_roll_during_drain         ROLL issued while the emitter has a list checked out
c_pool_return               a drained list goes back to the pool
c_pool_empty                no free pool list
c_buckets_all_closed        every bucket closed
c_insert_near_cur           TIME INSERT for tick cur + 1
c_window_full               32 requests outstanding
c_prefetch_full             four orders in the prefetch queue
c_skid_urgent               the skid queue above its urgent level
c_skid_near_full            the skid queue near full
c_due_many                  more due lists waiting than there are buckets
c_link_then_unlink          LINK and UNLINK of one list in consecutive issue cycles
c_head_mismatch             a POP or MOVE whose expected head was wrong
c_range_skip                an emptiness decision overturned by the scoreboard
==========================  ==========================================================

Faults and the rebuild. The audit states are read from the STATUS flags, so
CLEARING splits into the clear pass (operations issuing) and the settle
behind it.

==========================  ==========================================================
Point                       Condition
==========================  ==========================================================
c_fault_in_run              an uncorrectable word in normal operation
c_fault_in_clear            the same during the clear pass
c_fault_in_settle           the same while clearing settles
c_fault_in_ready            the same while waiting for SNAP_BEGIN
c_fault_in_snapshot         the same during the snapshot
c_fault_from_fe             FAULT entered from an operation of the front end
c_fault_from_te             the same from the tick engine
c_fault_from_em             the same from the emitter
c_fault_from_au             the same from the audit unit
c_fault_scrub_cause         FAULT from a scrubber mismatch
c_fault_due_kept            FAULT while due lists wait
c_snap_abandons             SNAP_BEGIN with a request in the window or committed
c_insert_in_snapshot        a live INSERT during the snapshot
c_close_in_fault            CLOSE issued in FAULT
c_close_in_clearing         CLOSE issued while clearing
c_close_in_ready            CLOSE issued while REBUILD_READY is set
c_close_in_snapshot         CLOSE issued during the snapshot
c_roll_in_fault             ROLL issued in FAULT
c_roll_in_clearing          ROLL issued while clearing
c_roll_in_ready             ROLL issued while REBUILD_READY is set
c_roll_in_snapshot          ROLL issued during the snapshot
c_corrected                 a single-bit error corrected
c_uncorrectable             a double-bit error found
c_scrub_list                the scrubber completes a list
c_scrub_mismatch            the scrubber finds a mismatch
c_scrub_guarded             a guarded scrubber step takes its list slot
c_reset_busy                rst_n asserted with traffic or operations in flight
==========================  ==========================================================

From FAULT until SNAP_BEGIN the list engine grants only the CLEARs of the
audit unit, which write and never read, and CLOSE and ROLL, which use no
stored word. No operation can then meet an uncorrectable word, so
c_fault_in_clear, c_fault_in_settle and c_fault_in_ready cannot be hit and
are excluded. They stay in the checker, so that ``make coverage`` fails if
the design ever lets such an operation through.

The design review adds cases that these points cover: an INSERT at a tail
followed at once by a CANCEL (c_link_then_unlink), a drain overtaken by a
cancel (c_head_mismatch, c_race_kill_cancel), the cascade into a page whose
last tick is still draining (c_page_end_pending), an insert skipped by a
bitmap decision (c_range_skip), due lists kept across a rebuild
(c_fault_due_kept, c_request_overdue), a CLOSE of a closed bucket
(c_err_close_closed), a fault in a cascade (c_fault_from_te), an all-amend
stream (c_skid_near_full) and the window and prefetch limits.

Mutants
-------

A mutant is a one-line change planted in a copy of the RTL under the build
folder, never in ``rtl/`` and never through a switch in the product. The
table ``dv/mutants/mutants.tsv`` gives per row the file, the line where the
text was, the old and new text, the test (with its seed) that must catch it
and the verdict. ``dv/mutants/run.sh`` copies ``rtl/`` for each row, finds
the old text (which must occur exactly once in the file) and plants the new
text. The rest of the tree is linked, not copied.

A mutant is killed when its test fails a check: a model mismatch, a failed
check of the test, a missed metric, a failed assertion of a bound checker or
the cycle watchdog of the test. None of the following is a kill, and the run
reports each apart: a build error, a crash or exit without a verdict, a
stimulus error or stray exception of the testbench, and the wall-clock
time-out (``MUTANT_TIMEOUT``, 900 seconds). A row naming a test that is not
in the registry stops the run before anything is built.

Every row carries a verdict. A "kill" row must be killed by its test. An
"equivalent" row names the script that proves the mutant changes nothing
at the ports, and the proof must close. A "waived" row gives its
reason and is not run. ``make mutants`` prints the number of rows killed,
proved equivalent and waived, and it passes only when every row is killed
or proved equivalent, except for at most two waived rows. A survivor, an
unclosed proof, a build error and a time-out all fail it.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Each reset-value proof is an eqy run with the tree as gold and the planted
copy as gate. eqy matches nets by name, cuts both designs into partitions
at the matched nets and proves each partition on its own, with the sat
strategy first and the sby strategy (k-induction in SymbiYosys) for
whatever sat leaves open.
We keep the names of register outputs and ports only, so a partition is the
next-state logic of one register or the logic of one output. The mutated
register (with its copies further down a pipeline) is left unmatched and
lands in the partitions of its readers.

A reset-value mutant only shows from reset, so both copies sit behind a top
written by ``dv/mutants/reset_top.py`` from the module as it is at the time
of the run. The top drives rst_n low in the first cycle through a register
with an initial value. It does this in logic rather than with an
assumption, because eqy drops assumptions when it cuts the design. Where a
proof needs more, the top holds an input low in reset and the cycle after
it, or shows an output only while the flag that its reader qualifies it
with is asserted (0 otherwise). An output shown that way is grouped with
its flag, and with the registers that take the planted value, into one
partition, so that the flag is computed there and is not a free cut point. The
registers are named by their hierarchical names, so every such name must
exist in both designs, and ``make mutants`` fails the proof when eqy cannot
find one.

The list pipeline proof also keeps le_class_s4 and le_class_s5 in that
partition, although neither takes the planted value. le_next_s5 holds the
planted value only in the first cycle after reset, when le_class_s5 still
holds SCRUB_START from reset, so le_res_last does not look at it. Cut free,
le_class_s5 could be SCRUB_NODE in that cycle, and eqy then finds le_res_last
taken from the planted next pointer.

====================  ======================================  ============================================
Proof                 Condition                               Reason
====================  ======================================  ============================================
mg_regs_reset         au_rebuild_ready low in reset and the   mg_audit resets it and sets it only once
                      cycle after                             the clear pass has settled
mg_tick_engine_reset  te_op_chain shown while te_op_valid     mg_list_issue reads it only on a grant to
                                                              the tick engine, which needs te_op_valid
mg_list_pipe_reset    le_walk_next shown while                mg_audit uses the walk notice only with its
                      le_walk_unlink, le_st_co_entry while    unlink flag, mg_slot_table writes the entry
                      le_st_co_we, le_res_head while          only with its write enable, mg_drain and
                      le_res_valid                            mg_audit take a result only while it is
                                                              valid
====================  ======================================  ============================================

The placement bubble of ``mg_list_arbiter.v`` is proved with one front end
driving the arbiter and its mutated copy. The front end decides its next
entry again in the cycle after its own CLOSE or ROLL is granted and offers
nothing in it, so the bubble is never needed there. This proof stays a
SymbiYosys miter (``mg_list_arbiter_bubble.sby``) in prove mode. Under eqy
the grant partitions take the front-end registers as free cut points, and
the sby strategy then finds the front end offering an operation in the
cycle after its own CLOSE. Moving those registers into the partition
would leave k-induction needing the invariants that tie the opcode of the
front end to its session flag. The miter asserts them, and eqy cannot be
given them, because it drops assertions and assumptions when it cuts the
design.

Drawing the rows
~~~~~~~~~~~~~~~~

The 30 rows were drawn once, on main at commit 0cf9109, 15 from control
lines (conditions, case items, state, valid and handshake flags) and 15
from the rest, with ``dv/mutants/run.sh draw``. The draw uses ``shuf`` with
a fixed random source, so it can be repeated, and its output is kept beside
the table. A drawn line is never replaced because its mutant survives.

Run time
~~~~~~~~

``make mutants`` runs four rows side by side (``MUTANT_JOBS``), the proofs
first because they take longest, each eqy proof with two partitions at a
time (``MUTANT_PROOF_JOBS``). Beside the proofs the unplanted tree is built
once, and the mutant builds wait for it. Where ccache is installed (CI
installs it), every build goes through it, so a mutant build compiles only
the generated files that its planted line changes and takes the testbench,
the model and the Verilator runtime from the cache. Each killed row names
the test that caught it in the fewest cycles among the candidates we ran
against it.

Last results
~~~~~~~~~~~~

The table has 26 kill rows, three equivalent rows and one waived row. The
reset values of mg_regs and le_next_s4 are proved by eqy, the last one in all
418 partitions of mg_list_pipe_reset, and the arbiter's placement bubble by
its miter. The reset row of mg_tick_engine is waived with the reason given in
its row. The mg_drain.v prefetch row is killed by overdue_sparse_grant, which
sends overdue and ordinary requests through a sparse grant. The miter's
front-end invariants let an AMEND or a reusing INSERT be issued as a pair.
The figures and run time of the last ``make mutants`` are in the Mineola-GTD
overview (Measured results).

Status
------

The figures of the last ``make coverage`` are in the Mineola-GTD overview
(Measured results). The runs below show where the time goes.

With an earlier selection of 26 tests, ``make coverage`` at ``JOBS=2`` took
19 minutes on the shared machine at a load between 8 and 17, with ccache serving 46 of its 103 compilations from the
run before. The tests took 8 minutes of it. Turning the 287 dumps into
tracefiles, merging them and checking the result takes 73 seconds at a load
near 8. In the ``make coverage-pick`` run before it, the 150 tests of the
list of that time took 24 minutes two at a time.

The bound checkers read array elements through named scalars, so the
simulation does not copy the node RAMs every cycle for sampled values.

