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
packages it needs and runs `make lint`, `make test` and `make elab`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the build with checkers, at full and small size |
| `make test` | model self-test, unit testbenches, then the top-level tests of `dv/tests/list.txt` against the reference model with assertions on |
| `make elab` | Yosys reads the whole design at full, small and layout size and fails on a latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at the small size, see `dv/formal/README.rst` (outside CI) |
| `make coverage` | line, branch and cover-point coverage over the unit and top-level tests (outside CI) |
| `make mutants` | planted one-line faults in copies of the RTL, each against its test (outside CI) |
| `make model` | both Murphi models with rumur (outside CI) |
| `make synth` | synthesis and static timing at the slow corner, full size or `SYNTH_NODE_AW=10` (outside CI) |
| `make pnr` | the OpenROAD flow to GDS at `PNR_NODE_AW=10` (outside CI) |

Verilator 5.052, Yosys 0.69 with slang, and slang 11 are expected on the PATH.
`make model` needs the Debian package `rumur`.

## Measured results

All figures are at full size (65,536 handles). The top-level figures come
from `make test` and are printed as `METRIC` and `INFO` lines.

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
| 600 MHz at the slow corner, full size, after pre-placement buffering | no negative slack | worst slack -205 ps (about 535 MHz), 492 failing endpoints | `make synth` |
| Cells, flops and macros, full size, after buffering | none | 318,659 cells, 18,377 flops, 1,028 fakeregfile_128x64, 320,024 um2 | `make synth` |
| Layout at NODE_AW=10 | every net routed, no DRC, no negative slack | stopped in detailed placement (19 cells not placed) | `make pnr` |
| Formal proofs at 16 nodes with four-slot levels | every proof passes | skid, due and prefetch queues, find-next-set and request window proved by induction (depths 6 to 8, BMC as deep), SECDED by BMC at depth 2, list integrity by BMC at depth 12 only, 211 s in all (dv/formal/README.rst) | `make formal` |
| Protocol models | no error | both pass (4.3 and 3.7 million states), models not updated since | `make model` |

## Known issues

Each item is a line and its reason.

- 600 MHz is missed at the slow corner after four synthesis runs, by 205 ps
  after pre-placement buffering (the runs gave -762, -468, -235 and -205 ps).
  The worst paths run from the settle count of the held stale-reject into the
  request register (`m_exp_tvalid`, `em_out_key`, -205 ps), from the list
  engine's grant into the audit unit's clear and walk registers (-140 ps) and
  into the tick engine's next cur (-129 ps). syn/README.rst lists them. The
  retiming of these paths that followed has been timed per unit only, not by
  a full-size `make synth`.
- `make pnr` at NODE_AW=10 is 99,589 cells, past the 40,000 cells at which the
  requirements ask for a smaller size or a unit-by-unit layout, and its one
  attempt stopped in detailed placement (DPL-0036, 19 cells next to the slot
  table macros not placed). The netlist checks (one top-level test on the
  synthesized netlist, reset from X in Icarus) have not been run.
- A forward step over the whole horizon costs a TICK and an ADVANCE per empty
  page (about 8.2 cycles per page, 2.1 million cycles in all), so catch-up
  grows with the elapsed pages rather than with the occupied slots only.
- An overdue TIME order more than about 2^26 ticks older than cur after a
  rebuild carries wrong upper key bits in its request, because a node keeps
  only the low tick bits.
- A TIME expiry more than 2^48 ns (about 78 hours) away from now_tick is
  rejected as PAST_HORIZON or ELAPSED, which is wrong only when cur is more
  than about three horizons away from now_tick.
- The rule that a ninth waiting close makes the oldest one due at once has no
  directed test, and the random tests hold CLOSEs back before it applies.
- An AMEND that moves an order whose request is out to a tick due before the
  reply makes a second request, which waits for the first tag. When the book
  accepts the first request and reuses the handle before the second request
  is answered, the INSERT meets that request and is rejected with
  HANDLE_LIVE, so the new order is never filed. The request-protocol model
  found this, and the top-level tests model_reuse_in_repop and
  repop_reuse_early fail on it (both listed as xfail in dv/tests/list.txt).
  The model also shows that an INSERT taking effect before the emitter's
  UNLINK of the refiled order would be refused, for example when a full skid
  queue delays the UNLINK. No test has produced that case.
- The protocol models leave out ticks and request order, and the list
  pipeline model checks three operations in flight on one list only, with two
  in flight on two lists (model/README.rst says what each leaves out). The
  three-operation run takes about 260 of its 300 seconds here.
- `make formal` has no whole-block proof of request order, stale generations
  or the progress bound, and its list integrity proof is a BMC of depth 12
  (about three operations back to back), not an induction.
- `make coverage` was last run on the RTL before the scrubber and close ticks
  (99.5 % of lines, 98.3 % of branches, 26 of 118 cover points missed), so it
  fails on the missed cover points. It takes well over an hour here and is
  not in CI.
- `make mutants` fails because its table has no rows yet: the draw of the 30
  lines has not been made.
- rtl/mg_list_pipe.v still holds about 670 lines of logic after its node
  correction, entry correction and write record were split out, a little past
  the split at about 600 lines.
