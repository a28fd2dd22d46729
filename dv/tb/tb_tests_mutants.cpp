// Directed tests for corners that the mutant table showed the suite missed

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// helpers

// Time stands still through initialization so cur starts at the given tick
void start_at(Env& env, uint64_t tick, uint64_t ns_per_cycle) {
  env.jump_time(tick * kNsPerTick + 1);
  env.set_time_rate(0);
  env.init();
  env.enable();
  env.set_time_rate(ns_per_cycle);
}

void run_to_tick(Env& env, uint64_t tick) {
  env.wait_until([&] { return env.now_tick() >= tick; }, 4000000, format("time to reach tick %" PRIu64, tick));
}

// rebuild steps

uint64_t wait_fault(Env& env) {
  uint64_t end = env.cycle() + 4000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail("STATUS.FAULT not set within 4000 cycles of a double-bit error");
    env.run(8);
  }
  uint64_t seen = env.cycle();
  env.model.enter_fault(seen);
  env.read_cur_tick();
  return seen;
}

void request_rebuild(Env& env) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  env.model.rebuild_request(env.apb_access_cycle());
}

void wait_rebuild_ready(Env& env) {
  uint64_t end = env.cycle() + 120000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_REBUILD_READY)) {
    if (env.cycle() >= end) throw Fail("STATUS.REBUILD_READY not set within 120000 cycles of REBUILD_REQ");
    env.run(8);
  }
  env.model.rebuild_ready(env.cycle());
}

void wait_recovered(Env& env) {
  env.wait_events_sent(400000);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
}

}  // namespace

// Requests out at SNAP_BEGIN whose replies come late. The first late reply
// reaches the block before SNAP_BEGIN has taken effect, so its stale-reject
// still waits there when the window is abandoned, and its repeat later is a
// reply to no request. The others come one by one after SNAP_BEGIN and are
// dropped without a protocol error. The held orders are in the snapshot with
// their level 0 lists long drained, so they come back overdue, and the orders
// of the ticks deferred by the rebuild follow them. Between the requests of
// the held orders and the fault every bucket closes, which puts eight pool
// lists through the due FIFO while cur is still on the page of the held ticks.
void test_abandoned_replies(Env& env) {
  const uint64_t page = 1u << 8;
  const uint64_t base = 12000 * page;
  start_at(env, base + 100, 5000);

  // far orders, the first of which takes the double-bit error
  const unsigned victim = 1;
  for (unsigned h = victim; h < victim + 8; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
  for (unsigned bucket = 0; bucket < 8; ++bucket) env.send(env.book.insert_day(600 + bucket, bucket, env.cycle()));

  // orders on ticks 192 to 215 of the page, whose requests the book leaves open
  std::vector<mg::Request> held;
  const unsigned first = 500, count = 24;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (q.handle >= first && q.handle < first + count) held.push_back(q);
  };
  for (unsigned i = 0; i < count; ++i) {
    env.book.hold(first + i);
    insert_time(env, first + i, base + 192 + i);
  }
  env.wait_events_sent();
  run_to_tick(env, base + 192 + count + 2);
  env.wait_until([&] { return held.size() == count; }, 20000, "the requests of the held orders");

  // every bucket closes and its DAY order is requested and accepted
  for (unsigned bucket = 0; bucket < 8; ++bucket) env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return env.outstanding() == count && !env.book.replies_pending(); }, 20000,
                 "the requests of the closed buckets");
  if (env.now_tick() >= base + page - 8) throw Fail("cur left the page of the held orders before the fault");

  // orders whose ticks pass during the rebuild follow the overdue ones out
  uint64_t next = safe_tick(env) + 3;
  for (unsigned i = 0; i < 40; ++i) insert_time(env, 700 + i, next + i / 4);
  env.wait_events_sent();

  env.poke(Ram::kInfo, victim, env.peek(Ram::kInfo, victim) ^ 0x5);
  env.faults_injected = true;
  BookOrder moved;
  moved.cls = mg::kTime;
  moved.expiry = expiry_in(env, safe_tick(env) + 30000);
  env.send(env.book.amend(victim, moved));
  env.wait_events_sent();
  wait_fault(env);
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);

  // late replies around SNAP_BEGIN
  auto orders = env.book.snapshot();
  env.send(Event::raw(mg::kSnapBegin));
  env.wait_events_sent();
  env.inject_reply(reply_word(held[0], false));
  env.run(300);
  for (unsigned i = 1; i < count; ++i) {
    env.inject_reply(reply_word(held[i], false));
    env.run(8);
  }
  env.run(100);
  uint64_t errors_before = env.protocol_errors;
  env.inject_reply(reply_word(held[0], false));
  env.run(100);
  if (env.protocol_errors != errors_before + 1) throw Fail("the repeated reply is not a protocol error to the monitor");

  // A sparse grant keeps the held orders in the prefetch queue while the
  // lists of the deferred ticks come due behind them.
  for (const auto& entry : orders) env.send(env.book.snapshot_record(entry.first, entry.second));
  env.send(Event::raw(mg::kSnapEnd));
  env.set_grant(Grant::kRandom, 0.2);
  wait_recovered(env);

  // every held order again
  unsigned back = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { back += q.handle >= first && q.handle < first + count; };
  env.wait_until([&] { return back == count; }, 20000, "the held orders after the rebuild");
  env.on_request = nullptr;
  env.set_grant(Grant::kAlways);
  env.final_checks();
}

// Framing errors before the first enable are logged as FRAMING, because that
// check comes ahead of NOT_ENABLED. The orders between them are NOT_ENABLED.
void test_framing_before_enable(Env& env) {
  env.set_time_rate(0);
  env.init();
  uint64_t tick = env.now_tick() + 20;
  Event a = Event::time_order(mg::kInsert, 11, 1, tick * kNsPerTick);
  env.send_beat(Event::close(1).beat0, true);
  env.send(Event::time_order(mg::kInsert, 10, 1, tick * kNsPerTick));
  env.send_beat(a.beat0, false);
  env.send_beat(a.beat1, false);
  env.send_beat(Event::close(1).beat0, false);
  env.send_beat(0, true);
  env.send(Event::time_order(mg::kInsert, 12, 1, tick * kNsPerTick));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();
  mg::CounterView view = env.model.counters();
  if (view.rejected.lo != 4) throw Fail(format("model counts %" PRIu64 " rejections, expected 4", view.rejected.lo));
  env.set_time_rate(5000);
  env.enable();
  env.final_checks();
}

// DAY orders of a bucket that closed and reopened, whose requests are open
// at SNAP_BEGIN. The CLOSE list has drained and gone back to the pool by
// then, so the records dated before the ROLL fit no waiting list.
void test_abandoned_day_orders(Env& env) {
  const unsigned bucket = 3, yesterday = 20;
  env.set_time_rate(5000);
  env.init();
  env.write_date(yesterday);
  env.enable();

  const unsigned victim = 1;
  for (unsigned h = victim; h < victim + 8; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
  std::vector<mg::Request> held;
  const unsigned first = 600, count = 12;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (q.handle >= first && q.handle < first + count) held.push_back(q);
  };
  for (unsigned h = first; h < first + count; ++h) {
    env.book.hold(h);
    env.send(env.book.insert_day(h, bucket, env.cycle()));
  }
  env.wait_events_sent();
  env.send(Event::close(bucket));
  env.send(Event::roll(yesterday + 1, bucket));
  env.wait_events_sent();
  env.wait_until([&] { return held.size() == count; }, 20000, "the requests of the held orders");
  env.run(500);

  env.poke(Ram::kInfo, victim, env.peek(Ram::kInfo, victim) ^ 0x5);
  env.faults_injected = true;
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env);
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);

  auto orders = env.book.snapshot();
  env.send(Event::raw(mg::kSnapBegin));
  env.wait_events_sent();
  env.run(300);
  for (const auto& q : held) {
    env.inject_reply(reply_word(q, false));
    env.run(8);
  }
  env.run(100);
  for (const auto& entry : orders) env.send(env.book.snapshot_record(entry.first, entry.second));
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env);

  unsigned back = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { back += q.handle >= first && q.handle < first + count; };
  env.wait_until([&] { return back == count; }, 20000, "the held orders after the rebuild");
  env.on_request = nullptr;
  env.final_checks();
}

// Orders filed in level 1 reach level 0 by a cascade as cur nears their
// slot, and each must be requested on its tick.
void test_level1_orders(Env& env) {
  env.set_time_rate(0);
  env.init();
  env.enable();
  uint64_t cur = env.read_cur_tick();
  const unsigned count = 20;
  for (unsigned h = 0; h < count; ++h) insert_time(env, 300 + h, cur + 300 + h);
  env.wait_events_sent();
  env.run(200);
  unsigned seen = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { seen += q.handle >= 300 && q.handle < 300 + count; };
  env.set_time_rate(100000);
  run_to_tick(env, cur + 300 + count + 2);
  env.wait_until([&] { return seen == count; }, 20000, "the requests of the level 1 orders");
  env.on_request = nullptr;
  env.final_checks();
}

// CLOSE and ROLL among AMENDs at the full event rate. Each AMEND is two list
// operations, so the front end queues up and its operations are granted back
// to back, and every CLOSE and ROLL must still leave the cycle after it free.
void test_session_burst(Env& env) {
  env.set_time_rate(5000);
  env.init();
  env.write_date(20);
  env.enable();
  env.set_event_gap(2, 2);
  const unsigned first = 100, count = 64;
  for (unsigned h = first; h < first + count; ++h) insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
  env.wait_events_sent();
  env.run(200);

  auto far = [&]() {
    BookOrder order;
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, safe_tick(env) + 5000 + env.rng() % 2000);
    return order;
  };
  unsigned h = first;
  for (unsigned bucket = 0; bucket < 8; ++bucket) {
    for (unsigned k = 0; k < 4; ++k) env.send(env.book.amend(h++, far()));
    env.send(Event::close(bucket));
    if (bucket == 0) env.send(Event::roll(21, 0));
    for (unsigned k = 0; k < 4; ++k) env.send(env.book.amend(h++, far()));
  }
  env.wait_events_sent();
  env.run(2000);
  env.final_checks();
}

// CLOSE and ROLL each followed at once by INSERTs at the full event rate,
// first with the tick engine and the emitter idle, then with orders coming
// due on every tick. The INSERTs after a ROLL go to the reopened bucket, so
// their placement depends on the session state the ROLL has just changed.
void test_session_inserts(Env& env) {
  env.set_time_rate(5000);
  env.init();
  env.write_date(20);
  env.enable();
  env.set_event_gap(0, 0);
  unsigned h = 200;
  for (unsigned bucket = 0; bucket < 8; ++bucket) env.send(env.book.insert_day(h++, bucket, env.cycle()));
  env.wait_events_sent();
  env.run(500);

  auto burst = [&](unsigned bucket, unsigned date) {
    env.send(Event::close(bucket));
    for (unsigned k = 0; k < 3; ++k) insert_time(env, h++, safe_tick(env) + 4000 + env.rng() % 1000);
    env.send(Event::roll(date, bucket));
    for (unsigned k = 0; k < 3; ++k) env.send(env.book.insert_day(h++, bucket, env.cycle()));
    for (unsigned k = 0; k < 2; ++k) insert_time(env, h++, safe_tick(env) + 4000 + env.rng() % 1000);
  };

  // idle
  for (unsigned bucket = 0; bucket < 4; ++bucket) {
    burst(bucket, 21);
    env.wait_events_sent();
    env.run(300);
  }

  // busy, with orders due on every tick around the bursts
  uint64_t next = safe_tick(env) + 4;
  for (unsigned k = 0; k < 48; ++k) insert_time(env, h++, next + k / 2);
  env.wait_events_sent();
  run_to_tick(env, next + 2);
  for (unsigned bucket = 4; bucket < 8; ++bucket) {
    burst(bucket, 21);
    env.run(60);
  }
  env.wait_events_sent();
  env.run(3000);
  env.final_checks();
}

// Two orders come back overdue after a rebuild while the lists of the ticks
// deferred by it wait in the due FIFO. The request port is held off, so the
// first overdue order waits at the output and the second in the prefetch
// queue when the overdue list is checked in. The next list may only be
// checked out once the queue is empty, because the queue keeps one overdue
// flag for all its entries.
void test_overdue_pair(Env& env) {
  const uint64_t page = 1u << 8;
  const uint64_t base = 12000 * page;
  start_at(env, base + 100, 5000);

  const unsigned victim = 1;
  for (unsigned h = victim; h < victim + 8; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);

  // two orders whose requests the book leaves open
  std::vector<mg::Request> held;
  const unsigned first = 500, count = 2;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (q.handle >= first && q.handle < first + count) held.push_back(q);
  };
  for (unsigned i = 0; i < count; ++i) {
    env.book.hold(first + i);
    insert_time(env, first + i, base + 192);
  }
  env.wait_events_sent();
  run_to_tick(env, base + 194);
  env.wait_until([&] { return held.size() == count; }, 20000, "the requests of the held orders");
  env.on_request = nullptr;

  // orders whose ticks pass during the rebuild
  uint64_t next = safe_tick(env) + 3;
  for (unsigned i = 0; i < 40; ++i) insert_time(env, 700 + i, next + i / 4);
  env.wait_events_sent();

  env.poke(Ram::kInfo, victim, env.peek(Ram::kInfo, victim) ^ 0x5);
  env.faults_injected = true;
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env);
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);

  auto orders = env.book.snapshot();
  env.send(Event::raw(mg::kSnapBegin));
  env.wait_events_sent();
  env.run(300);
  for (const auto& q : held) {
    env.inject_reply(reply_word(q, false));
    env.run(8);
  }
  env.run(100);

  // no grant until the overdue list and the due lists behind it are loaded
  env.set_grant(Grant::kOff);
  for (const auto& entry : orders) env.send(env.book.snapshot_record(entry.first, entry.second));
  env.send(Event::raw(mg::kSnapEnd));
  env.wait_events_sent();
  env.run(2000);
  env.set_grant(Grant::kAlways);
  wait_recovered(env);
  env.final_checks();
}

}  // namespace tb
