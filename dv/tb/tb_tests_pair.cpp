// Pairs whose UNLINK half meets the rising fault hold
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <memory>
#include <vector>

#include "Vmg_sweeper.h"
#include "Vmg_sweeper___024root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;

namespace tb {

namespace {

// The list checker counts the cycles in which the pair lock meets the audit
// hold. Env keeps its DUT private, so we reach it through an explicit
// instantiation, where access checks do not apply.
Vmg_sweeper& dut_of(Env& env);

template <std::unique_ptr<Vmg_sweeper> Env::*Member>
struct DutAccess {
  friend Vmg_sweeper& dut_of(Env& env) { return *(env.*Member); }
};
template struct DutAccess<&Env::dut_>;

uint32_t pair_holds(Env& env) {
  return dut_of(env).rootp->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__pair_holds;
}

// helpers

void start(Env& env, uint64_t ns_per_cycle) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  env.enable();
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

uint64_t wait_fault(Env& env, int64_t hit) {
  uint64_t end = env.cycle() + 4000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail("STATUS.FAULT not set within 4000 cycles of a double-bit error");
    env.run(8);
  }
  uint64_t seen = env.cycle();
  env.model.enter_fault(seen, hit);
  return seen;
}

void rebuild(Env& env) {
  env.drain_errlog();
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  env.model.rebuild_request(env.apb_access_cycle());
  uint64_t end = env.cycle() + 120000;
  uint32_t status;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x, REBUILD_READY not set within 120000 cycles", status));
    env.run(8);
  }
  env.model.rebuild_ready(env.cycle());
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  env.send(Event::raw(mg::kSnapBegin));
  for (const auto& order : env.book.snapshot()) env.send(env.book.snapshot_record(order.first, order.second));
  env.send(Event::raw(mg::kSnapEnd));
  env.wait_events_sent(400000);
  end = env.cycle() + 2000;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
  env.drain_errlog();
}

}  // namespace

// A CANCEL meets a double-bit error in its info word, and an AMEND follows
// its last beat by gap cycles. Over the gaps, one AMEND has its UNLINK half
// granted in the cycle of the CANCEL's fault result, so the hold rises with
// the pair lock set. Time runs slowly, so no TICK takes a slot between them.
// Every round ends with a rebuild from the book's snapshot, which must reach
// SNAP_END.
void test_pair_fault_hold(Env& env) {
  start(env, 100);
  env.book.timing = {2, 4, false};
  uint64_t far = safe_tick(env) + 2000;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, far + env.rng() % 500);
  env.wait_events_sent();
  env.run(200);

  uint32_t met = 0;
  for (unsigned gap = 2; gap <= 12; ++gap) {
    unsigned victim = gap, amended = 20 + gap;
    uint32_t before = pair_holds(env);
    env.poke(Ram::kInfo, victim, env.peek(Ram::kInfo, victim) ^ 0x5);
    env.faults_injected = true;
    int64_t hit = int64_t(env.model.events_seen());
    env.set_event_gap(gap, gap);
    env.send(env.book.cancel(victim, false, env.cycle()));
    env.send(env.book.amend(amended, far_time(env, far + 600 + env.rng() % 500)));
    env.wait_events_sent();
    env.set_event_gap(2, 2);
    if (env.model.record(size_t(hit)).event.opcode() != mg::kCancel)
      throw Fail(format("gap %u: ev#%" PRId64 " is not the CANCEL of h=%u", gap, hit, victim));
    wait_fault(env, hit);
    env.run(100);
    uint32_t holds = pair_holds(env) - before;
    met += holds;
    env.info(format("gap %u: the pair lock met the fault hold in %u cycles", gap, holds));
    rebuild(env);
    env.check_counters();
  }
  if (!met) throw Fail("no AMEND had its UNLINK half granted in the cycle of the fault result");
  env.final_checks();
}

}  // namespace tb
