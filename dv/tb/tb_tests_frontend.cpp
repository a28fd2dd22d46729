// Front end, framing, errors, registers, the error log and the reply protocol

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

void test_smoke(Env& env) {
  start(env, 5000);
  RequestLog log;
  log.attach(env);
  uint64_t base = safe_tick(env) + 2;
  const uint64_t offsets[] = {0, 0, 1, 3, 3, 3, 7, 10};
  for (unsigned i = 0; i < 8; ++i) insert_time(env, 100 + i, base + offsets[i]);
  run_to_tick(env, base + 12);
  env.final_checks();
  if (log.seen.size() != 8) throw Fail(format("%zu requests, expected 8", log.seen.size()));
}

void test_registers(Env& env) {
  env.set_time_rate(0);
  env.init();
  env.write(MG_GTD_ID, 0);
  env.write(MG_GTD_VERSION, 0);
  env.write(MG_GTD_STATUS, 0xFF);
  env.write(MG_GTD_POOL, 0);
  expect_reg(env, MG_GTD_ID, MG_GTD_ID_VALUE, "ID after a write");
  expect_reg(env, MG_GTD_VERSION, MG_GTD_VERSION_VALUE, "VERSION after a write");
  expect_reg(env, MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE, "STATUS after a write");
  expect_reg(env, MG_GTD_POOL, 24, "POOL after a write");
  for (uint32_t addr : {0x078u, 0x07Cu, 0x094u, 0x100u, 0xFFCu}) {
    env.read(addr);
    if (!env.last_slverr()) throw Fail(format("no PSLVERR on unmapped 0x%03x", addr));
  }
  env.read(MG_GTD_ID);
  if (env.last_slverr()) throw Fail("PSLVERR on ID");
  env.write(MG_GTD_SCRUB_INTERVAL, 100);
  expect_reg(env, MG_GTD_SCRUB_INTERVAL, 100, "SCRUB_INTERVAL");
  env.write(MG_GTD_SCRUB_INTERVAL, 64);
  env.write(MG_GTD_IRQ_ENABLE, 0xFFFFFFFF);
  expect_reg(env, MG_GTD_IRQ_ENABLE, 0x7F, "IRQ_ENABLE reserved bits");
  env.write(MG_GTD_DATE, 0x1234);
  expect_reg(env, MG_GTD_DATE, 0x1234, "DATE before enable");

  env.send(Event::raw(0x3));
  env.send(Event::time_order(mg::kInsert, 5, 1, 0));
  env.wait_events_sent();
  env.run(100);
  expect_reg(env, MG_GTD_CNT_REJECTED, 2, "CNT_REJECTED before enable");
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_ERRLOG)) throw Fail("IRQ_STATUS.ERRLOG not set after a logged rejection");
  env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_ERRLOG);
  expect_reg(env, MG_GTD_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  env.drain_errlog();
  env.write(MG_GTD_ERRLOG_POP, 1);
  expect_reg(env, MG_GTD_ERRLOG_LEVEL, 0, "ERRLOG_LEVEL after popping an empty log");

  env.write(MG_GTD_CTRL, MG_GTD_CTRL_COUNTER_CLEAR);
  expect_reg(env, MG_GTD_CTRL, 0, "CTRL after COUNTER_CLEAR");
  expect_reg(env, MG_GTD_CNT_REJECTED, 0, "CNT_REJECTED after COUNTER_CLEAR");

  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_REBUILD_REQ);
  env.run(16);
  expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN, "CTRL readback");
  expect_reg(env, MG_GTD_STATUS, MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_ENABLED, "STATUS after enable");
  uint64_t cur = env.read_cur_tick();
  if (cur != env.now_tick()) throw Fail(format("CUR_TICK %" PRIu64 " after enable, now_tick %" PRIu64, cur, env.now_tick()));
  env.write(MG_GTD_DATE, 0x5555);
  expect_reg(env, MG_GTD_DATE, 0x1234, "DATE written after enable");
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
  env.final_checks();
}

void test_errors(Env& env) {
  env.set_time_rate(0);
  env.init();
  env.send(Event::raw(0));
  env.send(Event::time_order(mg::kInsert, 1, 1, 0));
  env.send(Event::close(0));
  env.enable();
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  auto batch = [&](const std::vector<Event>& events) {
    for (const auto& e : events) env.send(e);
    env.wait_events_sent();
    env.run(100);
    env.drain_errlog();
  };
  uint64_t ahead = (cur + 50) * kNsPerTick;
  batch({Event::raw(0), Event::raw(10), Event::raw(15), Event::raw(0xFFFFFFFFFFFFFFF0ull),
         Event::raw(mg::kSnapBegin), Event::order(mg::kSnapOrder, 2, 1, 3, 0, 0, 0), Event::raw(mg::kSnapEnd)});
  batch({Event::order(mg::kInsert, 2, 1, 3, ahead, 0, 0), Event::time_order(mg::kInsert, 2, 1, cur * kNsPerTick),
         Event::time_order(mg::kInsert, 2, 1, (cur - 100) * kNsPerTick),
         Event::time_order(mg::kInsert, 2, 1, (cur + kHorizon) * kNsPerTick),
         Event::time_order(mg::kInsert, 2, 1, (cur + kHorizon) * kNsPerTick - kNsPerTick + 1),
         Event::time_order(mg::kInsert, 3, 1, (cur + kHorizon - 1) * kNsPerTick)});
  batch({Event::time_order(mg::kInsert, 4, 1, ahead), Event::time_order(mg::kInsert, 4, 2, ahead + kNsPerTick),
         Event::order(mg::kInsert, 4, 2, 3, ahead, 0, 0), Event::time_order(mg::kAmend, 4, 1, cur * kNsPerTick),
         Event::order(mg::kAmend, 4, 1, 3, 0, 0, 0), Event::time_order(mg::kAmend, 9, 1, cur * kNsPerTick),
         Event::remove(mg::kCancel, 4, 9), Event::remove(mg::kFill, 9, 1), Event::day_order(mg::kAmend, 9, 1, 0)});
  batch({Event::close(2), Event::close(2), Event::day_order(mg::kInsert, 5, 1, 2),
         Event::day_order(mg::kInsert, 4, 1, 2), Event::day_order(mg::kAmend, 4, 1, 2),
         Event::gtd_order(mg::kInsert, 6, 1, 0), Event::gtd_order(mg::kInsert, 6, 1, 33),
         Event::gtd_order(mg::kInsert, 6, 1, 0xFFFF), Event::gtd_order(mg::kInsert, 6, 1, 32)});
  batch({Event::roll(2, 2), Event::roll(2, 3), Event::roll(1, 3), Event::roll(0, 2), Event::roll(1, 2),
         Event::roll(2, 2), Event::close(2), Event::roll(2, 2), Event::gtd_order(mg::kInsert, 7, 1, 34),
         Event::gtd_order(mg::kInsert, 8, 1, 35)});
  batch({Event::remove(mg::kCancel, 3, 1), Event::remove(mg::kCancel, 6, 1), Event::remove(mg::kCancel, 7, 1),
         Event::remove(mg::kCancel, 7, 1), Event::remove(mg::kFill, 4, 1)});
  env.final_checks();
  uint64_t codes = 0;
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const auto& r = env.model.record(i);
    if (r.possible == mg::kRejected) codes |= 1ull << r.code;
  }
  for (unsigned code = 1; code <= 16; ++code) {
    bool reachable = code != mg::kErrFraming && code != mg::kErrHandleRange && code != mg::kErrRecovering &&
                     code != mg::kErrRollPool;
    if (reachable && !(codes & (1ull << code))) throw Fail(format("code %u %s never raised", code, mg::error_name(code)));
  }
}

void test_framing(Env& env) {
  start(env, 5000);
  uint64_t tick = safe_tick(env) + 20;
  Event good = Event::time_order(mg::kInsert, 10, 1, tick * kNsPerTick);
  env.send_beat(Event::close(1).beat0, true);
  env.send(good);
  Event a = Event::time_order(mg::kInsert, 11, 1, tick * kNsPerTick);
  env.send_beat(a.beat0, false);
  env.send_beat(a.beat1, false);
  env.send_beat(Event::close(1).beat0, false);
  env.send_beat(0, false);
  env.send_beat(0, true);
  env.send(Event::time_order(mg::kInsert, 12, 1, tick * kNsPerTick));
  env.send_beat(a.beat0, false);
  env.send_beat(a.beat1, false);
  env.send_beat(0, true);
  env.send_beat(0, true);
  env.send(Event::time_order(mg::kInsert, 13, 1, (tick + 1) * kNsPerTick));
  env.wait_events_sent();
  env.book.add(10, BookOrder{1});
  env.book.add(12, BookOrder{1});
  env.book.add(13, BookOrder{1});
  run_to_tick(env, tick + 3);
  env.final_checks();
  mg::CounterView view = env.model.counters();
  if (view.rejected.lo != 4) throw Fail(format("model counts %" PRIu64 " framing errors, expected 4", view.rejected.lo));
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

void test_errlog_overflow(Env& env) {
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_ERRLOG_LOST);
  for (int i = 0; i < 20; ++i) env.send(Event::raw(0x100ull * i));
  env.wait_events_sent();
  env.run(200);
  expect_reg(env, MG_GTD_ERRLOG_LEVEL, 16, "ERRLOG_LEVEL with a full log");
  expect_reg(env, MG_GTD_CNT_ERRLOG_LOST, 4, "CNT_ERRLOG_LOST");
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if ((irq & (MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_ERRLOG_LOST)) != (MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_ERRLOG_LOST))
    throw Fail(format("IRQ_STATUS = 0x%x after losing log entries", irq));
  env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_ERRLOG_LOST | MG_GTD_IRQ_ERRLOG);
  env.read(MG_GTD_IRQ_STATUS);
  env.drain_errlog();
  env.final_checks();
}

void test_protocol(Env& env) {
  start(env, 5000);
  env.book.timing = {150, 150, false};
  uint64_t tick = safe_tick(env) + 2;
  for (unsigned h = 0; h < 4; ++h) insert_time(env, 200 + h, tick);
  bool injected = false;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (injected) return;
    injected = true;
    env.inject_reply(uint32_t(20) | 1u << 5 | q.handle << 8 | q.gen << 24, 3);
    env.inject_reply(uint32_t(q.tag) | 1u << 5 | (q.handle ^ 1) << 8 | q.gen << 24, 5);
    env.inject_reply(uint32_t(q.tag) | 1u << 5 | q.handle << 8 | ((q.gen + 1) & 0xFF) << 24, 7);
  };
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_PROTOCOL);
  run_to_tick(env, tick + 3);
  env.run(400);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_PROTOCOL)) throw Fail(format("IRQ_STATUS = 0x%x after bad replies", irq));
  env.final_checks();
  if (env.protocol_errors != 3) throw Fail("protocol errors were not injected");
}

// Every tag outstanding, with the replies far behind the requests
void test_cover_window_full(Env& env) {
  start(env, 5000);
  const unsigned window = unsigned(env.model.params().window);
  env.book.timing = {800, 800, false};
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < window + 16; ++h) insert_time(env, 500 + h, tick);
  env.wait_events_sent();
  run_to_tick(env, tick);

  env.wait_until([&] { return env.outstanding() == window; }, 20000, format("%u outstanding requests", window));
  env.run(300);
  if (env.requests_sent != window)
    throw Fail(format("%" PRIu64 " requests sent with %u replies outstanding", env.requests_sent, window));
  env.wait_until([&] { return env.requests_sent == window + 16; }, 20000, "the requests behind the full window");
  env.run(2000);
  env.final_checks();
}

void test_classes(Env& env) {
  start(env, 5000, 40);
  uint64_t tick = safe_tick(env) + 40;
  unsigned handle = 1000;
  auto make = [&](unsigned cls, unsigned h, uint64_t t) {
    if (cls == mg::kTime) return env.book.insert_time(h, expiry_in(env, t), env.cycle());
    if (cls == mg::kDay) return env.book.insert_day(h, 3, env.cycle());
    return env.book.insert_gtd(h, 41, env.cycle());
  };
  for (unsigned from = 0; from < 3; ++from) {
    for (int action = 0; action < 3; ++action) {
      unsigned h = handle++;
      env.send(make(from, h, tick + action));
      env.send(env.book.cancel(h, action == 1, env.cycle()));
      if (action == 2) env.send(Event::remove(mg::kCancel, h, env.book.next_gen(h)));
    }
    for (unsigned to = 0; to < 3; ++to) {
      unsigned h = handle++;
      env.send(make(from, h, tick + to));
      BookOrder order;
      order.cls = to;
      order.expiry = expiry_in(env, tick + 10 + from);
      order.session = 3;
      order.date = 41;
      env.send(env.book.amend(h, order));
      unsigned h2 = handle++;
      env.send(make(from, h2, tick + 5));
      env.send(env.book.amend(h2, order));
      order.expiry = expiry_in(env, tick + 20);
      env.send(env.book.amend(h2, order));
    }
  }
  env.wait_events_sent();
  run_to_tick(env, tick + 25);
  env.send(Event::close(3));
  env.send(Event::roll(41, 3));
  env.send(Event::close(3));
  env.wait_events_sent();
  env.final_checks();
}

void test_disable(Env& env) {
  start(env, 5000);
  uint64_t base = safe_tick(env) + 5;
  for (unsigned h = 0; h < 10; ++h) insert_time(env, h, base + 2 * h);
  env.wait_events_sent();
  env.enable(false);
  env.send(env.book.insert_time(20, expiry_in(env, base + 3), env.cycle()));
  env.send(Event::remove(mg::kCancel, 3, env.book.find(3)->gen));
  env.wait_events_sent();
  run_to_tick(env, base + 22);
  env.enable(true);
  env.send(Event::remove(mg::kCancel, 20, 1));
  env.final_checks();
  if (env.requests_sent != 10) throw Fail(format("%" PRIu64 " requests while disabled, expected 10", env.requests_sent));
}

// LEVELS bits 15:8 count the due lists not yet retired. A list retires once
// the request of its last order has been committed, so while the first of
// two CLOSE lists drains both count, then the second alone, and a read of
// zero comes only after every request of both lists has been committed.
// The model's figure is its count of close lists not yet finished.
void test_levels_drain(Env& env) {
  start(env, 5000);
  env.book.timing = {8, 56, false};
  const unsigned first = 300, second = 200, total = first + second;
  for (unsigned h = 0; h < total; ++h) env.send(env.book.insert_day(h, h < first ? 0 : 1, env.cycle()));
  env.wait_events_sent();
  env.run(200);
  uint32_t levels = env.read(MG_GTD_LEVELS);
  if (MG_GTD_LEVELS_DUE(levels) != 0 || env.model.undrained_closes() != 0)
    throw Fail(format("LEVELS = 0x%x before the CLOSEs, model has %" PRIu64 " undrained closes", levels,
                      env.model.undrained_closes()));
  env.set_grant(Grant::kHalf);
  env.send(Event::close(0));
  env.send(Event::close(1));
  env.wait_events_sent();
  unsigned checked[3] = {0, 0, 0};
  while (env.requests_sent < total - 8) {
    env.run(29 + env.rng() % 16);
    uint64_t before = env.requests_sent;
    levels = env.read(MG_GTD_LEVELS);
    uint64_t after = env.requests_sent;
    // Away from the end of a list, so that the model's count, which changes
    // when the last request of a list is committed, holds for the read
    bool steady = (before >= 8 && after + 8 <= first) || (before >= first + 8 && after + 8 <= total);
    if (!steady) continue;
    uint64_t expect = env.model.undrained_closes();
    unsigned due = MG_GTD_LEVELS_DUE(levels);
    if (due != expect)
      throw Fail(format("LEVELS due lists %u after %" PRIu64 " of %u requests, model expects %" PRIu64, due, after,
                        total, expect));
    if (expect <= 2) ++checked[expect];
  }
  if (!checked[2] || !checked[1])
    throw Fail(format("LEVELS read %u times with two due lists and %u times with one", checked[2], checked[1]));
  env.info(format("LEVELS due field checked %u times at 2 and %u times at 1 during the drain", checked[2], checked[1]));

  // Zero means every request of both lists has been committed
  uint64_t end = env.cycle() + 20000;
  while (MG_GTD_LEVELS_DUE(levels = env.read(MG_GTD_LEVELS)) != 0) {
    if (env.cycle() >= end) throw Fail(format("LEVELS = 0x%x long after the drain", levels));
  }
  uint64_t committed = env.requests_sent + (env.request_waiting() ? 1 : 0);
  if (committed != total)
    throw Fail(format("LEVELS due field reads 0 with %" PRIu64 " of %u requests committed", committed, total));
  if (env.model.undrained_closes() != 0)
    throw Fail(format("LEVELS due field reads 0, model has %" PRIu64 " undrained closes", env.model.undrained_closes()));
  env.set_grant(Grant::kAlways);
  env.final_checks();
}

// LEVELS at every step of a slow drain
void test_levels_during_drain(Env& env) {
  uint64_t base = ((1000000 + env.rng() % 4000000) & ~uint64_t(255)) + 20;
  env.jump_time(base * kNsPerTick + 1);
  start(env, 0);
  sync_cur(env, 32);
  base = env.model.cur_lo();

  // Lists: ticks base+1 to base+4, two CLOSEs, and later ticks base+5, base+6 and CLOSE 3
  std::vector<unsigned> handles;
  auto time_orders = [&](unsigned first, unsigned count, uint64_t tick) {
    for (unsigned h = first; h < first + count; ++h) {
      insert_time(env, h, tick);
      handles.push_back(h);
    }
  };
  auto day_orders = [&](unsigned first, unsigned count, unsigned bucket) {
    for (unsigned h = first; h < first + count; ++h) {
      env.send(env.book.insert_day(h, bucket, env.cycle()));
      handles.push_back(h);
    }
  };
  time_orders(0, 30, base + 1);
  time_orders(30, 2, base + 2);
  time_orders(32, 1, base + 3);
  time_orders(33, 3, base + 4);
  time_orders(60, 1, base + 5);
  time_orders(61, 2, base + 6);
  day_orders(40, 2, 1);
  day_orders(50, 4, 2);
  day_orders(70, 1, 3);
  for (unsigned h : handles) env.book.hold(h);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);

  // The test answers every request itself
  std::deque<mg::Request> outstanding;
  size_t requested = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    outstanding.push_back(q);
    ++requested;
  };
  unsigned steps = 0;
  uint32_t highest = 0;
  std::vector<unsigned> misses;
  std::string first_miss;
  auto check = [&](const std::string& what) {
    uint32_t levels = env.read(MG_GTD_LEVELS);
    uint64_t at = env.apb_access_cycle();
    bool held = env.request_waiting();
    mg::Request port = mg::Request::decode(env.waiting_data());
    mg::Counter expect = env.model.due_lists(at, held ? &port : nullptr);
    if (expect.lo != expect.hi)
      throw Fail(format("%s: the drain did not settle, the model gives %s due lists", what.c_str(), expect.text().c_str()));
    uint32_t due = MG_GTD_LEVELS_DUE(levels), window = MG_GTD_LEVELS_WINDOW(levels);
    std::string port_text = held ? format("h=%u g=%u on the port", port.handle, port.gen) : "no request on the port";
    // A wrong count changes nothing else, so the drain goes on and every step is reported
    if (!expect.contains(due)) {
      std::string text = format("step %u, %s: LEVELS due lists %u, model expects %s (%zu requests sent, %zu outstanding, %s)",
                                steps, what.c_str(), due, expect.text().c_str(), requested, outstanding.size(),
                                port_text.c_str());
      if (misses.empty()) first_miss = text;
      misses.push_back(steps);
      env.info(text);
    }
    if (window != outstanding.size())
      throw Fail(format("step %u, %s: LEVELS window %u with %zu requests outstanding", steps, what.c_str(), window,
                        outstanding.size()));
    highest = std::max(highest, due);
    ++steps;
  };
  check("before the ticks");

  env.jump_time((base + 4) * kNsPerTick + 1);
  env.settle_time();
  sync_cur(env, 32);
  env.send(Event::close(1));
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(200);
  check("ticks base+1 to base+4 and two CLOSEs due");

  auto grant_one = [&]() {
    size_t before = requested;
    env.set_grant(Grant::kAlways);
    env.step();
    env.set_grant(Grant::kOff);
    env.step();
    if (requested != before + 1) throw Fail(format("step %u: no handshake in a one-cycle grant", steps));
    env.run(60);
    check(format("after handshake %zu", requested));
  };
  auto answer_one = [&]() {
    mg::Request q = outstanding.front();
    outstanding.pop_front();
    env.book.remove(q.handle, env.cycle());
    env.inject_reply(reply_word(q, true), 1);
    env.run(60);
    check(format("after the accept for h=%u", q.handle));
  };
  bool added = false;
  while (requested < handles.size() || !outstanding.empty()) {
    if (!added && requested >= 20) {
      env.jump_time((base + 6) * kNsPerTick + 1);
      env.settle_time();
      sync_cur(env, 32);
      env.send(Event::close(3));
      env.wait_events_sent();
      env.run(200);
      check("ticks base+5, base+6 and CLOSE 3 due in mid-drain");
      added = true;
      continue;
    }
    // The book mostly answers only once the window is full
    if (env.request_waiting() && (outstanding.empty() || env.rng() % 6)) {
      grant_one();
    } else if (!outstanding.empty()) {
      answer_one();
    } else {
      throw Fail(format("step %u: no request on the port and none outstanding, %zu of %zu requested", steps, requested,
                        handles.size()));
    }
  }
  env.on_request = nullptr;
  env.set_grant(Grant::kAlways);
  env.info(format("%u LEVELS reads, highest due-list count %u", steps, highest));
  env.final_checks();
  if (!misses.empty())
    throw Fail(format("%zu of %u LEVELS reads differ from the model, the first at %s", misses.size(), steps,
                      first_miss.c_str()));
}

namespace {

enum class Probe { kOpcode, kFraming, kHandleLive };

const char* probe_name(Probe probe) {
  switch (probe) {
    case Probe::kOpcode: return "OPCODE";
    case Probe::kFraming: return "FRAMING";
    default: return "HANDLE_LIVE";
  }
}

}  // namespace

// A full log on an idle block, one rejected event with its last beat at t and
// one ERRLOG_POP set up at t + k. A pop before the entry's window is seen, one
// after it is not, and inside the window either outcome is allowed. The idle
// block checks the entry in the first cycle of its window.
void test_errlog_timing(Env& env) {
  start(env, 0);
  env.set_event_gap(2, 2);
  const unsigned live = 300;
  insert_time(env, live, safe_tick(env) + 5000);
  env.wait_events_sent();
  env.run(100);
  const mg::Params& params = env.model.params();

  struct Sweep {
    Probe probe;
    std::vector<uint64_t> setups;
  };
  const Sweep sweeps[] = {
      {Probe::kOpcode, {8, 12, 13, 14, 15, 16, 17, 20, 40, 70, 71, 72, 73, 80}},
      {Probe::kFraming, {13, 14, 15, 16, 71, 72, 73}},
      {Probe::kHandleLive, {12, 18, 19, 20, 21, 22, 40, 75, 76, 77, 78, 85}},
  };
  std::string idle_misses;
  unsigned rounds = 0, kept = 0;
  for (const Sweep& sweep : sweeps)
    for (uint64_t k : sweep.setups) {
      bool handle_live = sweep.probe == Probe::kHandleLive;
      uint64_t early = uint64_t(handle_live ? params.live_log_early : params.log_early);
      uint64_t late = uint64_t(handle_live ? params.live_log_late : params.log_late);
      std::string name = format("%s, pop set up at t+%" PRIu64, probe_name(sweep.probe), k);

      // Full log
      for (unsigned n = 0; n < 16; ++n) env.send(Event::raw(0x100ull * n));
      env.wait_events_sent();
      env.run(100);
      expect_reg(env, MG_GTD_ERRLOG_LEVEL, 16, "ERRLOG_LEVEL before the event under test");
      env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_ERRLOG_LOST);
      uint32_t lost_before = env.read(MG_GTD_CNT_ERRLOG_LOST);

      // Event under test and the pop
      uint64_t seen = env.model.events_seen();
      if (sweep.probe == Probe::kOpcode) {
        env.send(Event::raw(0x0Eu | uint64_t(rounds) << 8));
      } else if (sweep.probe == Probe::kFraming) {
        env.send_beat(Event::close(1).beat0, true);
      } else {
        unsigned gen = (env.book.find(live)->gen + 1 + rounds % 200) & 0xFF;
        env.send(Event::time_order(mg::kInsert, live, gen, expiry_in(env, safe_tick(env) + 6000)));
      }
      env.wait_until([&] { return env.model.events_seen() > seen; }, 200, name + ": the event under test");
      const mg::EventRecord& r = env.model.record(seen);
      unsigned code = handle_live ? mg::kErrHandleLive : sweep.probe == Probe::kFraming ? mg::kErrFraming : mg::kErrOpcode;
      if (r.possible != mg::kRejected || r.code != code)
        throw Fail(format("%s: the model does not reject %s with %s", name.c_str(), r.event.text().c_str(),
                          mg::error_name(code)));
      uint64_t setup = r.cycle + k;
      if (env.cycle() > setup) throw Fail(name + ": the pop cannot be set up in time");
      env.run(setup - env.cycle());
      env.write(MG_GTD_ERRLOG_POP, 1);
      if (env.apb_access_cycle() != setup + 1) throw Fail(name + ": the pop was not set up where the test put it");
      env.run(late + 40);

      // Count, level and interrupt bits agree with each other and with the rule
      uint32_t lost = env.read(MG_GTD_CNT_ERRLOG_LOST);
      mg::Counter lost_expect = env.model.errlog_lost(env.apb_access_cycle());
      uint32_t level = env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F;
      mg::Counter level_expect = env.model.log_level(env.apb_access_cycle());
      uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
      uint32_t rise = lost - lost_before;
      if (!lost_expect.contains(lost) || !level_expect.contains(level))
        throw Fail(format("%s: CNT_ERRLOG_LOST %u and ERRLOG_LEVEL %u, model expects %s and %s", name.c_str(), lost,
                          level, lost_expect.text().c_str(), level_expect.text().c_str()));
      if (rise > 1 || level != 16 - rise)
        throw Fail(format("%s: CNT_ERRLOG_LOST rose by %u with ERRLOG_LEVEL %u", name.c_str(), rise, level));
      bool lost_bit = irq & MG_GTD_IRQ_ERRLOG_LOST, logged_bit = irq & MG_GTD_IRQ_ERRLOG;
      if (lost_bit != (rise == 1) || logged_bit != (rise == 0))
        throw Fail(format("%s: IRQ_STATUS = 0x%x with CNT_ERRLOG_LOST up by %u", name.c_str(), irq, rise));
      if (k < early && rise) throw Fail(name + ": the entry was lost, but the pop came before its window");
      if (k >= late && !rise) throw Fail(name + ": the entry was kept, but the pop came after its window");
      if ((rise == 0) != (k < early)) idle_misses += format(" t+%" PRIu64 " %s;", k, rise ? "lost" : "kept");
      kept += rise == 0;
      ++rounds;
      env.drain_errlog();
    }
  env.info(format("%u rounds, the entry kept in %u", rounds, kept));
  if (!idle_misses.empty()) throw Fail("idle block, entries not checked at the start of their window:" + idle_misses);
  env.final_checks();
}

// APB transfers set up in the first four cycles after rst_n rises. A setup
// in either of the first two is held over and ends with one set up in the
// third, so each of them completes in the fifth cycle, and later setups keep
// their three cycles. Resets come during the init pass, right behind the
// last transfer and on an initialized block.
void test_apb_setup_after_reset(Env& env) {
  struct Case {
    unsigned delay;
    bool write;
    unsigned when;
  };
  enum When : unsigned { kInInit, kBehind, kReady };
  const char* when_names[] = {"during the init pass", "right behind the last transfer", "on an initialized block"};
  std::vector<Case> cases;
  for (unsigned delay = 0; delay < 4; ++delay)
    for (bool write : {false, true})
      for (unsigned when : {kInInit, kBehind, kReady}) cases.push_back({delay, write, when});
  std::shuffle(cases.begin(), cases.end(), env.rng);

  struct Readable {
    const char* name;
    uint32_t addr, value;
  };
  const Readable reads[] = {{"SCRUB_INTERVAL", MG_GTD_SCRUB_INTERVAL, 64},
                            {"ID", MG_GTD_ID, MG_GTD_ID_VALUE},
                            {"VERSION", MG_GTD_VERSION, MG_GTD_VERSION_VALUE}};
  env.set_time_rate(5000);
  env.reset_dut();
  unsigned held = 0, rounds = 0;
  for (const Case& c : cases) {
    if (c.when == kInInit) env.run(env.rng() % 3000);
    if (c.when == kReady) {
      env.reset_dut();
      env.wait_ready();
      if (env.rng() % 2) env.enable();
    }
    unsigned low = 1 + unsigned(env.rng() % 8);
    env.reset_dut(low);
    uint64_t rise = env.cycle();
    env.run(c.delay);

    // Transfer under test
    uint64_t setup = env.cycle();
    uint64_t end = c.delay < 2 ? rise + 4 : setup + 2;
    std::string name = format("round %u, %s set up in cycle %u after rst_n rose %s, after %u cycles in reset", rounds,
                              c.write ? "write" : "read", c.delay + 1, when_names[c.when], low);
    const Readable& r = reads[rounds % 3];
    uint32_t value = uint32_t(env.rng());
    uint32_t got = 0;
    if (c.write) {
      while ((value & 0xFFFF) == 64) value = uint32_t(env.rng());
      env.write(MG_GTD_SCRUB_INTERVAL, value);
    } else {
      got = env.read(r.addr);
    }
    uint64_t ready = env.cycle() - 1;
    if (ready != end)
      throw Fail(format("%s: apb_pready high in cycle %" PRIu64 " (%" PRIu64 " cycles), expected %" PRIu64
                        " (%" PRIu64 " cycles)",
                        name.c_str(), ready, ready - setup + 1, end, end - setup + 1));
    if (!c.write && got != r.value)
      throw Fail(format("%s: %s reads 0x%x, expected 0x%x", name.c_str(), r.name, got, r.value));
    if (env.last_slverr()) throw Fail(name + ": apb_pslverr with apb_pready");

    // Next transfer right behind, three cycles long
    setup = env.cycle();
    uint32_t back = env.read(MG_GTD_SCRUB_INTERVAL);
    uint32_t expect = c.write ? value & 0xFFFF : 64;
    if (env.cycle() - setup != 3)
      throw Fail(format("%s: the read behind it took %" PRIu64 " cycles", name.c_str(), env.cycle() - setup));
    if (back != expect)
      throw Fail(format("%s: SCRUB_INTERVAL reads 0x%x behind it, expected 0x%x", name.c_str(), back, expect));
    held += c.delay < 2;
    ++rounds;
  }

  // The last reset ends in a full initialization with every reset value
  env.reset_dut(1 + unsigned(env.rng() % 8));
  env.wait_ready();
  env.enable();
  uint64_t tick = safe_tick(env) + 2;
  for (unsigned h = 0; h < 4; ++h) insert_time(env, 200 + h, tick + h);
  run_to_tick(env, tick + 6);
  env.final_checks();
  env.info(format("%u rounds, %u of them set up while the block was still in reset", rounds, held));
}

}  // namespace tb
