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
                 +----------------+ ops   |  P0..P6 list pipeline      |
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
  background scrubber that walks every list and checks its links and count
  under any traffic, FAULT on an uncorrectable word or a scrubber mismatch,
  and a rebuild from the book's snapshot that keeps cur, the bucket states,
  the waiting closes and every due list not yet committed, so deadlines are
  deferred and never lost. CLOSE and ROLL still take effect in FAULT.
- APB registers, counters, a 16-entry error log and a level interrupt. The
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
packages it needs and runs `make lint`, `make test`, `make elab` and
`make formal`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the build with checkers, at full and small size |
| `make test` | model self-test, unit testbenches, then the top-level tests of `dv/tests/list.txt` against the reference model with assertions on |
| `make elab` | Yosys reads the whole design at full, small and layout size and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at the small size, see `dv/formal/README.rst` |
| `make coverage` | line, branch and cover-point coverage over the unit benches and the tests of `dv/coverage/tests.txt` (outside CI) |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test (outside CI) |
| `make model` | the Murphi models with rumur (outside CI) |
| `make synth` | synthesis and static timing at the slow corner, full size or `SYNTH_NODE_AW=10` (outside CI) |
| `make pnr` | the OpenROAD flow to GDS at `PNR_NODE_AW=10`, then `syn/pnr_report.tcl` on its results (outside CI) |
| `make netlist-check` | the synthesized netlist at NODE_AW=10 from unknown state in Icarus, and top-level tests on it (outside CI) |

Verilator 5.052, Yosys 0.69 with slang, slang 11 and SymbiYosys with Yices
are expected on the PATH. `make model` needs the Debian package `rumur`,
`make mutants` uses `ccache` when it is installed, and the layout and netlist
targets need OpenROAD-flow-scripts in `FLOW_HOME` and Icarus Verilog.

## Measured results

All figures are at full size (65,536 handles) unless the row says otherwise.
The top-level figures come from `make test` and are printed as `METRIC` and
`INFO` lines.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Event rate without backpressure, 0, 25, 50 and 100 % amends | one event every 2 cycles | one every 2.02 cycles at every mix, `s_evt_tready` never low | `make test` (perf_event_rate) |
| Background progress in 24,000 cycles at full event rate, 0 / 25 / 50 / 100 % amends | none | 2,392 / 1,469 / 1,155 / 1 requests, 240 / 240 / 240 / 6 ticks | `make test` (perf_event_rate) |
| First request after a tick edge, idle and under full-rate traffic | at most 40 cycles | 28 and 28 cycles | `make test` (perf_first_request) |
| First request at the start of a level 0 page, a level 1 period and a level 2 period, time at the real rate, idle and under full-rate traffic | at most 40 cycles | 28 to 29 cycles | `make test` (perf_first_request_pages) |
| Drain of 65,536 orders of one CLOSE, grant one cycle in two, replies within 56 cycles | at most 140,000 cycles | 131,108 cycles | `make test` (perf_drain) |
| Rebuild from a 65,536-order snapshot, REBUILD_REQ to the last deferred request | at most 300,000 cycles | 220,943 cycles | `make test` (rebuild) |
| Scrubber round over every list, 30,000-order list under steady cancels, SCRUB_INTERVAL 16 | (2^16 + 512) x 16 cycles | 530,400 cycles | `make test` (scrub_long_list) |
| now_tick after a time step of up to 2^26 ticks, and of any size | 64 and 1,024 cycles | at most 57 and 93 cycles | `make test` (dv/unit/tick) |
| Catch-up after a forward step over the whole horizon, empty and sparse wheel | none | 2,146,572 and 2,165,708 cycles | `make test` (horizon_empty, horizon_sparse) |
| 600 MHz at the slow corner, full size, after pre-placement buffering | no negative slack | worst slack -191.3 ps, 1,580 failing endpoints (sixth run, before the last retiming) | `make synth` |
| Cells, flops and macros, full size, after buffering | none | 319,821 cells, 18,940 flops, 1,028 fakeregfile_128x64, 320,299 um2 (sixth run) | `make synth` |
| Layout at NODE_AW=10 | every net routed, no DRC, no negative slack at WC and BC | second attempt placed and passed clock tree synthesis at -414.6 ps WNS (APB read outputs), stopped in global routing | `make pnr` |
| Netlist at NODE_AW=10 from unknown state | every control output known after reset | passed, on the netlist of the second layout attempt | `make netlist-reset` |
| Netlist at NODE_AW=10 against the model | one top-level test passes | not finished | `make netlist-test` |
| Formal proofs at 16 nodes with four-slot levels | every proof passes | 11 of 11 pass: queues, find-next-set and request window by induction (depths 6 to 8, BMC as deep), list integrity by BMC at depth 9, whole-block order, generation and first-request properties by BMC at depth 40, SECDED by BMC at depth 2, about 9 minutes with FORMAL_JOBS=3 (dv/formal/README.rst) | `make formal` |
| Protocol models | no error | request protocol 3,656,350 states in 190 s, list pipeline with three operations in flight 2,733,864 states in 257 s, with two on two lists 595,252 states in 59 s | `make model` |
| Line and branch coverage, cover points | 90 % and 90 %, every point hit | 99.4 % of lines, 99.3 % of branches, 114 of 115 cover points hit and 3 excluded, on the tree before the last two checker and APB changes | `make coverage` |
| Mutants | 28 of 30 killed, the rest equivalent or waived | 25 killed, 4 equivalent by SymbiYosys miters, 1 survived | `make mutants` |

## Known issues

Each item is a line and its reason.

- 600 MHz is missed at the slow corner at full size. The fifth `make synth`
  run gave -60.8 ps after pre-placement buffering (544 failing endpoints) and
  the sixth, with the tick engine retimed and the held-reply lookup added,
  -191.3 ps (1,580), both on paths from the scrubber's walk state into the
  request register and the error log. The scrubber's fault terms were then
  kept off the other operations' done flag and the error log writes
  registered. Per-unit runs put those units at +118 ps or more, but no
  full-size run has measured that tree.
  syn/README.rst lists the runs.
- `make pnr` at NODE_AW=10 does not pass. Its second attempt placed about
  123,000 cells and passed clock tree synthesis with a setup WNS of -414.6 ps
  at the WC corner, all on apb_prdata and apb_pslverr, whose read mux runs in
  the access phase behind about 600 ps of clock insertion delay. It was
  stopped in global routing, so routing, DRC and the BC corner were not
  reached. Driving both outputs from flops decoded in the setup phase made
  random_release stop on two seeds (its wait on STATUS never ended) and was
  taken back, so the read path still fails. The block is past the 40,000
  cells at which the requirements call for a smaller size or a unit-by-unit
  layout.
- The top-level test on the NODE_AW=10 netlist (`make netlist-test`) has not
  finished. The testbench keeps the full-size model, so only tests whose
  handles stay below 1,024 can run on that netlist, and tests that read or
  plant RAM words cannot run there at all.
- An INSERT that reuses a handle right after the accept of a refiled order
  (an AMEND ahead of the accept moved it) and takes effect before the
  emitter's UNLINK of the refiled node is still refused with HANDLE_LIVE. The
  request-protocol model found the case, and no test forces that order,
  because the UNLINK is held back only while a list is being checked out.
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
  did not finish), and the whole-block BMC of depth 40 ends before the first
  request can leave (INIT_DONE rises at step 35). Request order, stale
  generations and the first-request bound are therefore checked on the whole
  block in simulation only, by mg_expiry_checker.
- The protocol models leave out ticks and request order, and the list
  pipeline model checks three operations in flight on one list only, with two
  in flight on two lists (model/README.rst says what each leaves out). The
  three-operation run takes about 260 of its 300 seconds here.
- `make coverage` fails on one cover point, c_roll_in_clearing (a ROLL issued
  during the rebuild's clear pass). The tests that stream ROLL through a
  rebuild (fault_session_stream, rebuild_close_stream) are not in its list,
  dv/coverage/tests.txt. Its last run took 35 minutes at JOBS=4 on a loaded
  machine, and one of its tests (rebuild_cascade) failed on the first-request
  checker, which was corrected afterwards. It is not in CI.
- `make mutants` fails. Of the 30 drawn faults 25 are killed and four are
  shown equivalent by SymbiYosys miters from reset (the three reset values
  and the arbiter's placement bubble), not by eqy or mcy. The off-by-one of
  the prefetch queue's busy check in rtl/mg_drain.v survives, so fewer than
  28 are killed. It is not in CI.
- CI runs lint, test, elab and formal. Coverage and mutants are not in it.
- rtl/mg_list_pipe.v still holds about 615 lines of logic after the issue
  select moved into mg_list_issue.v, a little past the split at about 600.
