// Front end, framing, rejected events, the error log and the reply protocol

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

namespace {

// Random bits in every reserved bit of beat 0 and in every field that the
// opcode does not use, and a random beat 1 where it is ignored
Event noisy(Env& env, Event e) {
  unsigned op = e.opcode(), cls = e.cls();
  bool order = op == mg::kInsert || op == mg::kAmend;
  bool session = (order && cls == mg::kDay) || op == mg::kClose || op == mg::kRoll;
  bool date = (order && cls == mg::kGtd) || op == mg::kRoll;
  uint64_t spare = 0xC0ull | 0x1Full << 35 | 0xFFull << 56;
  if (!order) spare |= 0x30ull;
  if (op < mg::kInsert || op > mg::kAmend) spare |= 0xFFFFFFull << 8;
  if (!session) spare |= 7ull << 32;
  if (!date) spare |= 0xFFFFull << 40;
  e.beat0 |= env.rng() & spare;
  if (!((order && cls == mg::kTime) || op == mg::kClose)) e.beat1 = env.rng();
  return e;
}

// An event and the code the table of Errors gives it
struct Expected {
  Event event;
  unsigned code;
  const char* why;
};

// Sends the events from an idle queue, drains the log and checks that the
// model rejected each with the expected code. The log entries themselves are
// checked by the model as they are read.
void expect_codes(Env& env, const std::vector<Expected>& cases, const char* phase) {
  env.wait_events_sent();
  size_t index = env.model.events_seen();
  for (const Expected& c : cases) {
    if (c.event.framing) env.send_beat(c.event.beat0, true);
    else env.send(c.event);
  }
  env.wait_events_sent();
  env.run(120);
  env.drain_errlog();
  for (size_t k = 0; k < cases.size(); ++k) {
    const mg::EventRecord& r = env.model.record(index + k);
    if (r.possible != mg::kRejected || r.code != cases[k].code)
      throw Fail(format("%s, %s: the model gives ev#%zu %s %s, the table gives %s", phase, cases[k].why, index + k,
                        r.event.text().c_str(),
                        r.possible == mg::kRejected ? mg::error_name(r.code)
                        : r.possible == mg::kStale  ? "stale"
                                                    : "no rejection",
                        mg::error_name(cases[k].code)));
  }
}

// Requests in the order they were seen, by handle
std::vector<unsigned> handles_of(const RequestLog& log, size_t from) {
  std::vector<unsigned> handles;
  for (size_t k = from; k < log.seen.size(); ++k) handles.push_back(log.seen[k].second.handle);
  return handles;
}

// Events that the block must reject and that leave the order h as it was:
// an AMEND to an elapsed tick, past the horizon, to class 3, into a closed
// bucket or to a date outside the ring, and an INSERT on the live handle
Event refused_on(Env& env, unsigned h, unsigned gen, unsigned which, unsigned closed) {
  uint64_t elapsed = std::max<uint64_t>(env.model.cur_lo(), 2) - 1;
  uint64_t beyond = env.model.cur_hi(env.committed_cycle()) + kHorizon + 100;
  unsigned far_date = (env.model.date() + 33 + env.rng() % 1000) & 0xFFFF;
  switch (which % 6) {
    case 0: return Event::time_order(mg::kAmend, h, gen, expiry_in(env, elapsed));
    case 1: return Event::time_order(mg::kAmend, h, gen, expiry_in(env, beyond));
    case 2: return Event::order(mg::kAmend, h, gen, 3, expiry_in(env, safe_tick(env) + 500), 2, 0);
    case 3: return Event::day_order(mg::kAmend, h, gen, closed);
    case 4: return Event::gtd_order(mg::kAmend, h, gen, far_date);
    default: return Event::day_order(mg::kInsert, h, (gen + 1) & 0xFF, 2);
  }
}

}  // namespace

// Rejected AMENDs and INSERTs among orders of one tick, one bucket and one
// trading date. Each rejected event must leave its order where it was, so
// the order keeps its expiry and its place in insertion order. One order of
// each list is amended in effect to the same tick, bucket or date and must
// go behind the rest, and a stale AMEND must change nothing.
void test_rejected_amend_keeps_order(Env& env) {
  start(env, 20000, 300);
  RequestLog log;
  log.attach(env);
  const unsigned closed = 6;
  env.send(Event::close(closed));
  unsigned base = 100 + unsigned(env.rng() % 400) * 16;

  // Orders of one tick, one bucket and one date
  uint64_t tick = safe_tick(env) + 120;
  unsigned date = env.model.date() + 1;
  std::vector<unsigned> timed, day, gtd;
  for (unsigned k = 0; k < 8; ++k) {
    timed.push_back(base + k);
    insert_time(env, base + k, tick);
  }
  for (unsigned k = 0; k < 7; ++k) {
    day.push_back(base + 8 + k);
    env.send(env.book.insert_day(base + 8 + k, 2, env.cycle()));
  }
  for (unsigned k = 0; k < 7; ++k) {
    gtd.push_back(base + 16 + k);
    env.send(env.book.insert_gtd(base + 16 + k, date, env.cycle()));
  }
  env.wait_events_sent();
  sync_cur(env, 32);

  // The events under test, in an order the seed picks
  std::vector<Event> events;
  auto refuse = [&](const std::vector<unsigned>& list) {
    for (size_t k = 1; k + 1 < list.size(); ++k) {
      unsigned h = list[k];
      events.push_back(refused_on(env, h, env.book.find(h)->gen, unsigned(k - 1), closed));
    }
    unsigned last = list.back();
    unsigned gen = env.book.find(last)->gen;
    events.push_back(Event::time_order(mg::kAmend, last, (gen + 1) & 0xFF, expiry_in(env, tick - 5)));
    events.push_back(Event::time_order(mg::kInsert, last, (gen + 2) & 0xFF, expiry_in(env, tick - 5)));
  };
  refuse(timed);
  refuse(day);
  refuse(gtd);
  std::shuffle(events.begin(), events.end(), env.rng);
  size_t index = env.model.events_seen();
  for (const Event& e : events) env.send(e);
  env.wait_events_sent();

  // One order of each list amended in effect to where it already is
  BookOrder same_tick = far_time(env, tick);
  BookOrder same_bucket;
  same_bucket.cls = mg::kDay;
  same_bucket.session = 2;
  BookOrder same_date;
  same_date.cls = mg::kGtd;
  same_date.date = date;
  env.send(env.book.amend(timed[0], same_tick));
  env.send(env.book.amend(day[0], same_bucket));
  env.send(env.book.amend(gtd[0], same_date));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  unsigned rejected = 0, stale = 0;
  for (size_t k = index; k < index + events.size(); ++k) {
    const mg::EventRecord& r = env.model.record(k);
    if (r.possible == mg::kRejected) ++rejected;
    else if (r.possible == mg::kStale) ++stale;
    else throw Fail(format("the model does not refuse ev#%zu %s", k, r.event.text().c_str()));
  }
  if (stale != 3) throw Fail(format("the model takes %u of the events as stale, the test sends 3", stale));
  env.check_counters();

  auto moved_last = [](std::vector<unsigned> list) {
    std::rotate(list.begin(), list.begin() + 1, list.end());
    return list;
  };

  // The tick
  size_t from = log.seen.size();
  run_to_tick(env, tick + 2);
  env.run(400);
  expect_sequence(handles_of(log, from), moved_last(timed), format("requests of tick %" PRIu64, tick));
  for (size_t k = from; k < log.seen.size(); ++k)
    if (log.seen[k].second.key != uint32_t(tick) || log.seen[k].second.cls != mg::kTime)
      throw Fail(format("request for h=%u with class %u key %u, its order rests at tick %" PRIu64,
                        log.seen[k].second.handle, log.seen[k].second.cls, log.seen[k].second.key, tick));

  // The bucket
  from = log.seen.size();
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(400);
  expect_sequence(handles_of(log, from), moved_last(day), "requests of the CLOSE of bucket 2");

  // The date, which the ROLL puts at the front of bucket 4
  from = log.seen.size();
  env.send(Event::close(4));
  env.send(Event::roll(date, 4));
  env.send(Event::close(4));
  env.wait_events_sent();
  env.run(400);
  expect_sequence(handles_of(log, from), moved_last(gtd), format("requests of date %u at the CLOSE of bucket 4", date));

  env.drain_errlog();
  detach(env);
  env.final_checks();
  env.info(format("%u refused and %u stale events", rejected, stale));
}

// Events that break two or more rules of the Errors table, in normal
// operation, with ENABLE clear, in FAULT, while REBUILD_READY waits for the
// snapshot and among the snapshot records. Each must get the code of the
// first rule that matches, so the rules decided at the head of the skid
// queue win over HANDLE_LIVE, which is found in the list pipeline.
void test_error_precedence(Env& env) {
  const unsigned today = 500;
  start(env, 0, today);
  const unsigned closed = 5;
  env.send(Event::close(closed));
  unsigned base = 200 + unsigned(env.rng() % 100) * 64;
  unsigned timed = base, day = base + 1, victim = base + 2, spare = base + 40;
  uint64_t far = safe_tick(env) + 3000;
  insert_time(env, timed, far + env.rng() % 100);
  env.send(env.book.insert_day(day, 1, env.cycle()));
  for (unsigned h = victim; h < victim + 8; ++h) insert_time(env, h, far + 200 + env.rng() % 100);
  env.wait_events_sent();
  sync_cur(env, 32);

  unsigned gen = env.book.find(timed)->gen, other = (gen + 1 + env.rng() % 250) & 0xFF;
  uint64_t cur = env.model.cur_lo();
  uint64_t ahead = expiry_in(env, far + 50);
  uint64_t elapsed = expiry_in(env, cur - 1);
  uint64_t beyond = expiry_in(env, env.model.cur_hi(env.committed_cycle()) + kHorizon + 100);
  unsigned outside = (today + 33 + env.rng() % 100) & 0xFFFF;
  auto framed = [](const Event& e) {
    Event f = e;
    f.framing = true;
    return f;
  };

  // Enabled
  expect_codes(env,
               {{framed(Event::time_order(mg::kInsert, timed, other, ahead)), mg::kErrFraming,
                 "INSERT beat with TLAST"},
                {Event::raw(0x00ull | uint64_t(timed) << 8), mg::kErrOpcode, "opcode 0 on a live handle"},
                {Event::raw(0x0Cull | uint64_t(timed) << 8 | 3ull << 4), mg::kErrOpcode, "opcode 12 with class 3"},
                {Event::order(mg::kSnapOrder, timed, other, 3, ahead, 0, 0), mg::kErrSnapMisplaced,
                 "SNAP_ORDER outside a snapshot, class 3, live handle"},
                {Event::time_order(mg::kSnapOrder, timed, gen, elapsed), mg::kErrSnapMisplaced,
                 "SNAP_ORDER outside a snapshot, elapsed"},
                {Event::order(mg::kInsert, timed, other, 3, ahead, 0, 0), mg::kErrClass, "INSERT class 3, live handle"},
                {Event::time_order(mg::kInsert, timed, other, elapsed), mg::kErrElapsed, "INSERT elapsed, live handle"},
                {Event::time_order(mg::kInsert, timed, gen, beyond), mg::kErrPastHorizon,
                 "INSERT past the horizon, live handle"},
                {Event::day_order(mg::kInsert, timed, other, closed), mg::kErrSessionClosed,
                 "INSERT into a closed bucket, live handle"},
                {Event::gtd_order(mg::kInsert, timed, other, outside), mg::kErrDateRange,
                 "INSERT for a date past the ring, live handle"},
                {Event::gtd_order(mg::kInsert, day, other, today), mg::kErrDateRange,
                 "INSERT for today, live handle"},
                {Event::order(mg::kAmend, timed, other, 3, ahead, 0, 0), mg::kErrClass, "stale AMEND to class 3"},
                {Event::time_order(mg::kAmend, spare, 1, elapsed), mg::kErrElapsed, "AMEND of no order, elapsed"},
                {Event::day_order(mg::kAmend, day, other, closed), mg::kErrSessionClosed,
                 "stale AMEND into a closed bucket"},
                {Event::gtd_order(mg::kAmend, timed, other, outside), mg::kErrDateRange,
                 "stale AMEND for a date past the ring"},
                {Event::close(closed, beyond), mg::kErrPastHorizon, "CLOSE of a closed bucket past the horizon"},
                {Event::roll((today + 2) & 0xFFFF, 1), mg::kErrRollDate, "ROLL of a wrong date naming an open bucket"},
                {Event::raw(mg::kSnapBegin), mg::kErrSnapMisplaced, "SNAP_BEGIN without REBUILD_READY"},
                {Event::time_order(mg::kInsert, timed, other, ahead), mg::kErrHandleLive, "INSERT on a live handle"}},
               "enabled");
  env.check_counters();

  // ENABLE clear
  env.enable(false);
  expect_codes(env,
               {{framed(Event::raw(mg::kInsert)), mg::kErrFraming, "beat with TLAST"},
                {Event::raw(0), mg::kErrNotEnabled, "opcode 0"},
                {Event::order(mg::kInsert, timed, other, 3, ahead, 0, 0), mg::kErrNotEnabled,
                 "INSERT class 3, live handle"},
                {Event::close(closed), mg::kErrNotEnabled, "CLOSE of a closed bucket"},
                {Event::raw(mg::kSnapEnd), mg::kErrNotEnabled, "SNAP_END outside a snapshot"},
                {Event::remove(mg::kCancel, timed, other), mg::kErrNotEnabled, "stale CANCEL"}},
               "disabled");
  env.enable(true);

  // FAULT
  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
  expect_codes(env,
               {{Event::raw(0x0Full), mg::kErrOpcode, "opcode 15"},
                {Event::time_order(mg::kInsert, timed, other, ahead), mg::kErrRecovering, "INSERT on a live handle"},
                {Event::order(mg::kInsert, timed, other, 3, ahead, 0, 0), mg::kErrRecovering,
                 "INSERT class 3, live handle"},
                {Event::time_order(mg::kInsert, spare, 1, elapsed), mg::kErrRecovering, "INSERT elapsed"},
                {Event::day_order(mg::kInsert, spare, 1, closed), mg::kErrRecovering, "INSERT into a closed bucket"},
                {Event::remove(mg::kCancel, timed, other), mg::kErrRecovering, "stale CANCEL"},
                {Event::remove(mg::kFill, spare, 1), mg::kErrRecovering, "FILL of no order"},
                {Event::time_order(mg::kAmend, timed, other, beyond), mg::kErrRecovering,
                 "stale AMEND past the horizon"},
                {Event::raw(mg::kSnapBegin), mg::kErrSnapMisplaced, "SNAP_BEGIN before REBUILD_READY"},
                {Event::order(mg::kSnapOrder, timed, gen, 3, ahead, 0, 0), mg::kErrSnapMisplaced,
                 "SNAP_ORDER class 3 outside a snapshot"},
                {Event::close(closed), mg::kErrCloseClosed, "CLOSE of a closed bucket"}},
               "FAULT");
  env.enable(false);
  expect_codes(env,
               {{Event::time_order(mg::kInsert, spare, 1, ahead), mg::kErrNotEnabled, "INSERT"},
                {Event::raw(0), mg::kErrNotEnabled, "opcode 0"}},
               "FAULT with ENABLE clear");
  env.enable(true);

  // REBUILD_READY, before SNAP_BEGIN
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  expect_codes(env,
               {{Event::time_order(mg::kSnapOrder, timed, gen, ahead), mg::kErrSnapMisplaced,
                 "SNAP_ORDER before SNAP_BEGIN"},
                {Event::raw(mg::kSnapEnd), mg::kErrSnapMisplaced, "SNAP_END before SNAP_BEGIN"},
                {Event::order(mg::kInsert, timed, other, 3, ahead, 0, 0), mg::kErrRecovering,
                 "INSERT class 3, live handle"}},
               "REBUILD_READY");

  // Snapshot, with the extra records behind the record of the TIME order
  wait_answered(env, Port::kEmpty, 20000);
  auto orders = env.book.snapshot();
  bool extras = false;
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k < orders.size(); ++k) {
    env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
    if (orders[k].first != timed) continue;
    Event record = env.book.snapshot_record(timed, orders[k].second);
    extras = true;
    expect_codes(env,
                 {{Event::order(mg::kSnapOrder, timed, other, 3, ahead, 0, 0), mg::kErrClass,
                   "record class 3 on a live handle"},
                  {Event::time_order(mg::kSnapOrder, timed, other, beyond), mg::kErrPastHorizon,
                   "record past the horizon on a live handle"},
                  {Event::order(mg::kSnapOrder, timed, other, mg::kDay, 0, 2, (today + 1) & 0xFFFF),
                   mg::kErrDateRange, "DAY record dated after today on a live handle"},
                  {Event::gtd_order(mg::kSnapOrder, timed, other, outside), mg::kErrDateRange,
                   "GTD record past the ring on a live handle"},
                  {Event::gtd_order(mg::kSnapOrder, timed, other, today), mg::kErrDateRange,
                   "GTD record for today with no ROLL since reset, live handle"},
                  {record, mg::kErrHandleLive, "the same record again"},
                  {Event::time_order(mg::kInsert, spare, 1, ahead), mg::kErrRecovering, "INSERT during the snapshot"},
                  {Event::raw(0x0Aull), mg::kErrOpcode, "opcode 10 during the snapshot"},
                  {Event::raw(mg::kSnapBegin), mg::kErrSnapMisplaced, "SNAP_BEGIN during the snapshot"}},
                 "snapshot");
  }
  if (!extras) throw Fail(format("the book's snapshot holds no record of h=%u", timed));
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env, 400000, 8);
  env.drain_errlog();

  // The live orders expire after the rebuild as before
  Watch watch;
  watch.attach(env);
  watch.follow(timed);
  step_to(env, far + 400);
  if (watch.requests.size() != 1 || watch.requests[0].second.gen != gen)
    throw Fail(format("h=%u: %zu requests after the rebuild, expected one for g=%u", timed, watch.requests.size(),
                      gen));
  detach(env);
  env.final_checks();
  env.info(format("%" PRIu64 " events rejected", env.model.counters().rejected.lo));
}

// Every event with its reserved bits and unused fields set at random and a
// random beat 1 where beat 1 is ignored. The orders must be filed, moved,
// removed and requested as if those bits were 0, the rejected ones logged
// with their own fields, and the key of a DAY or GTD request must hold only
// the session or the date.
void test_event_reserved_fields(Env& env) {
  const unsigned today = 700;
  start(env, 20000, today);
  RequestLog log;
  log.attach(env);
  unsigned base = 1000 + unsigned(env.rng() % 200) * 32;
  auto send = [&](const Event& e) { env.send(noisy(env, e)); };

  // Orders of every class
  uint64_t tick = safe_tick(env) + 100;
  std::vector<unsigned> timed, day, gtd;
  for (unsigned k = 0; k < 6; ++k) {
    timed.push_back(base + k);
    send(env.book.insert_time(base + k, expiry_in(env, tick + k % 3), env.cycle()));
    day.push_back(base + 8 + k);
    send(env.book.insert_day(base + 8 + k, 3, env.cycle()));
    gtd.push_back(base + 16 + k);
    send(env.book.insert_gtd(base + 16 + k, today + 1, env.cycle()));
  }

  // Moves, removals and stale events
  send(env.book.amend(timed[0], far_time(env, tick + 4)));
  BookOrder to_day;
  to_day.cls = mg::kDay;
  to_day.session = 3;
  send(env.book.amend(timed[1], to_day));
  BookOrder to_gtd;
  to_gtd.cls = mg::kGtd;
  to_gtd.date = today + 1;
  send(env.book.amend(day[0], to_gtd));
  send(env.book.amend(gtd[0], far_time(env, tick + 1)));
  send(env.book.cancel(timed[2], false, env.cycle()));
  send(env.book.cancel(day[1], true, env.cycle()));
  send(env.book.cancel(gtd[1], false, env.cycle()));
  unsigned stale_gen = (env.book.find(timed[3])->gen + 9) & 0xFF;
  send(Event::remove(mg::kCancel, timed[3], stale_gen));
  send(Event::day_order(mg::kAmend, day[2], stale_gen, 3));

  // Rejections, logged with their own fields
  send(Event::close(6));
  send(Event::day_order(mg::kInsert, base + 30, 1, 6));
  send(Event::gtd_order(mg::kInsert, base + 30, 1, today + 40));
  send(Event::order(mg::kInsert, base + 30, 1, 3, expiry_in(env, tick), 0, 0));
  send(Event::time_order(mg::kInsert, timed[3], 1, expiry_in(env, tick)));
  send(Event::raw(0));
  send(Event::roll(today + 2, 6));
  send(Event::close(6));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();
  env.check_counters();
  size_t expected = 0;
  for (const auto& list : {timed, day, gtd})
    for (unsigned h : list) expected += env.book.find(h) ? 1 : 0;

  // TIME orders at their ticks
  run_to_tick(env, tick + 6);
  env.run(400);

  // DAY orders at the CLOSE, GTD orders after the ROLL and the next CLOSE
  send(Event::close(3, 0));
  env.wait_events_sent();
  env.run(400);
  send(Event::roll(today + 1, 3));
  send(Event::close(3, 0));
  env.wait_events_sent();
  env.run(400);
  env.drain_errlog();

  if (log.seen.size() != expected)
    throw Fail(format("%zu requests, the book rests %zu orders", log.seen.size(), expected));
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    if ((q.cls == mg::kDay && q.key != 3) || (q.cls == mg::kGtd && q.key != ((today + 1) & 0xFFFF)))
      throw Fail(format("request h=%u class %u key 0x%x at cycle %" PRIu64 ", the key holds bits outside its field",
                        q.handle, q.cls, q.key, entry.first));
  }
  detach(env);
  env.final_checks();
  env.info(format("%zu requests", log.seen.size()));
}

// The order in which the error log takes its entries. The codes decided at
// the head of the skid queue keep event order among themselves, and so do
// the HANDLE_LIVE entries from the list pipeline. On an idle block an entry
// is written at t + 15, or t + 20 for HANDLE_LIVE, so an OPCODE event two
// cycles behind a refused INSERT is logged ahead of it and one eight cycles
// behind is logged after it. A FRAMING entry holds the fields of the first
// beat it drops.
void test_errlog_entry_order(Env& env) {
  const unsigned today = 900;
  start(env, 0, today);
  env.set_event_gap(2, 2);
  unsigned base = 400 + unsigned(env.rng() % 100) * 8;
  std::vector<unsigned> live;
  for (unsigned k = 0; k < 4; ++k) {
    live.push_back(base + k);
    insert_time(env, base + k, safe_tick(env) + 4000 + env.rng() % 100);
  }
  env.send(Event::close(6));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  auto refused = [&](unsigned k) {
    unsigned h = live[k % live.size()];
    unsigned gen = (env.book.find(h)->gen + 1 + env.rng() % 250) & 0xFF;
    return Event::time_order(mg::kInsert, h, gen, expiry_in(env, safe_tick(env) + 5000));
  };
  auto opcode = [&](unsigned k) { return Event::raw((10 + k % 6) | uint64_t(env.rng() & 0xFFFF) << 8); };

  // A refused INSERT and an OPCODE event lag cycles behind its last beat
  for (unsigned lag : {2u, 8u, 10u, 2u, 12u, 8u}) {
    env.wait_events_sent();
    env.run(100);
    uint64_t queued = env.cycle();
    size_t index = env.model.events_seen();
    env.send(refused(lag));
    env.run(lag);
    env.send(opcode(lag));
    env.wait_events_sent();
    env.run(120);
    const mg::EventRecord& first = env.model.record(index);
    const mg::EventRecord& second = env.model.record(index + 1);
    if (first.cycle != queued + 2 || second.cycle != queued + 2 + lag)
      throw Fail(format("lag %u: last beats at cycles %" PRIu64 " and %" PRIu64 ", the test placed them at %" PRIu64
                        " and %" PRIu64,
                        lag, first.cycle, second.cycle, queued + 2, queued + 2 + lag));
    std::vector<LogEntry> entries = read_log(env);
    bool younger_first = lag + 15 < 20;
    uint64_t want_first = younger_first ? index + 1 : index;
    if (entries.size() != 2 || entries[0].index != want_first)
      throw Fail(format("lag %u: log holds%s, the idle block writes ev#%zu at t+20 and ev#%zu at t+%u", lag,
                        log_text(entries).c_str(), index, index + 1, lag + 15));
  }

  // Mixed bursts keep the order of each place an entry is found in
  for (unsigned round = 0; round < 6; ++round) {
    env.wait_events_sent();
    env.run(100);
    size_t index = env.model.events_seen();
    std::vector<Event> events;
    for (unsigned k = 0; k < 12; ++k) {
      switch (env.rng() % 5) {
        case 0: events.push_back(refused(k)); break;
        case 1: events.push_back(opcode(k)); break;
        case 2: events.push_back(Event::day_order(mg::kInsert, base + 100 + k, 1, 6)); break;
        case 3: events.push_back(Event::order(mg::kInsert, base + 100 + k, 1, 3, 0, 0, 0)); break;
        default: events.push_back(Event::gtd_order(mg::kInsert, base + 100 + k, 1, today + 40 + k)); break;
      }
    }
    for (const Event& e : events) env.send(e);
    env.wait_events_sent();
    env.run(150);
    std::vector<LogEntry> entries = read_log(env);
    if (entries.size() != events.size())
      throw Fail(format("round %u: %zu entries for %zu rejected events", round, entries.size(), events.size()));
    uint64_t last_queue = 0, last_live = 0;
    for (const LogEntry& e : entries) {
      uint64_t& last = e.code == mg::kErrHandleLive ? last_live : last_queue;
      if (e.index < index || e.index <= last)
        throw Fail(format("round %u: log holds%s, out of event order within its kind", round,
                          log_text(entries).c_str()));
      last = e.index;
    }
  }

  // FRAMING entries
  for (unsigned round = 0; round < 4; ++round) {
    env.wait_events_sent();
    env.run(100);
    size_t index = env.model.events_seen();
    unsigned handle = unsigned(env.rng() & 0xFFFF), gen = unsigned(env.rng() & 0xFF);
    unsigned cls = unsigned(env.rng() % 3), session = unsigned(env.rng() % 8), date = unsigned(env.rng() & 0xFFFF);
    Event shown = Event::order(mg::kInsert, handle, gen, cls, env.rng(), session, date);
    if (round % 2 == 0) {
      env.send_beat(shown.beat0, true);
    } else {
      env.send_beat(shown.beat0, false);
      env.send_beat(shown.beat1, false);
      env.send_beat(env.rng(), false);
      env.send_beat(env.rng(), true);
    }
    env.send(Event::raw(mg::kSnapEnd));
    env.wait_events_sent();
    env.run(120);
    std::vector<LogEntry> entries = read_log(env);
    if (entries.size() != 2 || entries[0].index != index || entries[0].code != mg::kErrFraming ||
        entries[1].index != index + 1)
      throw Fail(format("framing round %u: log holds%s, expected FRAMING ev#%zu and SNAP_MISPLACED ev#%zu", round,
                        log_text(entries).c_str(), index, index + 1));
    const LogEntry& e = entries[0];
    bool fields = MG_GTD_ERRLOG_OPCODE(e.info) == shown.opcode() && MG_GTD_ERRLOG_CLASS(e.info) == shown.cls() &&
                  MG_GTD_ERRLOG_SESSION(e.info) == shown.session() && MG_GTD_ERRLOG_GEN(e.info) == shown.gen() &&
                  MG_GTD_ERRLOG_DATE(e.order) == shown.date() && MG_GTD_ERRLOG_HANDLE(e.order) == shown.handle();
    if (!fields)
      throw Fail(format("framing round %u: entry 0x%08x 0x%08x does not copy the dropped beat %016" PRIx64, round,
                        e.info, e.order, shown.beat0));
  }
  env.final_checks();
}

// Two error log entries found in one cycle go in event order. On an idle
// block a HANDLE_LIVE entry is written at t + 20 and one decided at the
// head of the skid queue at t + 15, so an event rejected there whose last
// beat comes 5 cycles after a refused INSERT meets it in the same cycle,
// and the INSERT's entry is written first. With a full log a pop whose
// access cycle is t + 20 leaves the slot to the INSERT, and one a cycle
// later to the other event.
void test_errlog_same_cycle(Env& env) {
  const unsigned today = 900;
  start(env, 0, today);
  env.set_event_gap(2, 2);
  std::vector<unsigned> live;
  for (unsigned k = 0; k < 4; ++k) {
    live.push_back(600 + k);
    insert_time(env, 600 + k, safe_tick(env) + 4000 + env.rng() % 100);
  }
  env.send(Event::close(6));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  const uint64_t early = uint64_t(env.model.params().log_early);
  const uint64_t live_early = uint64_t(env.model.params().live_log_early);

  unsigned round = 0;
  auto refused = [&] {
    unsigned h = live[round % live.size()];
    unsigned gen = (env.book.find(h)->gen + 1 + env.rng() % 250) & 0xFF;
    return Event::time_order(mg::kInsert, h, gen, expiry_in(env, safe_tick(env) + 5000));
  };
  auto younger = [&](unsigned& code) {
    unsigned h = 700 + round;
    switch (round % 4) {
      case 0: code = mg::kErrOpcode; return Event::raw(10 + env.rng() % 6);
      case 1: code = mg::kErrClass; return Event::order(mg::kInsert, h, 1, 3, 0, 0, 0);
      case 2: code = mg::kErrSessionClosed; return Event::day_order(mg::kInsert, h, 1, 6);
      default: code = mg::kErrDateRange; return Event::gtd_order(mg::kInsert, h, 1, today + 40);
    }
  };

  // The refused INSERT and the younger event lag cycles apart
  auto send_pair = [&](uint64_t lag, const std::string& name) {
    env.wait_events_sent();
    env.run(100);
    uint64_t queued = env.cycle();
    uint64_t index = env.model.events_seen();
    unsigned code = 0;
    env.send(refused());
    env.run(lag);
    env.send(younger(code));
    env.wait_events_sent();
    const mg::EventRecord& first = env.model.record(index);
    const mg::EventRecord& second = env.model.record(index + 1);
    if (first.cycle != queued + 2 || second.cycle != queued + 2 + lag)
      throw Fail(format("%s: last beats at cycles %" PRIu64 " and %" PRIu64 ", the test placed them at %" PRIu64
                        " and %" PRIu64,
                        name.c_str(), first.cycle, second.cycle, queued + 2, queued + 2 + lag));
    expect_outcome(env, index, mg::kRejected, mg::kErrHandleLive, name + ", INSERT on a live handle");
    expect_outcome(env, index + 1, mg::kRejected, code, name + ", younger event");
    ++round;
    return index;
  };

  // Empty log
  std::vector<uint64_t> lags = {3, 4, 5, 5, 5, 6, 7};
  std::shuffle(lags.begin(), lags.end(), env.rng);
  for (uint64_t lag : lags) {
    std::string name = format("empty log, lag %" PRIu64, lag);
    uint64_t index = send_pair(lag, name);
    env.run(120);
    std::vector<LogEntry> entries = read_log(env);
    uint64_t want_first = lag + early < live_early ? index + 1 : index;
    if (entries.size() != 2 || entries[0].index != want_first)
      throw Fail(format("%s: log holds%s, expected ev#%" PRIu64 " first", name.c_str(), log_text(entries).c_str(),
                        want_first));
  }

  // Full log, pop in the cycle of the tie or the one after
  std::vector<uint64_t> setups = {live_early - 1, live_early, live_early - 1, live_early};
  std::shuffle(setups.begin(), setups.end(), env.rng);
  for (uint64_t k : setups) {
    std::string name = format("full log, pop set up at t+%" PRIu64, k);
    for (unsigned n = 0; n < 16; ++n) env.send(Event::raw(0x100ull * n));
    env.wait_events_sent();
    env.run(100);
    expect_reg(env, MG_GTD_ERRLOG_LEVEL, 16, (name + ", ERRLOG_LEVEL before the pair").c_str());
    uint32_t lost_before = env.read(MG_GTD_CNT_ERRLOG_LOST);
    uint64_t index = send_pair(live_early - early, name);
    uint64_t setup = env.model.record(index).cycle + k;
    if (env.cycle() > setup) throw Fail(name + ": the pop cannot be set up in time");
    env.run(setup - env.cycle());
    env.write(MG_GTD_ERRLOG_POP, 1);
    if (env.apb_access_cycle() != setup + 1) throw Fail(name + ": the pop was not set up where the test put it");
    env.run(120);
    uint32_t lost = env.read(MG_GTD_CNT_ERRLOG_LOST);
    mg::Counter lost_expect = env.model.errlog_lost(env.apb_access_cycle());
    if (!lost_expect.contains(lost) || lost - lost_before != 1)
      throw Fail(format("%s: CNT_ERRLOG_LOST rose by %u, model expects %s in all", name.c_str(), lost - lost_before,
                        lost_expect.text().c_str()));
    std::vector<LogEntry> entries = read_log(env);
    uint64_t kept = k < live_early ? index : index + 1;
    if (entries.size() != 16 || entries.back().index != kept)
      throw Fail(format("%s: log ends with%s, expected ev#%" PRIu64 " kept", name.c_str(),
                        log_text({entries.end() - std::min<size_t>(entries.size(), 2), entries.end()}).c_str(), kept));
  }
  env.final_checks();
}

}  // namespace tb
