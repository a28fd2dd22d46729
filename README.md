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
  due right after the slot of its close tick whatever the cycle it arrives in,
  and the ring head is spliced into its bucket in one cycle at a date roll.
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
  which `doc/interface.rst` gives. CLOSE and ROLL still take effect in FAULT.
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
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the build with checkers, at full and small size |
| `make test` | model self-test, unit testbenches, then the top-level tests of `dv/tests/list.txt` against the reference model with assertions on |
| `make elab` | Yosys reads the whole design at full, small and layout size and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs and covers at the small size, see `dv/formal/README.rst` |
| `make formal-deep` | the whole-block latency task and the deeper covers, which take too long for CI (outside CI) |
| `make coverage` | line, branch and cover-point coverage over the unit benches and the tests of `dv/coverage/tests.txt` |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test, and the equivalence proofs of the rows that change nothing |
| `make model` | the Murphi models with rumur (outside CI) |
| `make synth` | synthesis and static timing at the slow corner, full size or `SYNTH_NODE_AW=10` (outside CI) |
| `make pnr PNR_UNIT=<unit>` | the OpenROAD flow to GDS for one top-level unit, or every unit with `PNR_UNIT=all`, then one table of every unit's cells, nets, DRC and slack (outside CI, see `syn/README.rst`) |
| `make netlist-check` | the synthesized netlist at NODE_AW=10 from unknown state in Icarus, and top-level tests on it (outside CI) |

Verilator 5.052, Yosys 0.69 with slang, slang 11, SymbiYosys and eqy with
Yices and Bitwuzla are expected on the PATH. `make model` needs the Debian
package `rumur`, `make mutants` and `make coverage` use `ccache` when it is
installed (CI installs it), and the layout and netlist targets need
OpenROAD-flow-scripts in `FLOW_HOME` and Icarus Verilog.

## Measured results

All figures are at full size (65,536 handles) unless the row says otherwise.
The top-level figures come from `make test` and are printed as `METRIC` and
`INFO` lines.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Event rate without backpressure, 0, 25, 50 and 100 % amends | one event every 2 cycles | one every 2 cycles at every mix (the test allows 2.02), `s_evt_tready` never low | `make test` (perf_event_rate) |
| Background progress in 24,000 cycles at full event rate, 0 / 25 / 50 / 100 % amends | none | 2,392 / 1,469 / 1,155 / 1 requests, 240 / 240 / 240 / 6 ticks | `make test` (perf_event_rate) |
| First request after a tick edge, idle and under full-rate traffic | at most 40 cycles | 28 and 28 cycles | `make test` (perf_first_request) |
| First request at the start of a level 0 page, a level 1 period and a level 2 period, time at the real rate, idle and under full-rate traffic | at most 40 cycles | 28 to 29 cycles | `make test` (perf_first_request_pages) |
| Drain of 65,536 orders of one CLOSE, grant one cycle in two, replies within 56 cycles | at most 140,000 cycles | 131,107 cycles | `make test` (perf_drain) |
| Rebuild from a 65,536-order snapshot, REBUILD_REQ to leaving FAULT at SNAP_END | at most 300,000 cycles | 196,642 cycles with a whole bucket deferred, then 131,113 cycles for its 65,536 deferred requests at grant one in two; 220,946 cycles to the last of 4,096 deferred TIME requests | `make test` (perf_rebuild_close, rebuild) |
| Scrubber round over every list, 30,000-order list under steady cancels, SCRUB_INTERVAL 16 | (2^16 + 512) x 16 cycles | 530,400 cycles | `make test` (scrub_long_list) |
| now_tick after a time step of up to 2^26 ticks, and of any size | 64 and 1,024 cycles | at most 57 and 93 cycles | `make test` (dv/unit/tick) |
| Catch-up after a forward step over the whole horizon, empty and sparse wheel | none | 2,146,572 and 2,165,708 cycles | `make test` (horizon_empty, horizon_sparse) |
| 600 MHz at the slow corner, full size, after pre-placement buffering | no negative slack | worst slack +132.9 ps, no failing endpoint (ninth run, ideal clocks before placement) | `make synth` |
| Cells, flops and macros, full size, after buffering | none | 323,100 cells, 19,360 flops, 1,028 fakeregfile_128x64, 320,912 um2 (ninth run) | `make synth` |
| Layout at NODE_AW=10 | every net routed, no DRC, no negative slack at WC and BC | best of two attempts: placed and passed clock tree synthesis at -414.6 ps WNS (APB read outputs, since registered), stopped in global routing | `make pnr` |
| Netlist at NODE_AW=10 from unknown state | every control output known after reset | passed on the netlist of this RTL, every control output known 1,524 cycles after release | `make netlist-reset` |
| Netlist at NODE_AW=10 against the model | one top-level test passes | 13 of 13 tests pass (smoke, close_vs_tick, registers, errors, framing, protocol, classes, mix_basic, mix_random, mix_sessions, mix_close_ticks, close_roll, gtd_offsets) on the netlist of this RTL, with behavioural models of the two flop cells in Verilator | `make netlist-test` |
| Formal proofs at 16 nodes with four-slot levels | every proof passes | 11 of 11 pass: queues, find-next-set and request window by induction (depths 6 to 8, BMC as deep), list integrity by BMC at depth 9, whole-block order, generation and first-request properties by BMC at depth 40, SECDED by BMC at depth 2, in about 6 minutes with FORMAL_JOBS=2 beside coverage and mutants (dv/formal/README.rst) | `make formal` |
| Protocol models | no error | request protocol 3,950,476 states in 217 s, list pipeline with three operations in flight 2,733,864 states in 185 s, with two on two lists 595,252 states in 57 s | `make model` |
| Line and branch coverage, cover points | 90 % and 90 %, every point hit | 99.8 % of lines (2,509 of 2,515), 99.6 % of branches (757 of 760), 115 of 115 cover points hit and 3 excluded | `make coverage` |
| Mutants | 28 of 30 killed, the rest equivalent or waived | 26 killed, 3 proved equivalent by eqy and 1 by a SymbiYosys miter, none waived | `make mutants` |
| CI, all six targets | about half an hour | 1,145 s for all six on a clean clone with an empty HOME on this 8-core machine: lint, test and elab in 7.3 minutes (154 top-level runs passed, 4 listed known issues), then formal, coverage and mutants side by side in 11.8 minutes | `bash .ci/run` |

## Known issues

Each item is a line and its reason. Release 1.0 is not claimed, because the
first item misses the layout that the requirements ask of a release.

- `make pnr` at NODE_AW=10 does not pass after two attempts. The better one
  placed about 123,000 cells and passed clock tree synthesis with a setup WNS
  of -414.6 ps at the WC corner, all on apb_prdata and apb_pslverr, and was
  stopped in global routing, so routing, DRC and the BC corner were not
  reached. Every APB transfer now takes one wait state and those outputs come
  from flops (+477.9 ps in a synthesis of mg_regs alone with 600 ps of clock
  latency), but no layout has been run since. The block is past the 40,000
  cells at which the requirements call for a smaller size or a unit-by-unit
  layout. The full-size `make synth` meets 600 MHz before placement with
  +132.9 ps, which placement and the clock tree may still use up.
- `make netlist-test` builds the testbench on the netlist with behavioural
  models of its two flop cells (DFFHQx4 and DFFASRHQNx1, in
  `dv/netlist/flops.v`), because Verilator 5.052 gets the platform's
  table-based flop models wrong. On a small design of platform cells a flop
  takes its new value one edge early after reset release, where Icarus does
  not. The logic cells are the platform's and the macro models the
  project's, and `make netlist-reset` in Icarus uses every platform model.
- `reuse_race_random` fails on seeds 7050 and 7065 (listed xfail, and 7097
  fails the same way) on the window checker's `win_reply_stale` assertion,
  one or two cycles after a stale-reject of a refiled order followed by a
  CANCEL, FILL or INSERT of its handle. Run past the assertion, both seeds
  match the model at the ports to the end, so the fault is in the window's
  internal state or in the checker, and it has not been found.
- `scrub_traffic` fails on 11 of 24 new seeds (7003 is listed xfail): under
  its traffic CNT_SCRUB_LISTS stops for 300,000 cycles, while the walk
  follows wheel lists whose tails grow about as fast as it steps and that a
  cascade then checks out, so they are skipped. The specification gives no
  scrub rate under traffic, so either the test asks too much or the walk
  needs a bound, and which has not been settled.
- `dual` fails on seed 7058 (listed xfail) because the testbench's random bad
  events reuse a handle whose order is due but not yet requested, against
  the book's contract. The design's answer is within the specification.
- The specification does not say in which cycle an error-log entry meets the
  full-log check, so CNT_ERRLOG_LOST is exact only while no ERRLOG_POP lands
  within an event's window. `mix_errors` 17 at NODE_AW=10, where stale events
  with random handles fill the log, reads 25 lost where the model counts 32
  (38 against 46 on an older tree, on the RTL and the netlist alike), so it
  is left out of the netlist tests. The model
  also frees a popped log slot at the end of the APB transfer rather than at
  the end of its first access cycle.
- A forward step over the whole horizon costs a TICK and an ADVANCE per empty
  page (about 8.2 cycles per page, 2.1 million cycles in all), so catch-up
  grows with the elapsed pages rather than with the occupied slots only.
- A TIME expiry more than 2^48 ns (about 78 hours) away from now_tick is
  rejected as PAST_HORIZON or ELAPSED, which is wrong only when cur is more
  than about three horizons away from now_tick.
- The specification does not say when the overdue list returns to the pool
  after a rebuild, nor whether a duplicate snapshot record that needs the
  overdue list is rejected with SNAP_MISPLACED or HANDLE_LIVE. The model takes
  SNAP_MISPLACED, and no test covers the second case.
- `make formal` proves the queues, the find-next-set and the request window
  by induction, but list integrity only by a BMC of depth 9 (its induction
  did not finish). Within that depth the LINK half of a reusing INSERT pair
  whose UNLINK half succeeds reaches only P4. The whole-block BMC of depth 40
  ends before the first request can leave (INIT_DONE rises at step 35), so
  request order, stale generations and the first-request bound are checked
  on the whole block in simulation only, by mg_expiry_checker.
- The protocol models leave out ticks and request order, and the list
  pipeline model checks three operations in flight on one list only, with two
  in flight on two lists (model/README.rst says what each leaves out). The
  request-protocol model does not let the book reuse a handle whose refiled
  order has already been popped again.
- The reference model cannot tell from the ports whether a refiled order was
  taken off its list before the accept's removal reached it. It demands the
  second request only when the order's tick was reached, nothing was due
  ahead of it and the block had been quiet for 64 cycles before the accept,
  and takes either outcome otherwise. An INSERT refused in the list pipeline still drops
  a pending second request in the design, which the model would report as
  missing if it had demanded it. No test has reached that case.
- `pair_fault_hold` forces a fault behind the first half of an AMEND pair
  only. The same hold behind a reusing INSERT pair is checked by the list
  unit bench (`arb_pair_hold`) and not at the top level.
- `make mutants` kills 26 of the 30 drawn faults, short of the 28 asked for,
  because four drawn lines change nothing at the ports. Three of them (reset
  values) are proved equivalent by eqy. The arbiter's placement bubble is
  proved by SymbiYosys instead, because eqy cuts the arbiter at the front
  end's registers and drops the front-end invariants its proof needs. The
  register names that the eqy scripts group by hand are not checked, so a
  rename gives a warning rather than a failure.
- `dv/run_tests.sh` has no wall-clock limit of its own, so a hang outside the
  cycle watchdog would only end at CI's limit.
- rtl/mg_list_pipe.v still holds about 615 lines of logic after the issue
  select moved into mg_list_issue.v, a little past the split at about 600.
