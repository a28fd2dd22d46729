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
| Event rate without backpressure, 0, 25, 50 and 100 % amends | one event every 2 cycles | one every 2 cycles at every mix, `s_evt_tready` never low | `make test` (perf_event_rate) |
| Background progress in 24,000 cycles at full event rate, 0 / 25 / 50 / 100 % amends | none | 2,250 / 1,527 / 1,183 / 1 requests, 240 / 241 / 240 / 6 ticks | `make test` (perf_event_rate) |
| First request after a tick edge, idle and under full-rate traffic | at most 40 cycles | 27 and 27 cycles | `make test` (perf_first_request) |
| Drain of 65,536 orders of one CLOSE, grant one cycle in two, replies within 56 cycles | at most 140,000 cycles | 131,100 cycles | `make test` (perf_drain) |
| Rebuild from a 65,536-order snapshot, REBUILD_REQ to the last deferred request | at most 300,000 cycles | 220,211 cycles | `make test` (rebuild) |
| now_tick after a time step of up to 2^26 ticks, and of any size | 64 and 1,024 cycles | at most 57 and 93 cycles | `make test` (dv/unit/tick) |
| Catch-up after a forward step over the whole horizon, empty and sparse wheel | none | 2,118,028 and 2,134,796 cycles | `make test` (horizon_empty, horizon_sparse) |
| 600 MHz at the slow corner, full size, after pre-placement buffering | no negative slack | worst slack -468 ps (about 470 MHz), 252 failing endpoints; first run -762 ps | `make synth` |
| Cells and macros, full size | none | 285,695 cells, 1,028 fakeregfile_128x64, 315,928 um2 | `make synth` |
| Protocol models | no error | both pass (4.3 and 3.7 million states) | `make model` |

## Known issues

Each item is a line and its reason.

- The scrubber is not built. SCRUB_EN, SCRUB_INTERVAL, CNT_SCRUB_LISTS and
  CNT_SCRUB_MISMATCH exist as registers but nothing drives the counters, and
  single-bit errors are corrected on read but written back only when the
  operation rewrites the word.
- A forward step over the whole horizon costs a TICK and an ADVANCE per empty
  page (about 8 cycles per page, 2.1 million cycles in all), so catch-up grows
  with the elapsed pages rather than with the occupied slots only.
- A tick that starts a level 0 page needs the cascade of its level 1 slot,
  at one order every two cycles. The cascade starts once the lists of the
  page's last tick have drained, so it normally ends within that last
  millisecond, but a slot with more orders than fit in that time delays the
  page's first request past 40 cycles. The perf_first_request test measures
  only ticks that do not start a page.
- An overdue TIME order more than about 2^26 ticks older than cur after a
  rebuild carries wrong upper key bits in its request, because a node keeps
  only the low tick bits.
- A TIME expiry more than 2^48 ns (about 78 hours) away from now_tick is
  rejected as PAST_HORIZON or ELAPSED, which is wrong only when cur is more
  than about three horizons away from now_tick.
- At the formal size (NODE_AW=4) the initialization pass is shorter than the
  69 cycles that now_tick needs to converge after reset.
- The request-protocol model checks the block with two rules that the design
  replaced by an interface contract and a stated race (see model/README.rst),
  and the list-pipeline model has at most two operations in flight.
- 600 MHz is missed at the slow corner after two synthesis runs, by 468 ps
  after pre-placement buffering. The worst paths run from the find-next-set
  result into the 45-bit TICK target of the tick engine (-468 ps), from the
  due-list result into the tick engine's operation register (-278 ps), from the
  grant into the frontiers (-251 ps) and from `s_evt_tlast` into the event
  index (-230 ps). syn/README.rst lists them. Layout has not been run.
- Formal proofs, coverage and mutants (`make formal`, `make coverage`,
  `make mutants`) are not set up yet, and `make pnr` (at NODE_AW=10) has a
  configuration but has never been run.
