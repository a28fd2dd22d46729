# Mineola-GTD

Mineola-GTD is a good-till-date expiry sweeper for an exchange matching
engine. It keeps up to 65,536 resting orders of one engine shard on a
four-level hierarchical timing wheel with 1 ms ticks and an 18.6-hour
horizon, plus eight session-close buckets and a ring of 32 future trading
dates, and asks the book to delete each order when it expires. Requests leave
through deletion slots that the book grants, and the block never backpressures
the book's event stream.

```
                 +-------------+   ops    +----------------------------+
 s_evt  ------>  | mg_frontend |--------->|       mg_list_engine       |
 (2 beats/event) +-------------+          |  arbiter, scoreboard,      |
                 +----------------+ ops   |  S0..S6 list pipeline      |
 time_ns ----->  | mg_tick_engine |------>|  with forwarding           |
                 +----------------+       +----+-----------+-----------+
                 +----------+   ops            |           |
                 | mg_audit |----------------->|           |
                 +----------+            +-----v-----+ +---v-----------+
                 +------------+ bindings | node store| | slot table    |
                 | mg_session |          | next/prev | | 512 lists,    |
                 +------------+          | info+ECC  | | bitmaps, FNS  |
                 +------------+  ops, due lists, results  +------------+
 m_exp  <------  | mg_emitter |<--------------------------------
 s_rsp  ------>  +------------+
 APB    <----->  [ mg_regs ] ----> irq
```

## Features

- 65,536 handles with 8-bit generations, one doubly linked list per wheel slot
  and per session list, 448 wheel slots in levels of 256, 64, 64 and 64.
- One in-order seven-stage list pipeline for every list change, with
  forwarding of all in-flight writes and an expected-head check for drains and
  cascades.
- Expiries in (tick, insertion sequence) order, every skipped tick of a
  forward time step expired in order, nothing expired again on a backward
  step.
- CLOSE and ROLL events in band. A CLOSE carries its close time, so its list is
  due right after the slot of its close tick, or at once when cur has already
  reached that tick, and the ring head is spliced into its bucket in one cycle
  at a date roll.
- 32-entry request window with tags bound at send and a four-entry prefetch
  queue, and exactly-once handling of cancels, fills and amends that race a
  request, including a stale-reject that overtakes its own event.
- SECDED on every node word and list entry, with correction on every read, a
  background scrubber that walks every list and checks its links and count,
  FAULT on an uncorrectable word or a scrubber mismatch, and a rebuild from
  the book's snapshot that keeps cur, the bucket states, the waiting closes
  and every due list not yet committed, so deadlines are deferred and never
  lost. A scrubber walk covers the nodes its list held when it started, so a
  round over all 512 lists has a bound in steps and cycles under traffic,
  which the interface specification gives (Scrubber). CLOSE and ROLL still
  take effect in FAULT.
- APB registers, counters, a 16-entry error log and a level interrupt, with
  one wait state per transfer and every APB output driven from a flop. The
  register map is in `sw/mg_gtd_regs.h`.
- Verilog-2005, one clock, active-low asynchronous reset synchronized inside,
  and the same RTL at full size, at 16 nodes with four-slot levels and at a
  reduced node count.

The interface is specified in `doc/interface.rst`, the design in
`doc/design.rst` and the review of the architecture in `doc/design_review.rst`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists `mg_sim.f` (behavioural RAM) and `mg_syn.f` (ASAP7 macros), `include/` localparams |
| `rtl/ram/` | RAM wrapper: `sim/` behavioural model, `asap7/` macro tiling and macro models |
| `dv/` | reference model, top-level testbench, unit testbenches, bound checkers, test list |
| `model/` | Murphi models of the request protocol and the list pipeline |
| `syn/` | elaboration check, synthesis and layout configuration |
| `sw/` | register header |
| `doc/` | specification, design and review |

## Running

The test command is `make test`. CI runs `bash .ci/run`, which installs the
packages it needs and runs `make lint`, `make test` and `make elab`, then
`make formal`, `make coverage` and `make mutants` side by side.

| Target | What it does |
|---|---|
| `make lint` | every RTL file against Verible's format (`rtl/verible_format.flags`) and lint rules (`rtl/verible_lint.rules`), then Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the build with checkers, at full and small size, and on the node store's and front end's layout sizes |
| `make test` | model self-test, unit testbenches, then the top-level tests of `dv/tests/list.txt` against the reference model with assertions on, and those of `dv/tests/list_small.txt` on the testbench built at the small size (`make tb-small`) |
| `make elab` | Yosys reads the whole design at full, small and layout size and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs and covers at the small size, see `dv/formal/README.rst` |
| `make coverage` | line and branch coverage of the RTL from `verilator_coverage --write-info`, summarized by lcov, and the cover points of the verification plan, over the unit benches and the tests of `dv/coverage/selected.txt`, which `make coverage-pick` chose from `dv/coverage/tests.txt` with `verilator_coverage --rank` |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test, and the equivalence proofs of the rows that change nothing |
| `make model` | the Murphi models with rumur (outside CI) |
| `make synth` | synthesis and static timing at the slow corner, full size or `SYNTH_NODE_AW=10` (outside CI) |
| `make pnr PNR_UNIT=<unit>` | the OpenROAD flow to GDS for one top-level unit, or every unit with `PNR_UNIT=all`, then one table of every unit's cells, nets, DRC and slack (outside CI, see `syn/README.rst`) |
| `make pnr-ports` | prints the SDC's lists of unit ports that meet a flop straight and get 10 % of the period, read off the full-size block in Yosys; `make pnr` stops before the flow when they differ from the RTL (outside CI, see `syn/README.rst`) |
| `make pnr-block` | the OpenROAD flow on the whole block at NODE_AW=10 to placement, then `make pnr-block-report`, which times the placed block at WC and BC with wires estimated from the placement, between every pair of units and at the ports (outside CI, see `syn/README.rst`) |
| `make netlist-check` | the synthesized netlist at NODE_AW=10 from unknown state in Icarus, and top-level tests on it (outside CI) |

Verilator 5.052, Verible (verible-verilog-format and verible-verilog-lint),
Yosys 0.69 with slang, slang 11, SymbiYosys and eqy with Yices and Bitwuzla
are expected on the PATH. `make model` needs the Debian package `rumur`,
`make coverage` needs lcov and genhtml from the Debian package `lcov`,
`make mutants` and `make coverage` use `ccache` when it is installed (CI
installs both), and the layout and netlist targets need
OpenROAD-flow-scripts in `FLOW_HOME` and Icarus Verilog.

## Measured results

All figures are at full size (65,536 handles) unless the row says otherwise.
The top-level figures come from `make test` and are printed as `METRIC` and
`INFO` lines.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Event rate without backpressure, 0, 25, 50 and 100 % amends, scrubber off | one event every 2 cycles | 2.0000 cycles per event at every mix, from the cycle that takes the first beat of the first event of each phase to the cycle that takes the last beat of its last event, less the cycles in which the book offered nothing (none here); the test fails above 2.00 and on any cycle with `s_evt_tvalid` high and `s_evt_tready` low, of which there were none | `make test` (perf_event_rate) |
| Event rate without backpressure through scrubs, the same mixes with SCRUB_EN set at SCRUB_INTERVAL 0 | one event every 2 cycles | 2.0000 cycles per event at every mix and both seeds over the same window and with the same limit, no cycle with `s_evt_tready` low, 13.7 and 13.1 scrub rounds in the two runs | `make test` (perf_event_rate_scrub) |
| Background progress in 24,000 cycles at full event rate, 0 / 25 / 50 / 100 % amends | none | 2,370 / 1,511 / 1,158 / 1 requests, 240 / 240 / 240 / 6 ticks | `make test` (perf_event_rate) |
| First request after a tick edge, idle and under full-rate traffic | at most 40 cycles | 28 and 28 cycles | `make test` (perf_first_request) |
| First request at the start of a level 0 page, a level 1 period and a level 2 period, time at the real rate, idle and under full-rate traffic | at most 40 cycles | 28 to 29 cycles | `make test` (perf_first_request_pages) |
| Drain of 65,536 orders of one CLOSE, grant one cycle in two, replies within 56 cycles | at most 140,000 cycles | 131,107 cycles | `make test` (perf_drain) |
| Rebuild from a 65,536-order snapshot, REBUILD_REQ to leaving FAULT at SNAP_END | at most 300,000 cycles | 196,642 cycles with a whole bucket deferred, then 131,113 cycles for its 65,536 deferred requests at grant one in two; 220,946 cycles to the last of 4,096 deferred TIME requests | `make test` (perf_rebuild_close, rebuild) |
| Scrubber round, 30,000-order list under steady cancels, SCRUB_INTERVAL 16 | the round bound of the interface specification, Scrubber (10,661,848 cycles for this traffic) | 508,800 cycles | `make test` (scrub_long_list) |
| Scrubber round at one event every two cycles with 60 to 80 % amends and drains, so that steps are guarded, SCRUB_INTERVAL 0 / 3 / 20 | the same bound (15.5 to 22.5 million cycles with the traffic terms at their largest) | longest round 165,656 / 158,260 / 188,442 cycles | `make test` (scrub_guarded) |
| Scrubber round at one event every two cycles, every INSERT into the walked list, SCRUB_INTERVAL 0 / 3 / 64 | the round bound of the interface specification, Scrubber (about 9.35 and 17 million cycles with the traffic terms at their largest) | longest round 5,923 / 5,901 / 38,443 cycles | `make test` (scrub_round_inserts) |
| Scrubber round with a cascade checking out the walked list, SCRUB_INTERVAL 3 / 64 | the same bound | 49,373 / 191,054 cycles | `make test` (scrub_round_cascade) |
| Scrubber round with a CLOSE draining the walked list, SCRUB_INTERVAL 0 / 3 | the same bound | 13,634 / 13,599 cycles | `make test` (scrub_round_drain) |
| now_tick after a time step of up to 2^26 ticks, and of any size | 64 and 1,024 cycles | at most 57 and 93 cycles | `make test` (dv/unit/tick) |
| Catch-up after a forward step over the whole horizon, empty and sparse wheel | none | 2,146,574 and 2,165,749 cycles | `make test` (horizon_empty, horizon_sparse) |
| 600 MHz at the slow corner, full size, after pre-placement buffering | no negative slack | met: worst slack +129.4 ps (the tick register of the front end's converter), no violating endpoint of 132,394, worst input path +767.1 ps (ideal clocks before placement, eighteenth run, on d22ef80, whose RTL is this tree's) | `make synth` |
| Reset release at the slow corner, full size, after pre-placement buffering | no negative recovery slack | recovery +1,424.6 ps and removal +164.3 ps on 6,767 of 6,767 reset pins (eighteenth run) | `make synth` |
| Cells, flops and macros, full size, after buffering | none | 329,782 cells, 19,705 flops, 1,028 fakeregfile_128x64, 321,961 um2 (eighteenth run) | `make synth` |
| Layout, unit by unit | every net routed, no DRC, no negative slack at WC and BC | under the released SDC eight of the nine units pass, the front end on its second run, and mg_list_engine is routed without DRC and misses WC setup by 142.8 ps at output ports of its S5 result bus (table below) | `make pnr` |
| Whole block at NODE_AW=10 after placement, WC and BC | no negative slack | met with ideal clocks and wires estimated from the placement: setup +57.2 ps at WC (u_tick_engine to u_frontend, the closest pair of units), hold +1.2 ps at BC (an input), no violating endpoint, every path between two units met | `make pnr-block` (place, tree 061a380, whose RTL and SDC are this tree's) |
| Netlist at NODE_AW=10 from unknown state | every control output known after reset | passed on the netlist of this RTL (synthesized on d22ef80, 135,901 cells with 16 macros), every control output known 1,524 cycles after release | `make netlist-reset` |
| Netlist at NODE_AW=10 against the model | one top-level test passes | 14 of 14 tests pass (smoke, close_vs_tick, registers, errors, framing, protocol, classes, mix_basic, mix_random, mix_sessions, mix_close_ticks, mix_errors, close_roll, gtd_offsets) on the same netlist, with behavioural models of the two flop cells in Verilator | `make netlist-test` |
| Formal proofs and covers at 16 nodes with four-slot levels | every proof passes, every cover reached, every BMC at least as deep as the induction that passes, with both depths stated; the whole-block BMCs also at least their deepest cover plus the 40-cycle latency bound | list integrity by BMC at depth 12 in three groups (members 388 s, chain 641 s, pipeline 197 s) with a fully forwarded relink cover at step 11, and the S4 order of every successful POP by BMC at depth 20 under the placement rule (`list:pop_order`); the whole-block first-request latency by BMC at depth 45 (cover at step 4), TIME and session order and generation by BMC at depth 40 and 32 from two more start states, short of 44, with all six covers reached at steps 2 to 4; the emitter's kill property by induction (k=3, BMC depth 20) with five covers; queues, find-next-set and request window by induction (depths 6 to 8, BMC as deep), the window's gone hit tied to its S5 compare among them; SECDED by BMC at depth 2 (the formal proofs notes give each proof's time) | `make formal` |
| Protocol models | no error | request protocol, with the handle of a refiled order reused after its second pop, 2,740,929 states in 177 s, list pipeline with three operations in flight 2,733,864 states in 219 s, with two on two lists 595,252 states in 45 s, at MODEL_THREADS=2 and a load average near 20 | `make model` |
| Line and branch coverage, cover points | 90 % and 90 %, every point hit | 99.9 % of lines (2,580 of 2,582) and 99.3 % of branches (1,514 of 1,525) as lcov counts them, 116 of 116 cover points hit and 3 excluded, from the unit benches and all 161 tests of `dv/coverage/tests.txt`, of which `make coverage-pick` then kept 26 for CI | `make coverage-pick` |
| Mutants | every survivor killed by a new test or proved equivalent by eqy or mcy, at most two waived with a reason | 26 killed and 3 proved equivalent (two reset values by eqy, the arbiter's placement bubble by a SymbiYosys miter), and the tick engine's reset row waived (known issues), in 1,695 s of the CI run below, on one core beside coverage | `make mutants` |
| CI, all six targets | about half an hour | passed in 5,160 s (86 minutes) on a clean clone of b579dea with an empty HOME, restricted to two cores by taskset while unit layouts ran on the other six: lint, elab, 321 top-level runs and 11 small-size runs with none listed as known issues, formal 22 of 22, coverage and mutants (rows above). Not run on eight cores for this tree | `bash .ci/run` |

### Layout by unit

Each unit is laid out alone by `make pnr PNR_UNIT=<unit>` from `syn/config.mk`
and `syn/constraints.sdc`, at full size except where the Size column says
otherwise. Paths between units are timed whole by `make synth` before
placement and by `make pnr-block` at NODE_AW=10 after it. Every row was timed
under the released SDC (blob 854e606 of `syn/constraints.sdc`): the maximum
external delay is 10 % of the period at a unit port that meets a flop of the
next unit straight and 30 % at every other port, and every port has a
minimum delay of its own for hold (0 ps at an input, -10 ps at an output).
Every row's tree holds the released RTL of its unit. Slack is in ps, and
every finished row was read by `make pnr-report`.

| Unit | Size | Tree | SDC | Cells | Nets routed | DRC | Setup WC / BC | Hold WC / BC | Result |
|---|---|---|---|---|---|---|---|---|---|
| mg_audit | full | 5f19d97 | 854e606 | 2,891 | 2,994 of 2,994 | 0 | +128.6 / +656.6 | +26.8 / +5.3 | pass |
| mg_slot_table | full | 7cbe80b | 854e606 | 10,556 | 10,877 of 10,877 | 0 | +43.2 / +468.0 | +84.2 / +14.2 | pass |
| mg_list_engine | full | 4c477f0 | 854e606 | 13,638 | 14,091 of 14,091 | 0 | -142.8 / +342.3 | +58.7 / +14.6 | fail on WC setup: 72 endpoints, all output ports of the S5 result bus |
| mg_tick_engine | full | 3b95155 | 854e606 | 26,720 | 26,829 of 26,829 | 0 | +199.5 / +796.8 | +65.0 / +27.3 | pass |
| mg_frontend | SESS_BITS=1, DATE_BITS=2 | cecb3a9 | 854e606 | 43,377 | 43,813 of 43,813 | 0 | -15.6 / +696.0 | +58.8 / +23.3 | fail on WC setup: 2 endpoints of fe_op_list, reached from te_cur through the hold buffers of that input |
| mg_frontend | SESS_BITS=1, DATE_BITS=2 | b9ee4e5 | 854e606 | 43,441 | 43,877 of 43,877 | 0 | +4.8 / +717.7 | +58.3 / +24.4 | pass |
| mg_regs | full | 3dd4fd5 | 854e606 | 12,689 | 12,906 of 12,906 | 0 | +478.8 / +833.9 | +78.9 / +17.3 | pass |
| mg_session | full | 3dd4fd5 | 854e606 | 14,434 | 14,415 of 14,415 | 0 | +188.4 / +831.4 | +68.2 / +22.1 | pass |
| mg_node_store | NODE_AW=10 | 3dd4fd5 | 854e606 | 5,502 | 6,279 of 6,279 | 0 | +276.9 / +648.5 | +67.4 / +8.9 | pass |
| mg_emitter | full | 3dd4fd5 | 854e606 | 39,570 | 39,650 of 39,650 | 0 | +26.2 / +357.7 | +50.1 / +20.6 | pass |

The tick engine, the second slot table run and the first front end run were
stopped in detailed routing once and resumed from their global routes on the
same tree, as `make pnr` does when a unit's folder was started on its tree.
The front end's second run started from the placement of its first, with a
30 ps setup margin in repair (`MG_SETUP_MARGIN_frontend` in `syn/config.mk`,
which no step up to placement reads) and six threads. Its worst path is
still te_cur into fe_op_list, and the emitter's runs from the reply register
em_rsp_data to the output port em_q_live. The slot table's first run
(5f19d97), before its repair kept a 10 ps hold margin, missed BC hold by
0.9 ps at four write-data pins of one macro, which are fed straight from
write-buffer flops against the macro's 50 ps hold time. The list engine's run
came before hold repair could insert buffers past the flow's limit of 20 %
of the instances, which it did not need. Hold repair inserted 756 buffers in
the audit, 2,852 in the tick engine, 4,324 in the front end and 4,444 in the
emitter, at inputs that meet a flop straight, because such an input may
arrive at the ideal clock edge while the unit's flops see the clock 100 to
230 ps later. Run times and peak memory are in the synthesis notes (Memory
and time).

## Known issues

Each item is a line and its reason. Release 1.0 is not claimed, because the
requirements ask every layout of a release to pass and not every unit has a
passing layout under the released SDC (the first item). Every other
condition of a release holds on this tree: every feature is in the RTL and
tested at the top level, no data corruption or hang is known, `.ci/run`
passes, `make synth` has no negative slack and the netlist checks pass. The
BMC depths short of the project's own rule and the list induction that did
not close (the second and third items) are listed and do not hold the
release back.

- Not every unit layout passes under the released SDC (854e606), and the
  requirements ask every layout of a release to pass (`make pnr`, table under
  Layout by unit). Eight of the nine units pass. mg_list_engine is routed
  with every net and no DRC and meets hold at both corners, but misses WC
  setup by 142.8 ps at 72 output ports of the S5 result bus (le_res_head,
  le_res_count, le_res_key, le_res_gen, le_res_class, le_res_status,
  le_due_push), after four attempts. Its best figure, on an earlier SDC, was
  -137.6 ps. These paths run from the S6 write record through the S5
  forwarding and execute logic to the port, whose 30 % output delay counts
  from an ideal clock edge while the launching flop's clock arrives about
  168 ps late after clock tree synthesis. In the block the receiving flops
  sit behind the same clock tree, and the whole paths have at least
  +129.4 ps in `make synth` and +70.6 ps after placement in `make pnr-block`
  (list engine to emitter, ideal clocks). The fix left is to budget the
  clock insertion delay at the unit ports, for example by a virtual clock
  with that latency for the unit's port delays, or to register the result
  bus at a cycle of latency for every unit that reads it. The front end
  passes with +4.8 ps of WC setup on te_cur into fe_op_list, through hold
  buffers of that input, and missed by 15.6 ps there before its repair kept
  a 30 ps setup margin. It is laid out at SESS_BITS=1 and DATE_BITS=2, the
  least reduction tried that takes it under 40,000 cells (39,698 by the
  flow's synthesis, and 41,476 at SESS_BITS=2 and DATE_BITS=4).
- The whole-block formal proofs start from three simulated states (orders
  filed just before the first requests, just before a second tick's requests
  and just before a session list's requests) and check every continuation
  of those traces, not every run. All six covers are reached by step 4, and
  the latency BMC runs to depth 45, past the 44 that its cover asks for
  under the project's rule of the deepest cover plus the 40-cycle bound. The
  order and generation BMCs fall short of that rule: `sweeper:ticks` runs to
  depth 40 and `sweeper:close` to depth 32 against 44 (deepest cover at step
  4 plus the 40-cycle bound), because past step 30 to 39 each step costs two
  to three times the one before with every engine and input restriction
  tried (the formal proofs notes give the figures).
- List integrity is a BMC of depth 12 in three groups (members, chain and
  pipeline) that each assume the others one step back, with a cover that
  reaches a node linked, unlinked and linked again on one list with every
  step on forwarded words (step 11). Induction did not close in two
  attempts: split one task per property, every pipeline property and most
  list properties closed at k=1, but the head half of `a_rank`,
  `a_next_link` and `a_prev_link` were undecided after 400 to 900 s each,
  and a 30-minute `abc pdr` run on the list group proved only the node state
  property.
- The emitter's gone check of a POP compares the order that S4 held, which
  equals the order S5 returns because placement never files a LINK or MOVE
  into the list the emitter holds checked out (design, Replies).
  `mg_placement_checker` asserts that rule, and `mg_emitter_checker` the S4
  order itself, in every top-level test, and `list:pop_order` proves the S4
  order to depth 20 with the rule as an assumption. No proof shows the rule
  for the block's placement, and without the assumption the list proof finds
  a POP whose node is linked again one stage ahead of it (formal proofs
  notes, POP order at S4).
- `list:pop_cover` fails and is left out of `make formal`. Two of its covers,
  a successful POP whose info word is forwarded while its S4 copy loads, are
  not reached at depth 20 under the placement assumption, and they are
  expected never to be reached, which has not been shown. Its covers of a
  successful POP and of a second POP of one checkout are reached at steps 14
  and 16.
- CNT_ERRLOG_LOST follows the free-order rule of the interface
  specification (Error log). An ERRLOG_POP that frees a slot inside the check
  window of an entry that meets a full log (t+15 to t+72 after the event's
  last beat, t+20 to t+77 for HANDLE_LIVE) may or may not be seen by that
  entry, and the reference model accepts either count there.
- The scrubber hands over a list that a drain or cascade has checked out
  and counts it without a check, so a list checked out every time the walk
  reaches it (a drain the book never grants, say) is never count-checked.
  The round bound has two traffic terms, F for refiles ahead of the walk and
  H for the cycles taken by work that outranks a waiting step, and H has no
  bound under a sustained all-amend stream or a skid queue held above its
  threshold. The tests cannot see F and H at the ports, so they hold each
  round to the bound with both at their largest, which is loose (about
  18.7 million cycles against a measured 165,656 in scrub_guarded).
- `.ci/run` on two cores took 86 of its 120 minutes (the CI row under
  Measured results), of which the lint, test and elaboration phase took
  about 40, the proofs 16 and coverage beside the mutants 29. The two cores
  were two of this 8-core machine, restricted by taskset while layouts ran
  on the other six, and a 2-core machine with slower cores or memory would
  take longer, in proportion to its speed. On four cores or fewer `.ci/run`
  runs the proofs alone on every core so that their wall-clock time-outs do
  not fire, and raises the wall-clock mutant time-out by 8 / cores, to
  3,600 s on two.
- `make netlist-test` builds the testbench on the netlist with behavioural
  models of its two flop cells (DFFHQx4 and DFFASRHQNx1, in
  `dv/netlist/flops.v`), because Verilator 5.052 gets the platform's
  table-based flop models wrong. On a small design of platform cells a flop
  takes its new value one edge early after reset release, where Icarus does
  not. The logic cells are the platform's and the macro models the
  project's, and `make netlist-reset` in Icarus uses every platform model.
- Reset release and the paths between units are timed with ideal clocks
  only. `make synth` checks recovery and removal from the reset synchronizer
  to all 6,767 reset pins after pre-placement buffering (+1,424.6 and
  +164.3 ps), and `make pnr-block` after placement at NODE_AW=10 (+794.8 and
  +98.3 ps), but the block was not taken through clock tree synthesis, and a
  unit layout has its reset as a port with a false path. No run times the
  reset tree or the clock skew between units of the whole block.
- The unit layouts are optimistic at the inputs with the 10 % budget. That
  budget counts from the ideal clock edge, while the driving unit's flop
  launches one clock insertion delay late (116 to 174 ps at WC in the routed
  audit and list engine) and then needs its clock-to-Q (80 to 89 ps), about
  200 to 260 ps in all, so such an input may be up to about 100 ps later
  than its layout assumed. `make pnr-block` times those paths whole, but only
  to placement and with ideal clocks. The SDC also sets no input transition,
  driving cell, output load or clock uncertainty, and the comment on the
  output minimum understates the capturing flops' hold times (up to 35 ps at
  BC for falling data and 74 ps at WC, 50 ps at a macro pin), which the
  receiving unit's own 0 ps input minimum covers. These were found by timing
  the synthesized unit netlists in OpenSTA after the layouts had started.
- A forward step over the whole horizon costs a TICK and an ADVANCE per empty
  page, so catch-up grows with the elapsed pages rather than with the
  occupied slots only (horizon_empty under Measured results).
- The protocol models leave out ticks and request order, and the list
  pipeline model checks three operations in flight on one list only, with two
  in flight on two lists (the protocol models notes say what each leaves
  out). The request-protocol model takes its two tags as a symmetric set,
  which is exact only with two tags.
- The reference model cannot tell from the ports whether a refiled order was
  taken off its list before the accept's removal reached it. It demands the
  second request only when the order's tick was reached, nothing was due
  ahead of it and the block had been quiet for 64 cycles before the accept,
  and takes either outcome otherwise. An INSERT that the list pipeline
  refuses (HANDLE_LIVE) while such a second request waits can only come from
  a book that breaks its contract, by reusing the handle before it sends the
  accept. refused_insert_second_request drives that stream with the model's
  conditions for demanding the request met, and the design sends it in all
  15 rounds.
- `make mutants` kills 26 of the 30 drawn faults, because four drawn lines
  change nothing at the ports. Two of them (reset values) are proved
  equivalent by eqy. The arbiter's placement bubble is proved by a
  SymbiYosys miter instead of eqy or mcy, because eqy cuts the arbiter at the
  front end's registers and drops the front-end invariants its proof needs.
  The tick engine's reset row (te_op_chain_q) is waived. The close queue's
  1,152-bit entry register is one partition of its eqy proof, whose SAT
  induction had not finished after 900 s in a CI run nor after 15 minutes
  alone. Splitting the entries into
  registers of their own would give eqy one partition per entry. With the
  bubble counted as a waiver too, two rows are waived, the most the rule
  allows.
- The reference model has no FAULT_INFO and no scrubber, and cannot follow a
  snapshot cut short by a second fault, so the tests of those take their
  values from the specification. It counts an empty CLOSE list as back in
  the pool from the cycle cur reaches its tick, while the design returns it
  4 to 6 cycles after the CUR_TICK read that shows the tick, so
  pool_empty_close reads POOL 64 cycles later. The specification does not
  say whether FAULT_INFO keeps its cause after a rebuild (it does).
- amend_l3_cascade finds when a level 3 slot cascades by reading node words
  through the testbench's backdoor into the Verilator model, because the
  specification leaves that cycle open. Its expected values still come from
  the model or the specification.
- The expiry checker compares insertion sequences in 32 bits, which would
  wrap after 2^32 LINKs. No simulation comes near that.
- The coverage selection was picked by `verilator_coverage --rank` from a
  run of all 161 tests of `dv/coverage/tests.txt` on this RTL. The rank
  weighs points rather than points per second and keeps the dual tests'
  points apart, so it keeps 26 tests. `make coverage` fails when a test of the list is in
  neither part of the selection, so `make coverage-pick` must follow any
  change of the tests.
- The branch figure of `make coverage` is lcov's count of Verilator's points
  on lines that hold two or more points, once per parameter set (verification
  plan, Code coverage). Three cover points that cannot be
  reached are excluded in `dv/coverage/check.py` with their reasons, because
  Verilator's `coverage_off` does not remove a cover property's counter.
- `make lint` checks every RTL file against Verible's format and lint rules.
  The formatter keeps a line that it cannot fit in 100 columns as written, so
  the spacing inside the 38 longer lines is not checked, and the line-length
  rule stays off until they are wrapped by hand. The checkers are not
  checked, and most of them differ from Verible's format. Another Verible
  release can break lines differently and fail the check with no change to
  the RTL.
- The top-level testbench builds at every size and sizes its reference model
  from the build, but only the tests of `dv/tests/list_small.txt` are written
  for the small size. At NODE_AW=10 amend_l3_cascade uses handle 1024, past
  that size's node RAM. `Env::peek` and `Env::poke` keep full-size word
  widths and depths. The netlist checks at NODE_AW=10 run only the 14 tests
  of `NETLIST_TESTS`, which fit that size.
- With now_tick far ahead of cur, far_time_held checks ELAPSED at cur, filing
  at cur + 1 and cur + H - 1 and the late test of a CLOSE at cur and cur + 1,
  with cur held at a page end by a due list that the withheld grant keeps
  waiting. PAST_HORIZON at cur + H is tested only with now_tick far behind
  cur (far_time_backward), because the model does not follow that hold and,
  with cur anywhere up to now_tick, cannot judge an order a horizon past cur.
- The close queue handles a PUSH grant in the cycle a CLOSE is taken, and
  the tick unit bench drives it (`make unit-tick`), but in the block the
  arbiter never grants the two together, so no top-level test reaches that
  path. A fault planted there passed close_queue_full, mix_close_ticks and
  mix_sessions, and a probe saw no such pop in 24 top-level tests with
  CLOSEs. The queue's insert also relies on the arbiter granting the front
  end nothing in the cycle after a CLOSE, which the tick checker asserts.
- No test checks the cycle in which the close queue offers a due close's
  PUSH, only the order. A planted fault that settles the head's flags one
  cycle early passed mix_close_ticks, close_no_forced and mix_sessions. It
  can only make a PUSH leave earlier, never out of order, and it was not
  proved equivalent.
- Some performance tests measure a stricter or a different interval than
  their target states. perf_first_request runs time at 2,500 ns per cycle and
  holds its traffic case to the idle bound of 40 cycles (perf_first_request_pages
  measures at the real rate), rebuild measures from REBUILD_REQ to the last
  deferred TIME request rather than to SNAP_END, and perf_drain counts from
  the CLOSE's last beat to the 65,536th request, a start the specification
  does not state.