#include "tb_steps.h"
#include "tb_tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <numeric>

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

constexpr uint64_t kHorizon = 1ull << 26;

// helpers

void start(Env& env, uint64_t ns_per_cycle, unsigned date = 0) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  if (date) env.write_date(date);
  env.enable();
}

// Time stands still through initialization so cur starts at the given tick
void start_at(Env& env, uint64_t tick, uint64_t ns_per_cycle, unsigned date = 0) {
  env.jump_time(tick * kNsPerTick + 1);
  start(env, 0, date);
  env.set_time_rate(ns_per_cycle);
}

// First tick the model can promise is ahead of cur for an event sent now
void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
}

void expect_reg(Env& env, uint32_t addr, uint32_t value, const char* what) {
  uint32_t got = env.read(addr);
  if (got != value) throw Fail(format("%s reads 0x%x, expected 0x%x", what, got, value));
}

void sync_cur(Env& env) {
  uint32_t status;
  int polls = 0;
  do {
    env.run(32);
    status = env.read(MG_GTD_STATUS);
    if (++polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
  } while (status & MG_GTD_STATUS_CATCHING_UP);
  env.read_cur_tick();
}

// Requests seen per tick, for ordering and latency checks
struct RequestLog {
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
  }
};

void run_mix(Env& env, uint64_t cycles, const std::function<void(uint64_t)>& each_chunk = nullptr) {
  env.traffic(true);
  // Drain often enough that the 16-entry log never overflows
  uint64_t chunk = 500;
  for (uint64_t done = 0, n = 0; done < cycles; done += chunk, ++n) {
    env.run(chunk);
    if (each_chunk) each_chunk(n);
    env.drain_errlog();
  }
  env.traffic(false);
}

TrafficMix order_mix() {
  TrafficMix mix;
  mix.insert = 40;
  mix.cancel = 15;
  mix.fill = 10;
  mix.amend = 20;
  mix.close = 1;
  mix.roll = 2;
  mix.stale = 2;
  mix.ahead_min = 2;
  mix.ahead_max = 300;
  mix.resting_target = 600;
  return mix;
}

// tests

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
  sync_cur(env);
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

void mix_common(Env& env, Grant grant, ReplyTiming timing, uint64_t cycles, TrafficMix mix, bool withhold = false) {
  start(env, 4000 + env.rng() % 6000);
  env.mix = mix;
  env.book.timing = timing;
  env.set_grant(grant, 0.3);
  env.set_event_gap(2, 6);
  run_mix(env, cycles, [&](uint64_t chunk) {
    if (withhold) env.set_grant(chunk % 12 >= 8 ? Grant::kOff : Grant::kRandom, 0.5);
  });
  env.set_grant(Grant::kAlways);
  // Let every waiting CLOSE reach its close tick
  uint64_t last = env.model.last_close_tick();
  if (last >= env.now_tick()) {
    env.wait_events_sent();
    uint64_t at = env.jump_time((last + 1) * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
  }
  env.final_checks();
  env.info(format("requests %" PRIu64 " accepts %" PRIu64 " stale-rejects %" PRIu64 " events %" PRIu64,
                  env.requests_sent, env.accepts, env.stale_rejects, env.model.events_seen()));
}

void test_mix_basic(Env& env) { mix_common(env, Grant::kAlways, {4, 4, false}, 120000, order_mix()); }

void test_mix_half(Env& env) { mix_common(env, Grant::kHalf, {1, 56, false}, 120000, order_mix()); }

void test_mix_random(Env& env) { mix_common(env, Grant::kRandom, {1, 200, true}, 120000, order_mix()); }

void test_mix_withhold(Env& env) { mix_common(env, Grant::kRandom, {2, 40, true}, 120000, order_mix(), true); }

TrafficMix session_mix() {
  TrafficMix mix = order_mix();
  mix.time = 30;
  mix.day = 40;
  mix.gtd = 30;
  mix.close = 4;
  mix.roll = 6;
  return mix;
}

void test_mix_sessions(Env& env) { mix_common(env, Grant::kHalf, {1, 30, true}, 120000, session_mix()); }

// Half the CLOSE events close up to 300 ticks ahead and wait for that tick
void test_mix_close_ticks(Env& env) {
  TrafficMix mix = session_mix();
  mix.close_ahead = 50;
  mix_common(env, Grant::kRandom, {1, 40, true}, 120000, mix);
}

void test_mix_errors(Env& env) {
  TrafficMix mix = order_mix();
  mix.bad = 3;
  mix.stale = 6;
  mix_common(env, Grant::kRandom, {1, 60, true}, 100000, mix);
}

void test_reset_traffic(Env& env) {
  start(env, 5000);
  env.mix = order_mix();
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.6);
  env.traffic(true);
  env.run(30000 + env.rng() % 5000);
  env.reset_dut(3);
  env.run(2000);
  env.traffic(false);
  env.reset_dut(5);
  env.wait_ready();
  env.enable();
  run_mix(env, 30000);
  env.final_checks();
}

void test_race_cancel(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 2, false};
  unsigned handle = 3000;
  struct Scenario {
    const char* name;
    int offset;
    unsigned opcode;
    bool hold_grant;
    unsigned release_after;
    unsigned latency;
  };
  std::vector<Scenario> scenarios;
  for (int offset = -160; offset <= 120; offset += 8) scenarios.push_back({"pop", offset, mg::kCancel, false, 0, 2});
  for (int offset = -100; offset <= 100; offset += 20) scenarios.push_back({"pop", offset, mg::kFill, false, 0, 30});
  for (int offset = -100; offset <= 100; offset += 20) scenarios.push_back({"pop", offset, mg::kAmend, false, 0, 2});
  for (unsigned release : {0u, 1u, 2u, 4u, 8u, 30u, 60u, 200u})
    for (unsigned opcode : {unsigned(mg::kCancel), unsigned(mg::kAmend)})
      scenarios.push_back({"waiting", 150, opcode, true, release, 100});
  for (unsigned latency : {1u, 3u, 10u, 60u, 150u}) scenarios.push_back({"sent", 150, mg::kCancel, true, 1, latency});

  // Counters are checked per scenario, because a range over the whole test
  // lets a wrong outcome hide behind an undecided one
  uint32_t events_before = env.read(MG_GTD_CNT_EVENTS), stale_before = env.read(MG_GTD_CNT_STALE);
  mg::CounterView view_before = env.model.counters();
  for (const auto& s : scenarios) {
    unsigned h = handle++;
    env.book.timing = {s.latency, s.latency, false};
    uint64_t tick = safe_tick(env) + 3;
    insert_time(env, h, tick);
    env.wait_events_sent();
    if (s.hold_grant) env.set_grant(Grant::kOff);
    uint64_t edge = env.model.timeline().crossing(tick);
    while (edge == mg::kNever) {
      env.run(50);
      edge = env.model.timeline().crossing(tick);
    }
    uint64_t at = uint64_t(int64_t(edge) + s.offset);
    if (at > env.cycle()) env.run(at - env.cycle());
    if (s.hold_grant) env.read_cur_tick();
    if (env.book.find(h)) {
      if (s.opcode == mg::kAmend) {
        BookOrder order;
        order.cls = mg::kTime;
        order.expiry = expiry_in(env, safe_tick(env) + 4);
        env.send(env.book.amend(h, order));
      } else {
        env.send(env.book.cancel(h, s.opcode == mg::kFill, env.cycle()));
      }
    } else {
      env.send(Event::remove(s.opcode == mg::kFill ? mg::kFill : mg::kCancel, h, 1));
    }
    env.wait_events_sent();
    if (s.hold_grant) {
      env.run(s.release_after);
      env.set_grant(Grant::kAlways);
    }
    env.run(1500);
    uint32_t events = env.read(MG_GTD_CNT_EVENTS), stale = env.read(MG_GTD_CNT_STALE);
    mg::CounterView view = env.model.counters();
    auto within = [](uint64_t delta, const mg::Counter& now, const mg::Counter& before) {
      return delta >= now.lo - before.lo && delta <= now.hi - before.hi;
    };
    if (!within(events - events_before, view.events, view_before.events) ||
        !within(stale - stale_before, view.stale, view_before.stale))
      throw Fail(format("%s %s at offset %d (h=%u): CNT_EVENTS +%u CNT_STALE +%u, model expects +%" PRIu64 "..%" PRIu64
                        " and +%" PRIu64 "..%" PRIu64,
                        s.name, mg::opcode_name(s.opcode), s.offset, h, events - events_before, stale - stale_before,
                        view.events.lo - view_before.events.lo, view.events.hi - view_before.events.hi,
                        view.stale.lo - view_before.stale.lo, view.stale.hi - view_before.stale.hi));
    events_before = env.read(MG_GTD_CNT_EVENTS);
    stale_before = env.read(MG_GTD_CNT_STALE);
    view_before = env.model.counters();
  }
  env.book.timing = {2, 2, false};
  env.final_checks();
  mg::CounterView view = env.model.counters();
  env.info(format("dropped %s stale %s", view.dropped.text().c_str(), view.stale.text().c_str()));
}

void test_amend_cascade(Env& env) {
  const uint64_t hyper = 1ull << 20;
  uint64_t boundary = 3 * hyper;
  start_at(env, boundary - 400, 10000);
  std::vector<unsigned> far;
  for (unsigned h = 0; h < 1500; ++h) {
    insert_time(env, h, boundary + 1000 + env.rng() % 30000);
    far.push_back(h);
  }
  for (unsigned h = 1500; h < 1550; ++h) insert_time(env, h, boundary + 1 + env.rng() % 200);
  env.wait_events_sent();
  uint64_t edge = env.model.timeline().crossing(boundary);
  while (edge == mg::kNever) {
    env.run(100);
    edge = env.model.timeline().crossing(boundary);
  }
  if (edge + 20 > env.cycle()) env.run(edge + 20 - env.cycle());
  std::shuffle(far.begin(), far.end(), env.rng);
  for (unsigned i = 0; i < 100; ++i) {
    BookOrder order;
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, safe_tick(env) + 3 + env.rng() % 20);
    env.send(env.book.amend(far[i], order));
  }
  env.wait_events_sent();
  run_to_tick(env, boundary + 300);
  env.set_time_rate(0);
  env.jump_time((boundary + 32000) * kNsPerTick);
  env.settle_time();
  env.final_checks();
}

void step_test(Env& env, uint64_t slot, const char* name) {
  uint64_t start_tick = 7 * slot * 4 - 10;
  start_at(env, start_tick, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  uint64_t span = 2 * slot + 100;
  for (unsigned h = 0; h < 400; ++h) insert_time(env, h, cur + 1 + env.rng() % span);
  for (unsigned h = 400; h < 420; ++h) insert_time(env, h, cur + 1 + (h - 400) * slot / 8);
  env.wait_events_sent();
  env.run(200);
  uint64_t at = env.jump_time((cur + span) * kNsPerTick);
  env.settle_time();
  env.final_checks();
  env.info(format("%s stepped %" PRIu64 " ticks at cycle %" PRIu64, name, span, at));
}

void test_step_l1(Env& env) { step_test(env, 256, "level-1"); }
void test_step_l2(Env& env) { step_test(env, 16384, "level-2"); }

void horizon_test(Env& env, bool sparse) {
  start_at(env, 5000000, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  RequestLog log;
  log.attach(env);
  unsigned orders = sparse ? 300 : 0;
  for (unsigned h = 0; h < orders; ++h) insert_time(env, h, cur + 1 + env.rng() % (kHorizon - 1));
  if (sparse) insert_time(env, orders, cur + kHorizon - 1);
  env.wait_events_sent();
  env.run(200);
  uint64_t at = env.jump_time((cur + kHorizon) * kNsPerTick);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO), hi = env.read(MG_GTD_NOW_TICK_HI);
  if (((hi & 0xFFF) << 32 | lo) != cur + kHorizon)
    throw Fail(format("NOW_TICK %" PRIu64 " 70 cycles after a step to %" PRIu64, (hi & 0xFFF) << 32 | lo, cur + kHorizon));
  uint64_t done = 0;
  for (;;) {
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & MG_GTD_STATUS_CATCHING_UP)) {
      done = env.cycle();
      break;
    }
    env.run(62);
  }
  env.info(format("catch-up over the horizon, %s wheel: %" PRIu64 " cycles", sparse ? "sparse" : "empty", done - at));
  env.final_checks();
  if (log.seen.size() != orders + (sparse ? 1 : 0)) throw Fail(format("%zu requests after the step", log.seen.size()));
}

void test_horizon_empty(Env& env) { horizon_test(env, false); }
void test_horizon_sparse(Env& env) { horizon_test(env, true); }

void test_backward(Env& env) {
  start(env, 5000);
  uint64_t base = safe_tick(env) + 2;
  for (unsigned h = 0; h < 30; ++h) insert_time(env, h, base + h);
  run_to_tick(env, base + 40);
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  uint64_t back = cur - 1000;
  uint64_t at = env.jump_time(back * kNsPerTick + 5);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO);
  if (lo != uint32_t(back)) throw Fail(format("NOW_TICK_LO %" PRIu64 " after the backward step to %" PRIu64, lo, back));
  uint64_t still = env.read_cur_tick();
  if (still != cur) throw Fail(format("CUR_TICK moved from %" PRIu64 " to %" PRIu64 " on a backward step", cur, still));
  if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP) throw Fail("CATCHING_UP set after a backward step");
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, back + 1 + (h - 100) * 99);
  insert_time(env, 110, cur);
  for (unsigned h = 111; h < 120; ++h) insert_time(env, h, cur + 1 + (h - 111) * 3);
  env.wait_events_sent();
  env.set_time_rate(50000);
  run_to_tick(env, cur + 40);
  env.final_checks();
}

void test_close_roll(Env& env) {
  start(env, 5000, 7);
  for (unsigned h = 0; h < 5; ++h) env.send(env.book.insert_day(h, 1, env.cycle()));
  for (unsigned h = 5; h < 8; ++h) env.send(env.book.insert_gtd(h, 8, env.cycle()));
  env.send(env.book.insert_gtd(20, 9, env.cycle()));
  env.send(Event::close(1));
  env.send(Event::close(1));
  env.send(Event::day_order(mg::kInsert, 30, 1, 1));
  env.send(Event::roll(8, 1));
  for (unsigned h = 8; h < 11; ++h) env.send(env.book.insert_day(h, 1, env.cycle()));
  env.send(env.book.insert_gtd(11, 9, env.cycle()));
  env.send(Event::close(1));
  env.wait_events_sent();
  env.run(2000);
  env.final_checks();
  if (env.requests_sent != 11) throw Fail(format("%" PRIu64 " requests, expected 11", env.requests_sent));
}

void test_roll32(Env& env) {
  const unsigned first = 100;
  start(env, 5000, first);
  unsigned handle = 0;
  for (unsigned offset = 1; offset <= 32; ++offset)
    for (int k = 0; k < 3; ++k) env.send(env.book.insert_gtd(handle++, first + offset, env.cycle()));
  env.wait_events_sent();
  for (unsigned i = 0; i < 32; ++i) {
    unsigned bucket = i % 8;
    unsigned date = env.model.date();
    env.send(env.book.insert_gtd(handle++, date + 33, env.cycle()));
    env.send(Event::close(bucket));
    env.send(Event::roll(date + 1, bucket));
    env.send(env.book.insert_gtd(handle++, date + 33, env.cycle()));
    env.send(env.book.insert_day(handle++, bucket, env.cycle()));
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                   "the CLOSE lists to drain");
    env.run(100);
  }
  env.final_checks();
  if (env.model.date() != first + 32) throw Fail("DATE did not advance through 32 rolls");
}

void test_gtd_offsets(Env& env) {
  const unsigned first = 65530;
  start(env, 5000, first);
  unsigned handle = 0;
  for (unsigned offset = 0; offset <= 40; ++offset) env.send(env.book.insert_gtd(handle++, first + offset, env.cycle()));
  env.send(env.book.insert_gtd(handle++, first - 1, env.cycle()));
  env.send(env.book.insert_gtd(handle++, first + 32768, env.cycle()));
  env.send(Event::close(5));
  env.send(Event::roll((first + 1) & 0xFFFF, 5));
  env.send(Event::close(5));
  env.send(env.book.insert_gtd(handle++, first + 33, env.cycle()));
  env.wait_events_sent();
  env.run(1000);
  env.final_checks();
}

void test_roll_pool(Env& env) {
  start(env, 0);
  env.set_grant(Grant::kOff);
  unsigned handle = 0;
  for (int round = 0; round < 25; ++round) {
    for (int k = 0; k < 70; ++k) env.send(env.book.insert_day(handle++, 0, env.cycle()));
    env.send(Event::close(0));
    if (round < 24) env.send(Event::roll(env.model.date() + 1, 0));
    env.wait_events_sent();
  }
  env.send(Event::roll(env.model.date() + 1, 0));
  env.wait_events_sent();
  env.run(200);
  expect_reg(env, MG_GTD_POOL, 0, "POOL with 25 lists waiting");
  env.drain_errlog();
  env.set_grant(Grant::kAlways);
  env.quiesce();
  env.send(Event::roll(env.model.date() + 1, 0));
  env.wait_events_sent();
  env.final_checks();
}

void test_near_cur(Env& env) {
  start(env, 5000);
  unsigned handle = 5000;
  for (int offset = -120; offset <= 120; offset += 6) {
    uint64_t tick = safe_tick(env) + 2;
    uint64_t edge;
    while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
    uint64_t at = uint64_t(int64_t(edge) + offset - 2);
    if (at > env.cycle()) env.run(at - env.cycle());
    insert_time(env, handle++, tick);
    insert_time(env, handle++, tick + 1);
    env.wait_events_sent();
    env.run(300);
    if (offset % 30 == 0) env.drain_errlog();
  }
  env.final_checks();
}

void test_close_vs_tick(Env& env) {
  start(env, 5000);
  unsigned handle = 0;
  uint64_t base = safe_tick(env) + 4;
  for (unsigned t = 0; t < 40; ++t) {
    insert_time(env, handle++, base + t);
    insert_time(env, handle++, base + t);
  }
  for (unsigned b = 0; b < 8; ++b)
    for (int k = 0; k < 4; ++k) env.send(env.book.insert_day(handle++, b, env.cycle()));
  env.wait_events_sent();
  for (unsigned b = 0; b < 8; ++b) {
    uint64_t tick = base + 4 + b * 4;
    uint64_t edge;
    while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
    int offset = -60 + int(b) * 16;
    uint64_t at = uint64_t(int64_t(edge) + offset);
    if (at > env.cycle()) env.run(at - env.cycle());
    env.send(Event::close(b));
    env.wait_events_sent();
  }
  run_to_tick(env, base + 45);
  env.final_checks();
}

void test_dual(Env& env) {
  TrafficMix mix = order_mix();
  mix.bad = 2;
  mix_common(env, Grant::kRandom, {1, 50, true}, 60000, mix);
}

void test_dual_close_ticks(Env& env) {
  TrafficMix mix = session_mix();
  mix.bad = 2;
  mix.close_ahead = 50;
  mix_common(env, Grant::kRandom, {1, 50, true}, 60000, mix);
}

void test_close_timing(Env& env) {
  start(env, 0);
  std::vector<unsigned> handles(300);
  std::iota(handles.begin(), handles.end(), 0);
  std::shuffle(handles.begin(), handles.end(), env.rng);
  struct Timing {
    Grant grant;
    ReplyTiming reply;
  };
  const Timing timings[] = {{Grant::kAlways, {1, 1, false}}, {Grant::kHalf, {1, 56, true}},
                            {Grant::kRandom, {20, 200, true}}, {Grant::kRandom, {56, 56, false}}};
  std::vector<std::vector<unsigned>> orders;
  std::vector<unsigned> current;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { current.push_back(q.handle); };
  unsigned phase = 0;
  for (const auto& timing : timings) {
    unsigned bucket = phase++;
    for (unsigned h : handles) env.send(env.book.insert_day(h, bucket, env.cycle()));
    env.wait_events_sent();
    env.set_grant(timing.grant, 0.35);
    env.book.timing = timing.reply;
    current.clear();
    env.send(Event::close(bucket));
    env.quiesce();
    orders.push_back(current);
    env.send(Event::roll(env.model.date() + 1, bucket));
    env.set_grant(Grant::kAlways);
  }
  for (size_t i = 1; i < orders.size(); ++i)
    if (orders[i] != orders[0]) throw Fail(format("CLOSE drain order differs under timing %zu", i));
  if (orders[0] != handles) throw Fail("CLOSE drain order differs from insertion order");
  env.final_checks();
}

void test_perf_event_rate(Env& env) {
  start(env, 10000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 20, true};
  TrafficMix fill = order_mix();
  fill.insert = 100;
  fill.cancel = fill.fill = fill.amend = fill.close = fill.roll = fill.stale = 0;
  fill.time = 80;
  fill.day = 15;
  fill.gtd = 5;
  fill.ahead_max = 2000;
  fill.resting_target = 6000;
  env.mix = fill;
  env.traffic(true);
  env.run(12000);
  for (unsigned share : {0u, 25u, 50u, 100u}) {
    TrafficMix mix = fill;
    mix.amend = share;
    mix.insert = (100 - share) / 2;
    mix.cancel = (100 - share) / 4;
    mix.fill = (100 - share) - mix.insert - mix.cancel;
    mix.close = share < 100 ? 1 : 0;
    mix.roll = share < 100 ? 2 : 0;
    mix.resting_target = 6000;
    env.mix = mix;
    uint64_t cur_before = env.read_cur_tick();
    uint64_t events_before = env.model.events_seen();
    uint64_t requests_before = env.requests_sent;
    uint64_t cycle_before = env.cycle();
    env.run(24000);
    uint64_t cycles = env.cycle() - cycle_before;
    uint64_t events = env.model.events_seen() - events_before;
    uint64_t cur_after = env.read_cur_tick();
    env.metric(format("event_cycles_amend%u", share), double(cycles) / double(events), 2.02);
    env.info(format("amend %u%%: %" PRIu64 " events, %" PRIu64 " requests, %" PRIu64 " ticks processed", share, events,
                    env.requests_sent - requests_before, cur_after - cur_before));
    env.drain_errlog();
  }
  env.traffic(false);
  env.final_checks();
}

void test_perf_first_request(Env& env) {
  start(env, 2500);
  std::map<uint64_t, uint64_t> first;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (q.cls == mg::kTime && !first.count(q.key)) first[q.key] = cycle;
  };
  auto measure = [&](const char* name, bool busy) {
    uint64_t base = safe_tick(env) + 20;
    std::vector<uint64_t> ticks;
    for (uint64_t t = base; ticks.size() < 12; t += 3)
      if (t % 256) ticks.push_back(t);
    unsigned handle = busy ? 60000 : 50000;
    for (uint64_t t : ticks) insert_time(env, handle++, t);
    if (busy) {
      TrafficMix mix = order_mix();
      mix.amend = 0;
      mix.close = mix.roll = 0;
      mix.time = 100;
      mix.day = mix.gtd = 0;
      mix.ahead_min = 30;
      mix.ahead_max = 3000;
      // The measured orders sit above handle_count, out of reach of random cancels
      mix.handle_count = 40000;
      mix.resting_target = 4000;
      env.mix = mix;
      env.set_event_gap(2, 2);
      env.traffic(true);
    }
    run_to_tick(env, ticks.back() + 2);
    env.traffic(false);
    uint64_t worst = 0;
    for (uint64_t t : ticks) {
      auto it = first.find(uint32_t(t));
      if (it == first.end()) throw Fail(format("no request for tick %" PRIu64, t));
      uint64_t edge = env.model.timeline().crossing(t);
      worst = std::max(worst, it->second - edge);
    }
    env.metric(name, double(worst), 40);
  };
  measure("first_request_idle", false);
  measure("first_request_traffic", true);
  env.final_checks();
}

void test_perf_drain(Env& env) {
  start(env, 0);
  env.set_event_gap(2, 2);
  for (unsigned h = 0; h < 65536; ++h) {
    env.send(env.book.insert_day(h, 0, env.cycle()));
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  env.run(200);
  env.set_grant(Grant::kHalf);
  env.book.timing = {8, 56, false};
  uint64_t close_at = 0, last = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kClose) close_at = cycle;
  };
  env.on_request = [&](uint64_t cycle, const mg::Request&, uint32_t) { last = cycle; };
  env.send(Event::close(0));
  env.wait_events_sent();
  env.wait_until([&] { return env.requests_sent == 65536; }, 400000, "65,536 requests of the CLOSE");
  env.metric("close_drain_65536", double(last - close_at), 140000);
  env.final_checks();
}

// Rebuild helpers

// Two flipped bits are detected by SECDED but cannot be corrected
void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

uint64_t wait_fault(Env& env, uint64_t limit = 4000) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of a double-bit error", limit));
    env.run(8);
  }
  uint64_t seen = env.cycle();
  env.model.enter_fault(seen);
  uint64_t cur = env.read_cur_tick();
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x without FAULT", irq));
  uint32_t cause = env.read(MG_GTD_FAULT_INFO);
  if ((cause & 0xFF) != 1) throw Fail(format("FAULT_INFO = 0x%x, expected cause 1", cause));
  env.info(format("FAULT seen at cycle %" PRIu64 ", source %u, cur %" PRIu64, seen, (cause >> 8) & 3, cur));
  return seen;
}

// Double-bit error under a book event
uint64_t strike_order(Env& env, unsigned victim, const Event& event) {
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env);
}

uint64_t request_rebuild(Env& env) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t at = env.apb_access_cycle();
  env.model.rebuild_request(at);
  const uint32_t clearing = MG_GTD_STATUS_FAULT | MG_GTD_STATUS_CLEARING;
  uint32_t status = 0;
  for (int polls = 0; polls < 8 && (status & clearing) != clearing; ++polls) status = env.read(MG_GTD_STATUS);
  if ((status & clearing) != clearing)
    throw Fail(format("STATUS = 0x%x after REBUILD_REQ, expected FAULT and CLEARING", status));
  if (env.read(MG_GTD_CTRL) & MG_GTD_CTRL_REBUILD_REQ) throw Fail("CTRL.REBUILD_REQ reads 1");
  return at;
}

// STATUS is polled every 8 cycles so that the snapshot starts right away
uint64_t wait_rebuild_ready(Env& env, uint64_t limit = 120000) {
  uint64_t end = env.cycle() + limit;
  uint32_t status;
  int odd = 0;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    // Allow one poll between CLEARING falling and REBUILD_READY rising
    bool clearing = (status & MG_GTD_STATUS_CLEARING) && (status & MG_GTD_STATUS_FAULT);
    odd = clearing ? 0 : odd + 1;
    if (odd > 1) throw Fail(format("STATUS = 0x%x during clearing, expected FAULT and CLEARING", status));
    if (env.cycle() >= end) throw Fail(format("STATUS.REBUILD_READY not set within %" PRIu64 " cycles of clearing", limit));
    env.run(8);
  }
  uint64_t ready = env.cycle();
  if (status & (MG_GTD_STATUS_CLEARING | MG_GTD_STATUS_SNAPSHOT) || !(status & MG_GTD_STATUS_FAULT))
    throw Fail(format("STATUS = 0x%x with REBUILD_READY, expected FAULT without CLEARING or SNAPSHOT", status));
  env.model.rebuild_ready(ready);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_REBUILD_READY)) throw Fail(format("IRQ_STATUS = 0x%x without REBUILD_READY", irq));
  return ready;
}

// The book answers every request it has received before it takes the
// snapshot. live is called after each record to interleave other events.
void send_snapshot(Env& env, const std::function<void(size_t)>& live = nullptr) {
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  env.send(Event::raw(mg::kSnapBegin));
  auto orders = env.book.snapshot();
  for (size_t i = 0; i < orders.size(); ++i) {
    env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
    if (live) live(i);
  }
  env.send(Event::raw(mg::kSnapEnd));
}

uint64_t wait_recovered(Env& env, uint64_t limit = 400000) {
  env.wait_events_sent(limit);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
  return env.cycle();
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

// Full-size rebuild target
void test_rebuild(Env& env) {
  start(env, 5000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 4, false};
  uint64_t strike = safe_tick(env) + 800;
  for (unsigned h = 0; h < 65536; ++h) {
    uint64_t tick = h % 16 ? strike + 4000 + env.rng() % 60000 : strike + 20 + (h / 16) % 640;
    insert_time(env, h, tick);
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  run_to_tick(env, strike);

  const unsigned victim = 1;
  strike_order(env, victim, env.book.amend(victim, far_time(env, strike + 70000)));
  env.drain_errlog();
  uint64_t requested = request_rebuild(env);
  wait_rebuild_ready(env);
  uint64_t end_tick = 0, deferred = 0, last = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kSnapEnd) end_tick = env.model.timeline().max_tick_by(cycle);
  };
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (end_tick && q.key <= end_tick) {
      ++deferred;
      last = cycle;
    }
  };
  auto orders = env.book.snapshot();
  send_snapshot(env);
  wait_recovered(env);
  uint64_t expected = 0;
  for (const auto& entry : orders) expected += mg::tick_of_expiry(entry.second.expiry) <= end_tick;
  env.wait_until([&] { return deferred == expected; }, 200000, format("%" PRIu64 " deferred requests", expected));
  env.metric("rebuild_cycles", double(last - requested), 300000);
  env.info(format("%zu snapshot records, %" PRIu64 " deferred requests, %" PRIu64 " overdue", orders.size(), expected,
                  env.model.overdue_sent()));
  env.final_checks();
}

// Due lists waiting at the fault
void test_rebuild_due(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  uint64_t base = safe_tick(env) + 20;
  const unsigned bucket = 2;
  std::vector<std::pair<uint64_t, unsigned>> timed;
  std::vector<unsigned> day;
  unsigned handle = 0;
  for (unsigned i = 0; i < 72; ++i) {
    if (i % 6 == 5) {
      env.send(env.book.insert_day(handle, bucket, env.cycle()));
      day.push_back(handle++);
      continue;
    }
    uint64_t tick = base + env.rng() % 6;
    insert_time(env, handle, tick);
    timed.push_back({tick, handle++});
  }
  for (unsigned h = 200; h < 220; ++h) insert_time(env, h, base + 5000 + h);
  env.wait_events_sent();

  // Order without the fault
  std::stable_sort(timed.begin(), timed.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  std::vector<unsigned> expected;
  for (const auto& t : timed)
    if (t.first <= base + 2) expected.push_back(t.second);
  expected.insert(expected.end(), day.begin(), day.end());
  for (const auto& t : timed)
    if (t.first > base + 2) expected.push_back(t.second);

  env.set_grant(Grant::kOff);
  run_to_tick(env, base + 2);
  uint64_t edge = env.model.timeline().crossing(base + 2);
  if (edge + 70 > env.cycle()) env.run(edge + 70 - env.cycle());
  if (env.read_cur_tick() != base + 2) throw Fail(format("cur has not reached tick %" PRIu64 " 70 cycles after its edge", base + 2));
  env.send(Event::close(bucket));
  env.wait_events_sent();
  run_to_tick(env, base + 5);
  env.run(100);
  if (env.requests_sent) throw Fail("a request was granted while the grant was low");

  strike_order(env, 205, env.book.cancel(205, false, env.cycle()));
  env.set_grant(Grant::kAlways);
  env.run(100);
  uint64_t held = env.requests_sent;
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  run_to_tick(env, base + 8);
  env.final_checks();

  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  if (seen != expected) {
    size_t at = 0;
    while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
    throw Fail(format("request %zu of %zu is h=%d, the order without the fault gives h=%d", at, expected.size(),
                      at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
  }
  env.info(format("%zu requests, %" PRIu64 " granted in FAULT, %" PRIu64 " overdue", seen.size(), held,
                  env.model.overdue_sent()));
}

// Fault during a level-1 cascade
void test_rebuild_cascade(Env& env) {
  const uint64_t page = 256;
  uint64_t boundary = 5 * 16384 + 7 * page;
  start_at(env, boundary - 150, 2000);
  std::vector<unsigned> handles;
  for (unsigned h = 0; h < 3000; ++h) {
    insert_time(env, h, boundary + (h % 10 ? env.rng() % page : 0));
    handles.push_back(h);
  }
  env.wait_events_sent();
  std::vector<uint64_t> links(handles.size());
  for (unsigned h : handles) links[h] = env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h);
  uint64_t edge;
  while ((edge = env.model.timeline().crossing(boundary)) == mg::kNever) env.run(100);
  if (edge > env.cycle()) env.run(edge - env.cycle());
  env.run(200);

  // Orders leave the slot in insertion order, so the head is where a run of
  // orders with unchanged links starts. An order a little behind it is hit,
  // which becomes the head before the cascade gets there.
  auto moved = [&]() {
    size_t count = 0;
    for (unsigned h : handles) count += (env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h)) != links[h];
    return count;
  };
  auto still = [&](size_t i) {
    unsigned h = handles[i];
    return (env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h)) == links[h];
  };
  size_t head = 0, run = 0;
  while (run < 16 && head + run < handles.size()) {
    if (still(head + run)) {
      ++run;
    } else {
      head += run + 1;
      run = 0;
    }
  }
  if (head == 0 || head + 100 >= handles.size())
    throw Fail(format("%zu of %zu orders moved 200 cycles after the page edge, no cascade in progress", head, handles.size()));
  unsigned victim = handles[head + 60];
  corrupt(env, Ram::kInfo, victim);
  wait_fault(env, 8000);
  size_t done = moved();
  env.info(format("double-bit error in h=%u, %zu of %zu orders moved at the fault", victim, done, handles.size()));
  if (done == 0 || done == handles.size()) throw Fail("the fault did not strike during the cascade");
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  run_to_tick(env, boundary + page + 4);
  env.final_checks();
  env.info(format("%" PRIu64 " overdue requests", env.model.overdue_sent()));
}

// Fault while a CLOSE list drains
void test_rebuild_drain(Env& env) {
  start(env, 5000);
  env.book.timing = {8, 30, true};
  env.set_event_gap(2, 2);
  const unsigned bucket = 4;
  for (unsigned h = 0; h < 2000; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.wait_events_sent();
  uint64_t base = safe_tick(env) + 60;
  for (unsigned h = 2000; h < 2100; ++h) insert_time(env, h, base + h % 4);
  for (unsigned h = 3000; h < 3010; ++h) insert_time(env, h, base + 6000);
  env.wait_events_sent();
  env.set_grant(Grant::kHalf);
  env.send(Event::close(bucket));
  env.wait_until([&] { return env.requests_sent >= 600; }, 100000, "600 requests of the CLOSE");

  strike_order(env, 3005, env.book.cancel(3005, false, env.cycle()));
  uint64_t before = env.requests_sent;
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  run_to_tick(env, base + 8);
  env.final_checks();
  env.info(format("%" PRIu64 " requests before the fault, %" PRIu64 " after, %" PRIu64 " overdue", before,
                  env.requests_sent - before, env.model.overdue_sent()));
}

// Fault in the level-0 slot of the tick being processed
void test_rebuild_slot(Env& env) {
  start(env, 5000);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  uint64_t target = cur + 12;
  if (target >> 8 != cur >> 8) target = (target | 255) + 12;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, target - 1 + h % 3);
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, target + 5000);
  env.wait_events_sent();
  run_to_tick(env, target - 4);
  sync_cur(env);
  if (env.model.cur_lo() >> 8 != target >> 8) throw Fail("cur left the page of the target tick");
  corrupt(env, Ram::kSlots, unsigned(target & 255));
  wait_fault(env, 8 * 200 * 5);
  uint64_t stuck = env.read_cur_tick();
  uint64_t overdue = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { overdue += q.overdue; };

  // If cur took the target tick, its list never reached the due queue, so
  // each of its orders must come back as overdue.
  uint64_t lost = 0;
  for (unsigned h = 0; h < 40; ++h) lost += stuck >= target && h % 3 == 1;
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  run_to_tick(env, target + 4);
  env.final_checks();
  env.info(format("cur %" PRIu64 " at the fault, target tick %" PRIu64 ", %" PRIu64 " overdue requests", stuck, target,
                  overdue));
  if (overdue != lost) throw Fail(format("%" PRIu64 " overdue requests, the lost tick held %" PRIu64, overdue, lost));
}

// GTD orders for today across a rebuild
void test_rebuild_gtd_today(Env& env) {
  const unsigned first = 100, today = first + 1, bucket = 3, other = 5;
  start(env, 5000, first);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  // Book before the ROLL
  std::vector<unsigned> gtd_today, gtd_next, day_after;
  for (unsigned h = 0; h < 6; ++h) {
    env.send(env.book.insert_gtd(h, today, env.cycle()));
    gtd_today.push_back(h);
  }
  for (unsigned h = 10; h < 12; ++h) {
    env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
    gtd_next.push_back(h);
  }
  for (unsigned h = 12; h < 14; ++h) env.send(env.book.insert_gtd(h, today + 4, env.cycle()));
  for (unsigned h = 20; h < 22; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.send(Event::close(bucket));
  env.send(Event::roll(today, bucket));

  // DAY orders behind the rolled GTD orders
  for (unsigned h = 30; h < 36; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    day_after.push_back(h);
  }
  for (unsigned h = 40; h < 42; ++h) env.send(env.book.insert_day(h, other, env.cycle()));
  env.wait_events_sent();
  env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                 "the first CLOSE to drain");
  env.run(200);
  env.drain_errlog();
  if (env.model.date() != today || !env.model.bucket_open(bucket)) throw Fail("the ROLL did not take effect");

  strike_order(env, 40, env.book.cancel(40, false, env.cycle()));
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  env.run(200);

  // A DATE_RANGE reject here means the record was lost
  try {
    env.drain_errlog();
  } catch (const mg::Mismatch& e) {
    throw Fail(format("snapshot record rejected, GTD orders for today (d=%u) lost in the rebuild: %s", today, e.what()));
  }

  // Order without the fault
  log.seen.clear();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                 "the CLOSE after the rebuild to drain");
  env.send(Event::roll(today + 1, bucket));
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                 "the CLOSE after the second ROLL to drain");
  env.run(200);
  env.final_checks();

  std::vector<unsigned> expected = gtd_today;
  expected.insert(expected.end(), day_after.begin(), day_after.end());
  expected.insert(expected.end(), gtd_next.begin(), gtd_next.end());
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  if (seen != expected) {
    size_t at = 0;
    while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
    throw Fail(format("request %zu of %zu after the rebuild is h=%d, the order without the fault gives h=%d", at,
                      expected.size(), at < seen.size() ? int(seen[at]) : -1,
                      at < expected.size() ? int(expected[at]) : -1));
  }
}

// Ticks deferred through the rebuild
void test_rebuild_tick(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 20, true};
  RequestLog log;
  log.attach(env);
  uint64_t base = safe_tick(env) + 20;
  for (unsigned h = 0; h < 600; ++h) insert_time(env, h, base + 10 + env.rng() % 480);
  for (unsigned h = 1000; h < 1200; ++h) insert_time(env, h, base + 4000 + env.rng() % 1000);
  env.wait_events_sent();
  run_to_tick(env, base);
  strike_order(env, 1100, env.book.cancel(1100, false, env.cycle()));
  uint64_t cur = env.read_cur_tick();
  env.drain_errlog();
  uint64_t requests = env.requests_sent;

  request_rebuild(env);
  env.run(20000);
  uint64_t from = env.model.timeline().ns_at(env.committed_cycle());
  env.jump_time(from + 50 * kNsPerTick);
  env.settle_time();
  env.read_cur_tick();
  wait_rebuild_ready(env);
  env.set_event_gap(2, 40);
  uint64_t begin_tick = env.now_tick();
  send_snapshot(env);
  env.run(4000);
  uint32_t status = env.read(MG_GTD_STATUS);
  uint32_t expect = MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT | MG_GTD_STATUS_CATCHING_UP;
  if ((status & expect) != expect) throw Fail(format("STATUS = 0x%x during the snapshot, expected 0x%x set", status, expect));
  env.read_cur_tick();
  wait_recovered(env);
  uint64_t end_tick = env.now_tick();
  if (end_tick < begin_tick + 5) throw Fail("time did not advance during the snapshot");
  env.set_event_gap(2, 2);
  run_to_tick(env, base + 500);
  env.final_checks();
  std::vector<bool> seen(600);
  uint32_t last_key = 0;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    if (q.key < last_key) throw Fail(format("request for tick %u after tick %u", q.key, last_key));
    if (q.handle >= 600 || seen[q.handle]) throw Fail(format("unexpected or repeated request for h=%u", q.handle));
    seen[q.handle] = true;
    last_key = q.key;
  }
  if (log.seen.size() != 600) throw Fail(format("%zu of 600 orders requested", log.seen.size()));
  env.info(format("cur %" PRIu64 " held through clearing and snapshot, time at tick %" PRIu64 " at SNAP_END, %" PRIu64
                  " requests after it",
                  cur, end_tick, env.requests_sent - requests));
}

// Event rules during the rebuild
void test_rebuild_events(Env& env) {
  start(env, 5000, 10);
  env.set_event_gap(2, 6);
  uint64_t base = safe_tick(env) + 2000;
  for (unsigned h = 0; h < 200; ++h) insert_time(env, h, base + env.rng() % 500);
  for (unsigned h = 200; h < 230; ++h) env.send(env.book.insert_day(h, 1, env.cycle()));
  for (unsigned h = 230; h < 250; ++h) env.send(env.book.insert_gtd(h, 13, env.cycle()));
  env.wait_events_sent();
  uint64_t fault_at = strike_order(env, 7, env.book.cancel(7, false, env.cycle()));

  // These are built without the book, because the book would apply them and
  // then rest something other than what the block holds.
  unsigned fresh = 9000;
  auto live = [&]() {
    const BookOrder* order = env.book.find(20);
    env.send(Event::time_order(mg::kInsert, fresh++, 1, expiry_in(env, base + 100)));
    env.send(Event::remove(mg::kCancel, 20, order->gen));
    env.send(Event::remove(mg::kFill, 21, env.book.find(21)->gen));
    env.send(Event::time_order(mg::kAmend, 22, env.book.find(22)->gen, expiry_in(env, base + 300)));
    env.send(Event::close(3));
    env.send(Event::roll(11, 3));
  };
  auto misplaced_order = [&]() { env.send(env.book.snapshot_record(23, *env.book.find(23))); };
  auto settle = [&]() {
    while (env.events_queued()) {
      env.run(100);
      env.drain_errlog();
    }
    env.run(100);
    env.drain_errlog();
  };

  live();
  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  env.send(Event::raw(mg::kSnapBegin));
  settle();
  request_rebuild(env);
  live();
  env.send(Event::raw(mg::kSnapBegin));
  misplaced_order();
  settle();
  wait_rebuild_ready(env);
  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  settle();
  uint64_t end_at = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kSnapEnd && r.possible == mg::kEffect) end_at = cycle;
  };
  send_snapshot(env, [&](size_t i) {
    if (i % 40 == 39) live();
  });
  settle();
  wait_recovered(env);
  if (!end_at) throw Fail("SNAP_END did not take effect");

  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  env.send(Event::raw(mg::kSnapBegin));
  insert_time(env, 9999, safe_tick(env) + 30);
  settle();
  // CLOSE and ROLL keep their own checks in FAULT
  unsigned closes = 0, rolls = 0;
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const mg::EventRecord& r = env.model.record(i);
    if (r.cycle <= fault_at || r.cycle > end_at) continue;
    unsigned op = r.event.opcode();
    if (op == mg::kClose || op == mg::kRoll) {
      if (r.possible == mg::kEffect) ++(op == mg::kClose ? closes : rolls);
      else if (!(r.possible == mg::kRejected && r.logged && r.code != mg::kErrRecovering))
        throw Fail(format("ev#%" PRIu64 " %s in FAULT neither took effect nor was logged", i, r.event.text().c_str()));
      continue;
    }
    unsigned want = op <= mg::kAmend ? mg::kErrRecovering : mg::kErrSnapMisplaced;
    bool snapshot = op >= mg::kSnapBegin && r.possible == mg::kEffect;
    if (!snapshot && !(r.possible == mg::kRejected && r.logged && r.code == want))
      throw Fail(format("ev#%" PRIu64 " %s was not logged as %s", i, r.event.text().c_str(), mg::error_name(want)));
  }
  if (closes < 2 || !rolls) throw Fail(format("%u CLOSE and %u ROLL took effect in FAULT, expected 2 and 1", closes, rolls));
  run_to_tick(env, safe_tick(env) + 40);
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


// The request for the first amended order is held with TVALID high while the
// book amends it to a tick that comes due before the accept.
void test_amend_repop(Env& env) {
  start(env, 20000);
  std::map<unsigned, std::vector<std::pair<uint64_t, uint32_t>>> requests;
  std::map<unsigned, std::vector<uint32_t>> replies;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) { requests[q.handle].push_back({cycle, q.key}); };
  env.on_reply = [&](uint64_t, uint32_t data) { replies[(data >> 8) & 0xFFFF].push_back(data); };
  struct Scenario {
    unsigned release_after;
    unsigned latency;
    uint64_t ahead;
    bool due;
  };
  const Scenario scenarios[] = {{0, 700, 0, true},   {2, 700, 0, true},   {10, 700, 1, true}, {40, 700, 0, true},
                                {100, 700, 0, true}, {0, 20, 40, false}, {30, 20, 60, false}};
  unsigned handle = 7000;
  for (const auto& s : scenarios) {
    unsigned h = handle++;
    uint64_t tick = safe_tick(env) + 2;
    insert_time(env, h, tick);
    env.wait_events_sent();
    env.set_grant(Grant::kOff);
    env.wait_until([&] { return env.request_waiting(); }, 4000, "the first request to wait for a grant");
    env.book.timing = {s.latency, s.latency, false};
    BookOrder order;
    order.cls = mg::kTime;
    uint64_t moved = safe_tick(env) + s.ahead;
    order.expiry = expiry_in(env, moved);
    env.send(env.book.amend(h, order));
    env.wait_events_sent();
    env.run(s.release_after);
    env.set_grant(Grant::kAlways);
    if (s.due) {
      // Let cur pass the new tick while the accept is still on its way
      run_to_tick(env, moved + 1);
      env.read_cur_tick();
      if (!replies[h].empty()) throw Fail(format("h=%u: the accept came before cur passed tick %" PRIu64, h, moved));
    }
    env.run(s.latency + 1500);
    const auto& seen = requests[h];
    unsigned expect = s.due ? 2 : 1;
    if (seen.size() != expect)
      throw Fail(format("h=%u: %zu requests after an AMEND of a committed request, expected %u", h, seen.size(), expect));
    if (s.due && (seen[1].second != uint32_t(moved) || replies[h].size() != 2 || (replies[h][1] & MG_GTD_RSP_ACCEPT)))
      throw Fail(format("h=%u: second request is not a stale-rejected request for tick %" PRIu64, h, moved));
  }
  env.book.timing = {2, 2, false};
  env.final_checks();
}

void test_page_end_drain(Env& env) {
  struct Round {
    Grant grant;
    double probability;
    ReplyTiming timing;
    unsigned count;
  };
  const Round rounds[] = {{Grant::kHalf, 0.5, {56, 56, false}, 120}, {Grant::kRandom, 0.25, {20, 56, true}, 80},
                          {Grant::kRandom, 0.5, {1, 56, true}, 160}};
  uint64_t page = 4000;
  start_at(env, page * 256 - 200, 0);
  sync_cur(env);
  unsigned handle = 0;
  for (const auto& r : rounds) {
    uint64_t end = page * 256 - 1;
    for (unsigned k = 0; k < r.count; ++k) insert_time(env, handle++, end);
    for (unsigned k = 0; k < 6; ++k) insert_time(env, handle++, page * 256 + 255);
    for (uint64_t t = 0; t < 4; ++t)
      for (unsigned k = 0; k < 3; ++k) insert_time(env, handle++, page * 256 + t);
    env.wait_events_sent();
    env.run(200);
    env.set_grant(r.grant, r.probability);
    env.book.timing = r.timing;
    // 20 cycles a tick, so the drain of slot 255 overlaps the next page's cascade
    env.set_time_rate(50000);
    run_to_tick(env, page * 256 + 260);
    env.set_time_rate(0);
    env.set_grant(Grant::kAlways);
    env.quiesce();
    page += 3;
    uint64_t next = page * 256 - 200;
    uint64_t at = env.jump_time(next * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
    sync_cur(env);
  }
  env.final_checks();
  env.info(format("%" PRIu64 " requests around three page ends", env.requests_sent));
}

void test_skip_insert(Env& env) {
  start_at(env, 2000000 + 37, 0);
  sync_cur(env);
  unsigned handle = 0;

  // Inserts a few ticks ahead of cur while a forward step is taking effect
  for (int round = 0; round < 6; ++round) {
    uint64_t cur = env.model.cur_lo();
    insert_time(env, handle++, cur + 3000 + round * 7);
    env.wait_events_sent();
    env.run(100);
    uint64_t at = env.jump_time((cur + 600 + round * 50) * kNsPerTick + 1);
    uint64_t lead = 140 - round * 20;
    if (at > env.cycle() + lead) env.run(at - env.cycle() - lead);
    for (unsigned k = 0; k < 10; ++k) insert_time(env, handle++, cur + 2 + k * 3 + round);
    insert_time(env, handle++, cur + 255);
    insert_time(env, handle++, cur + 257);
    env.wait_events_sent();
    env.run(lead + 400);
    sync_cur(env);
    env.drain_errlog();
    env.set_time_rate(0);
    env.jump_time((env.model.cur_lo() + 3100) * kNsPerTick + 1);
    env.settle_time();
    sync_cur(env);
    env.drain_errlog();
  }

  // Inserts into the next page's empty level-1 slot as cur nears the page end
  env.set_time_rate(20000);
  for (int offset = -200; offset <= 40; offset += 12) {
    uint64_t cur = env.model.cur_hi(env.committed_cycle());
    uint64_t boundary = (cur / 256 + 1) * 256;
    if (boundary - cur < 4) boundary += 256;
    uint64_t edge;
    while ((edge = env.model.timeline().crossing(boundary)) == mg::kNever) env.run(20);
    uint64_t at = uint64_t(int64_t(edge) + offset);
    if (at > env.cycle()) env.run(at - env.cycle());
    uint64_t first = std::max(boundary + 1, safe_tick(env) + 1);
    for (unsigned k = 0; k < 3; ++k) insert_time(env, handle++, first + k);
    env.wait_events_sent();
    env.run(300);
    env.drain_errlog();
  }
  run_to_tick(env, env.now_tick() + 10);
  env.final_checks();
}

void test_reuse_after_accept(Env& env) {
  start(env, 20000);
  const unsigned latency = 300;
  env.book.timing = {latency, latency, false};
  uint64_t reply_cycle = 0, last_beat = 0;
  env.on_reply = [&](uint64_t cycle, uint32_t) { reply_cycle = cycle; };
  env.on_event = [&](uint64_t cycle, const mg::EventRecord&) { last_beat = cycle; };
  unsigned handle = 9000;
  for (int lag : {0, 0, 1, 2, 3, 5, 8, 20, 100}) {
    unsigned h = handle++;
    uint64_t request_cycle = 0;
    env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (q.handle == h) request_cycle = cycle;
    };
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_events_sent();
    env.wait_until([&] { return request_cycle != 0; }, 20000, "the first request");
    // Beat 1 is taken two cycles after the event is queued
    uint64_t target = request_cycle + latency + uint64_t(lag);
    if (target < env.cycle() + 2) throw Fail("reuse insert cannot be placed");
    env.run(target - env.cycle() - 2);
    uint64_t tick = safe_tick(env) + 1;
    env.send(env.book.insert_time(h, expiry_in(env, tick), env.cycle()));
    env.wait_events_sent();
    if (last_beat < reply_cycle || reply_cycle < request_cycle + latency)
      throw Fail(format("h=%u: reuse beat at %" PRIu64 " ahead of the accept at %" PRIu64, h, last_beat, reply_cycle));
    const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
    if (r.possible != mg::kEffect) throw Fail(format("h=%u: model does not file the reuse insert", h));
    run_to_tick(env, tick + 2);
    env.run(latency + 100);
    env.drain_errlog();
  }
  env.on_request = nullptr;
  env.book.timing = {2, 2, false};
  env.final_checks();
}

// Flips bits in words of resting orders that have not changed for a while
void test_ecc_single(Env& env) {
  start(env, 8000);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_CORRECTED);
  TrafficMix mix = order_mix();
  mix.time = 100;
  mix.day = mix.gtd = 0;
  mix.close = mix.roll = 0;
  mix.ahead_min = 20;
  mix.ahead_max = 1500;
  env.mix = mix;
  env.book.timing = {2, 30, true};
  env.set_event_gap(2, 8);
  std::vector<unsigned> used(65536, 0);
  unsigned flips = 0;
  auto flip_idle = [&](Ram ram, unsigned addr) {
    if (used[addr] & (1u << int(ram))) return;
    uint64_t before = env.peek(ram, addr);
    env.run(8);
    if (env.peek(ram, addr) != before) return;
    env.poke(ram, addr, before ^ (1ull << (env.rng() % Env::ram_width(ram))));
    used[addr] |= 1u << int(ram);
    ++flips;
  };
  run_mix(env, 60000, [&](uint64_t chunk) {
    for (int tries = 0; tries < 40; ++tries) {
      unsigned h = unsigned(env.rng() % 2000);
      const BookOrder* order = env.book.find(h);
      if (!order || !env.model.handle_live(h) || env.model.handle_uncertain(h)) continue;
      uint64_t tick = mg::tick_of_expiry(order->expiry), now = env.now_tick();
      if (tick < now + 8) continue;
      flip_idle(Ram(chunk % 3), h);
      // Orders of the current page sit in their level 0 slot
      if (tick >> 8 == now >> 8) flip_idle(Ram::kSlots, unsigned(tick & 255));
      break;
    }
  });
  env.final_checks();
  uint32_t corrected = env.read(MG_GTD_CNT_CORRECTED);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  env.info(format("%u single-bit flips, CNT_CORRECTED %u", flips, corrected));
  if (!flips) throw Fail("no idle word found to corrupt");
  if (!corrected) throw Fail("CNT_CORRECTED is 0 after single-bit errors");
  if (!(irq & MG_GTD_IRQ_CORRECTED)) throw Fail(format("IRQ_STATUS = 0x%x without CORRECTED", irq));
}

void test_ecc_double(Env& env) {
  start(env, 5000);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_FAULT);
  uint64_t base = safe_tick(env) + 30;
  for (unsigned h = 0; h < 20; ++h) insert_time(env, h, base + h);
  env.wait_events_sent();
  env.run(200);
  const unsigned victim = 7;
  uint64_t word = env.peek(Ram::kInfo, victim);
  env.poke(Ram::kInfo, victim, word ^ 0x5);
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  uint64_t victim_index = env.model.events_seen() - 1;
  uint64_t seen = 0, clear_at = 0;
  for (int polls = 0; polls < 50 && !seen; ++polls) {
    env.run(10);
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)
      seen = env.cycle();
    else
      clear_at = env.apb_access_cycle();
  }
  if (!seen) throw Fail("STATUS.FAULT not set after a double-bit error in a used info word");
  env.model.enter_fault(seen);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x without FAULT", irq));
  if (!env.read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE is 0 in FAULT");
  uint64_t cur = env.read_cur_tick();

  env.send(env.book.insert_time(100, expiry_in(env, base + 40), env.cycle()));
  env.send(env.book.cancel(3, false, env.cycle()));
  env.send(Event::remove(mg::kFill, 4, 1));
  env.send(Event::time_order(mg::kAmend, 5, 1, base * kNsPerTick));
  env.send(Event::close(0));
  env.send(Event::roll(1, 0));
  env.wait_events_sent();
  run_to_tick(env, base + 30);
  env.run(200);
  if (env.requests_sent) throw Fail(format("%" PRIu64 " requests in FAULT", env.requests_sent));
  uint64_t still = env.read_cur_tick();
  if (still != cur) throw Fail(format("CUR_TICK moved from %" PRIu64 " to %" PRIu64 " in FAULT", cur, still));
  env.drain_errlog();
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const mg::EventRecord& r = env.model.record(i);
    if (r.cycle <= seen) continue;
    bool session = r.event.opcode() == mg::kClose || r.event.opcode() == mg::kRoll;
    if (session && r.possible != mg::kEffect)
      throw Fail(format("ev#%" PRIu64 " %s in FAULT did not take effect", i, r.event.text().c_str()));
    if (!session && !(r.possible == mg::kRejected && r.logged))
      throw Fail(format("ev#%" PRIu64 " %s in FAULT was not logged as RECOVERING", i, r.event.text().c_str()));
  }
  expect_reg(env, MG_GTD_DATE, 1, "DATE after a ROLL in FAULT");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after a CLOSE and a ROLL in FAULT");
  mg::CounterView view = env.model.counters();
  uint32_t rejected = env.read(MG_GTD_CNT_REJECTED);
  if (!view.rejected.contains(rejected))
    throw Fail(format("CNT_REJECTED = %u in FAULT, model expects %s", rejected, view.rejected.text().c_str()));
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) throw Fail("STATUS.FAULT cleared without a rebuild");

  // The event whose own operation met the error is rejected with RECOVERING
  const mg::EventRecord& cancel = env.model.record(victim_index);
  if (!cancel.logged)
    throw Fail(format("ev#%" PRIu64 " %s met the double-bit error but was not logged RECOVERING (FAULT clear at %" PRIu64 ")",
                      cancel.index, cancel.event.text().c_str(), clear_at));
}

// Stale-rejects against events, CLOSE and ROLL against faults, prefetched
// orders, replicas and withdrawn requests

// Watches the requests of one handle
struct Watch {
  unsigned handle = 0;
  std::vector<std::pair<uint64_t, mg::Request>> requests;
  std::vector<std::pair<uint64_t, uint32_t>> replies;

  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (q.handle == handle) requests.push_back({cycle, q});
    };
    env.on_reply = [this](uint64_t cycle, uint32_t data) {
      if (((data >> 8) & 0xFFFF) == handle) replies.push_back({cycle, data});
    };
  }
  void follow(unsigned h) {
    handle = h;
    requests.clear();
    replies.clear();
  }
};

// Fifteen AMENDs of far orders ahead of the event under test. With a gap of
// two cycles from an idle queue, the sixteenth event's last beat is taken
// 32 cycles after the call.
uint64_t queue_behind(Env& env, const std::vector<unsigned>& fillers, const Event& event) {
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  for (unsigned h : fillers) env.send(env.book.amend(h, far_time(env, safe_tick(env) + 5000 + env.rng() % 2000)));
  env.send(event);
  return now + 32;
}

void check_last_beat(Env& env, uint64_t expected, const char* what) {
  env.wait_events_sent();
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.cycle != expected)
    throw Fail(format("%s: last beat taken at cycle %" PRIu64 ", the test placed it at %" PRIu64, what, r.cycle, expected));
}

void test_stale_overtake(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers;
  for (unsigned h = 100; h < 115; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();

  struct Case {
    unsigned opcode;
    unsigned reply_after;
  };
  const Case cases[] = {{mg::kAmend, 1}, {mg::kAmend, 0}, {mg::kCancel, 1}, {mg::kCancel, 0},
                        {mg::kFill, 1},  {mg::kFill, 0},  {mg::kAmend, 3}};
  unsigned round = 0;
  for (const auto& c : cases) {
    unsigned h = round == 0 ? 5 : 200 + round;
    uint64_t tick = safe_tick(env) + 2;
    // Three requests ahead of the first give it tag 3
    if (round == 0)
      for (unsigned k = 1; k <= 3; ++k) insert_time(env, k, tick);
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, tick + (round == 0 ? 1 : 0));
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
    mg::Request first = watch.requests[0].second;
    if (round == 0 && (first.tag != 3 || first.gen != 1))
      throw Fail(format("first request is h=%u g=%u with tag %u, the test needs g=1 and tag 3", h, first.gen, first.tag));

    uint32_t stale_before = env.read(MG_GTD_CNT_STALE);
    uint64_t moved = 0;
    Event event;
    if (c.opcode == mg::kAmend) {
      moved = safe_tick(env) + 30;
      event = env.book.amend(h, far_time(env, moved));
    } else {
      event = env.book.cancel(h, c.opcode == mg::kFill, env.cycle());
    }
    uint64_t last = queue_behind(env, fillers, event);
    env.inject_reply(reply_word(first, false), last + c.reply_after - env.cycle());
    check_last_beat(env, last, mg::opcode_name(c.opcode));
    env.run(200);
    if (watch.replies.size() != 1 || watch.replies[0].first != last + c.reply_after)
      throw Fail(format("h=%u: stale-reject not taken at cycle %" PRIu64, h, last + c.reply_after));
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE);
    if (stale_after != stale_before)
      throw Fail(format("%s of h=%u ahead of its stale-reject %u cycles later was counted stale", mg::opcode_name(c.opcode),
                        h, c.reply_after));
    if (moved) {
      run_to_tick(env, moved + 2);
      env.run(400);
      if (watch.requests.size() != 2 || watch.requests[1].second.key != uint32_t(moved))
        throw Fail(format("h=%u: %zu requests, the AMEND ahead of the stale-reject must bring one for tick %" PRIu64,
                          h, watch.requests.size(), moved));
    } else {
      env.run(400);
      if (watch.requests.size() != 1) throw Fail(format("h=%u requested again after its %s", h, mg::opcode_name(c.opcode)));
    }
    env.drain_errlog();
    ++round;
  }

  // An accept no later than the last beat of an INSERT that reuses the handle
  for (unsigned lag : {0u, 1u, 6u}) {
    unsigned h = 5;
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, "the request before the reuse");
    mg::Request first = watch.requests[0].second;
    env.book.remove(h, env.cycle());
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 40), env.cycle());
    uint64_t last = queue_behind(env, fillers, reuse);
    env.inject_reply(reply_word(first, true), last - lag - env.cycle());
    check_last_beat(env, last, "INSERT");
    const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
    if (r.possible != mg::kEffect) throw Fail(format("model does not file the INSERT of h=%u behind the accept", h));
    env.run(200);
    if (watch.replies.size() != 1 || watch.replies[0].first + lag != last)
      throw Fail(format("h=%u: accept not taken %u cycles before the reuse's last beat", h, lag));
    env.drain_errlog();
    run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
    env.run(200);
    if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u reused %u cycles after the accept was not requested", h, reuse.gen(), lag));
  }
  uint32_t high = env.read(MG_GTD_SKID_HIGH_WATER);
  env.info(format("skid queue high water %u", high));
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// The request is committed with TVALID high and no grant when the order is
// cancelled, filled or amended. It stays on the port unchanged.
void test_withdrawn_request(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  struct Case {
    unsigned opcode;
    bool stale;
  };
  const Case cases[] = {{mg::kCancel, true}, {mg::kFill, true}, {mg::kAmend, false}, {mg::kAmend, true}};
  unsigned h = 400;
  for (const auto& c : cases) {
    ++h;
    watch.follow(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_events_sent();
    env.set_grant(Grant::kOff);
    env.wait_until([&] { return env.request_waiting(); }, 20000, "TVALID with the grant low");
    uint64_t held = env.waiting_data();
    if (mg::Request::decode(held).handle != h) throw Fail(format("waiting request is not for h=%u", h));
    uint32_t stale_before = env.read(MG_GTD_CNT_STALE), events_before = env.read(MG_GTD_CNT_EVENTS);
    uint64_t moved = 0;
    if (c.opcode == mg::kAmend) {
      moved = safe_tick(env) + (c.stale ? 8 : 60);
      if (c.stale) env.book.hold(h);
      env.send(env.book.amend(h, far_time(env, moved)));
    } else {
      env.send(env.book.cancel(h, c.opcode == mg::kFill, env.cycle()));
    }
    env.wait_events_sent();
    env.run(300);
    if (!env.request_waiting() || env.waiting_data() != held)
      throw Fail(format("%s of h=%u withdrew or changed the committed request", mg::opcode_name(c.opcode), h));
    env.set_grant(Grant::kAlways);
    env.wait_until([&] { return !watch.requests.empty(); }, 1000, "the handshake of the held request");
    const mg::Request& sent = watch.requests[0].second;
    if (sent.handle != h || sent.key != mg::Request::decode(held).key) throw Fail("the handshake carried other data");
    if (c.opcode == mg::kAmend && c.stale) env.inject_reply(reply_word(sent, false), 5);
    env.run(200);
    if (watch.replies.empty()) throw Fail(format("no reply for h=%u", h));
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE), events_after = env.read(MG_GTD_CNT_EVENTS);
    if (stale_after != stale_before || events_after != events_before + 1)
      throw Fail(format("%s of h=%u counted %u events and %u stale", mg::opcode_name(c.opcode), h,
                        events_after - events_before, stale_after - stale_before));
    if (moved) run_to_tick(env, moved + 2);
    env.run(300);
    size_t expect = c.opcode == mg::kAmend && c.stale ? 2 : 1;
    if (watch.requests.size() != expect)
      throw Fail(format("%s of h=%u: %zu requests, expected %zu", mg::opcode_name(c.opcode), h, watch.requests.size(),
                        expect));
  }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

std::vector<unsigned> handles_of(const RequestLog& log, bool overdue_too = true) {
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen)
    if (overdue_too || !entry.second.overdue) seen.push_back(entry.second.handle);
  return seen;
}

void expect_sequence(const std::vector<unsigned>& seen, const std::vector<unsigned>& expected, const char* what) {
  if (seen == expected) return;
  size_t at = 0;
  while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
  throw Fail(format("%s: request %zu of %zu is h=%d, expected h=%d", what, at, expected.size(),
                    at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
}

// Far TIME orders, one of which takes the double-bit error
std::vector<unsigned> far_orders(Env& env, unsigned first, unsigned count) {
  std::vector<unsigned> handles;
  for (unsigned h = first; h < first + count; ++h) {
    insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
    handles.push_back(h);
  }
  return handles;
}

void rebuild_now(Env& env) {
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
}

void test_close_in_fault(Env& env) {
  const unsigned bucket = 3;
  start(env, 5000, 20);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> day;
  for (unsigned h = 0; h < 300; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    day.push_back(h);
  }
  far_orders(env, 1000, 20);
  env.wait_events_sent();
  strike_order(env, 1005, env.book.cancel(1005, false, env.cycle()));
  env.drain_errlog();
  request_rebuild(env);
  env.run(500);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~(1u << bucket), "BUCKETS after a CLOSE during clearing");
  wait_rebuild_ready(env);
  send_snapshot(env);
  wait_recovered(env);
  env.wait_until([&] { return log.seen.size() >= day.size(); }, 20000, "the orders of the CLOSE in FAULT");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), day, "CLOSE during clearing");
  for (const auto& entry : log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u of a waiting CLOSE list sent as overdue", entry.second.handle));
}

void test_roll_in_fault(Env& env) {
  const unsigned bucket = 3, today = 20;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> gtd;
  for (unsigned h = 0; h < 40; ++h) {
    env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
    gtd.push_back(h);
  }
  for (unsigned h = 100; h < 110; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  far_orders(env, 1000, 20);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return env.requests_sent >= 10 && !env.outstanding(); }, 20000, "the first CLOSE to drain");
  env.run(200);
  strike_order(env, 1007, env.book.cancel(1007, false, env.cycle()));
  env.send(Event::roll(today + 1, bucket));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  expect_reg(env, MG_GTD_DATE, today + 1, "DATE after a ROLL in FAULT");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after a ROLL in FAULT");
  rebuild_now(env);
  env.run(500);
  log.seen.clear();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= gtd.size(); }, 20000, "the rolled GTD orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), gtd, "GTD orders rolled in FAULT");
}

// Yesterday's DAY orders still wait on the old list when the ROLL reopens
// the bucket for today, and a fault strikes before either drains
void test_roll_before_fault(Env& env) {
  const unsigned bucket = 3, yesterday = 20;
  start(env, 5000, yesterday);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> old_day, new_day;
  far_orders(env, 1000, 20);
  for (unsigned h = 0; h < 30; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    old_day.push_back(h);
  }
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.send(Event::close(bucket));
  env.send(Event::roll(yesterday + 1, bucket));
  for (unsigned h = 100; h < 110; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    new_day.push_back(h);
  }
  env.wait_events_sent();
  env.run(200);
  strike_order(env, 1003, env.book.cancel(1003, false, env.cycle()));
  env.set_grant(Grant::kAlways);
  rebuild_now(env);
  env.wait_until([&] { return log.seen.size() >= old_day.size(); }, 20000, "yesterday's orders after the rebuild");
  env.run(2000);
  expect_sequence(handles_of(log), old_day, "yesterday's list after the rebuild");
  log.seen.clear();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= new_day.size(); }, 20000, "today's orders at the next CLOSE");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), new_day, "today's list at the next CLOSE");
}

// Orders taken off their lists for sending when the fault strikes elsewhere
void test_rebuild_prefetch_day(Env& env) {
  const unsigned bucket = 2;
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  far_orders(env, 1000, 20);
  std::vector<unsigned> day = {10, 11, 12, 13};
  for (unsigned h : day) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.run(400);
  strike_order(env, 1011, env.book.cancel(1011, false, env.cycle()));
  env.set_grant(Grant::kAlways);
  size_t before = log.seen.size();
  rebuild_now(env);
  env.wait_until([&] { return log.seen.size() >= day.size(); }, 20000, "the four DAY orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), day, "prefetched DAY orders");
  for (size_t i = before; i < log.seen.size(); ++i)
    if (log.seen[i].second.overdue) throw Fail(format("prefetched h=%u sent as overdue", log.seen[i].second.handle));
  env.info(format("%zu of 4 requests granted in FAULT", before));
}

void test_rebuild_prefetch_time(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  far_orders(env, 1000, 20);
  uint64_t base = safe_tick(env) + 10;
  for (unsigned k = 0; k < 3; ++k) insert_time(env, 12 - k, base + 2 - k);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  run_to_tick(env, base + 3);
  env.run(300);
  strike_order(env, 1013, env.book.cancel(1013, false, env.cycle()));
  env.set_grant(Grant::kAlways);
  size_t before = log.seen.size();
  rebuild_now(env);
  env.wait_until([&] { return log.seen.size() >= 3; }, 20000, "the three TIME orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), {10, 11, 12}, "prefetched TIME orders");
  for (size_t i = before; i < log.seen.size(); ++i)
    if (log.seen[i].second.overdue) throw Fail(format("prefetched h=%u sent as overdue", log.seen[i].second.handle));
}

void expect_same_streams(Env& env, const char* what) {
  const auto& a = env.dut_requests();
  const auto& b = env.twin_requests();
  size_t n = std::min(a.size(), b.size());
  for (size_t i = 0; i < n; ++i)
    if (a[i] != b[i])
      throw Fail(format("%s: request %zu differs between the replicas, %016" PRIx64 " and %016" PRIx64, what, i, a[i], b[i]));
  if (a.size() != b.size()) throw Fail(format("%s: %zu and %zu requests from the replicas", what, a.size(), b.size()));
}

// Two replicas whose time_ns differs by less than the margin for a CLOSE
// against its close tick. TIME order X is due at tick T and the CLOSE of
// DAY order D closes inside tick T, sent near the edge of T.
void test_close_replicas(Env& env) {
  const unsigned bucket = 2;
  start(env, 5000, 30);
  env.book.timing = {150, 150, false};
  RequestLog log;
  log.attach(env);
  struct Skew {
    int64_t ns, cycles;
  };
  const Skew skews[] = {{300, 0}, {-300, 0}, {0, 3}, {0, -3}};
  const int offsets[] = {-40, -6, -1, 0, 1, 6, 40};
  unsigned handle = 0;
  for (const auto& skew : skews) {
    env.set_twin_skew(skew.ns, skew.cycles);
    for (int offset : offsets) {
      uint64_t tick = safe_tick(env) + 6;
      unsigned x = handle++, d = handle++;
      size_t first = log.seen.size();
      insert_time(env, x, tick);
      env.send(env.book.insert_day(d, bucket, env.cycle()));
      env.wait_events_sent();
      uint64_t edge;
      while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
      // The last beat is taken two cycles after the send
      uint64_t at = uint64_t(int64_t(edge) + offset - 2);
      if (at < env.cycle()) throw Fail("CLOSE cannot be placed at the tick edge");
      env.run(at - env.cycle());
      env.send(Event::close(bucket, (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick));
      env.wait_events_sent();
      run_to_tick(env, tick + 2);
      env.run(600);
      std::vector<unsigned> seen;
      for (size_t i = first; i < log.seen.size(); ++i) seen.push_back(log.seen[i].second.handle);
      expect_sequence(seen, {x, d}, format("CLOSE %d cycles from the tick edge", offset).c_str());
      expect_same_streams(env, format("CLOSE %d cycles from the tick edge, skew %" PRId64 " ns %" PRId64 " cycles",
                                      offset, skew.ns, skew.cycles).c_str());
      env.send(Event::roll(env.model.date() + 1, bucket));
      env.wait_events_sent();
    }
  }

  // Catch-up: cur at B, time steps to B+1000, and the CLOSE closes at B+950
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env);
  uint64_t base = env.model.cur_lo();
  std::vector<std::pair<uint64_t, unsigned>> timed;
  for (uint64_t t = base + 1; t <= base + 1000; ++t) {
    insert_time(env, handle, t);
    timed.push_back({t, handle++});
    if (env.events_queued() > 64) env.run(64);
  }
  std::vector<unsigned> day;
  for (unsigned k = 0; k < 5; ++k) {
    env.send(env.book.insert_day(handle, bucket, env.cycle()));
    day.push_back(handle++);
  }
  env.wait_events_sent();
  env.run(200);
  size_t first = log.seen.size();
  uint64_t at = env.jump_time((base + 1000) * kNsPerTick + 1);
  env.run(at - env.cycle());
  env.send(Event::close(bucket, (base + 949) * kNsPerTick + 1));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= first + timed.size() + day.size(); }, 400000, "the catch-up requests");
  env.run(600);
  std::vector<unsigned> expected;
  for (const auto& t : timed)
    if (t.first <= base + 950) expected.push_back(t.second);
  expected.insert(expected.end(), day.begin(), day.end());
  for (const auto& t : timed)
    if (t.first > base + 950) expected.push_back(t.second);
  std::vector<unsigned> seen;
  for (size_t i = first; i < log.seen.size(); ++i) seen.push_back(log.seen[i].second.handle);
  expect_sequence(seen, expected, "CLOSE with T_c 950 ticks ahead during catch-up");
  expect_same_streams(env, "catch-up");
  env.final_checks();
  expect_same_streams(env, "the end of the test");
}

}  // namespace

// In tb_tests_audit.cpp
void test_scrub_count(Env& env);
void test_scrub_back_pointer(Env& env);
void test_scrub_correct(Env& env);
void test_scrub_double(Env& env);
void test_scrub_traffic(Env& env);
void test_scrub_long_list(Env& env);
void test_scrub_stop(Env& env);
void test_perf_first_request_pages(Env& env);

// In tb_tests_model.cpp
void test_model_reuse_before_unlink(Env& env);
void test_model_reuse_in_repop(Env& env);
// In tb_tests_mutants.cpp
void test_abandoned_replies(Env& env);
void test_framing_before_enable(Env& env);
void test_abandoned_day_orders(Env& env);
void test_level1_orders(Env& env);
void test_session_burst(Env& env);
// In tb_tests_fixes.cpp
void test_stale_reuse(Env& env);
void test_repop_reuse_early(Env& env);
void test_reuse_refiled_linked(Env& env);
void test_fault_session_stream(Env& env);
void test_levels_drain(Env& env);
// In tb_tests_release.cpp
void test_handle_reuse_after_stale(Env& env);
void test_ninth_close(Env& env);
void test_levels_during_drain(Env& env);
void test_rebuild_close_stream(Env& env);
void test_rebuild_close_pause(Env& env);
void test_random_release(Env& env);
// In tb_tests_cover.cpp
void test_cover_page_steps(Env& env);
void test_cover_window_full(Env& env);
void test_cover_reply_with_cancel(Env& env);
void test_cover_fault_emitter(Env& env);
void test_cover_snap_abandons(Env& env);
void test_cover_fault_snapshot(Env& env);
void test_cover_horizon_step(Env& env);
void test_cover_cascade_l3(Env& env);
void test_snap_misplaced(Env& env);
void test_errlog_after_fault(Env& env);
void test_rebuild_overdue_key(Env& env);
void test_amend_then_stale_cancel(Env& env);
void test_session_inserts(Env& env);
void test_overdue_pair(Env& env);
void test_overdue_sparse_grant(Env& env);
void test_overdue_sparse_stretch(Env& env);
void test_overdue_sparse_rare(Env& env);
void test_reuse_during_drain(Env& env);
void test_reuse_race_random(Env& env);
// In tb_tests_races.cpp
void test_accept_refiled_wrap(Env& env);
void test_accept_amend_behind(Env& env);
void test_rebuild_tvalid_held(Env& env);
void test_accept_refiled_second(Env& env);
void test_perf_rebuild_close(Env& env);
// In tb_tests_reuse.cpp
void test_reuse_ahead_of_unlink(Env& env);
// In tb_tests_pair.cpp
void test_pair_fault_hold(Env& env);

const std::vector<TestEntry>& test_registry() {
  static const std::vector<TestEntry> tests = {
      {"smoke", test_smoke, false, 400000},
      {"registers", test_registers, false, 400000},
      {"errors", test_errors, false, 600000},
      {"framing", test_framing, false, 400000},
      {"errlog_overflow", test_errlog_overflow, false, 400000},
      {"protocol", test_protocol, false, 400000},
      {"classes", test_classes, false, 600000},
      {"mix_basic", test_mix_basic, false, 1500000},
      {"mix_half", test_mix_half, false, 1500000},
      {"mix_random", test_mix_random, false, 1500000},
      {"mix_withhold", test_mix_withhold, false, 1500000},
      {"mix_sessions", test_mix_sessions, false, 1500000},
      {"mix_errors", test_mix_errors, false, 1500000},
      {"mix_close_ticks", test_mix_close_ticks, false, 1500000},
      {"reset_traffic", test_reset_traffic, false, 1500000},
      {"race_cancel", test_race_cancel, false, 3000000},
      {"amend_cascade", test_amend_cascade, false, 2000000},
      {"step_l1", test_step_l1, false, 1000000},
      {"step_l2", test_step_l2, false, 1000000},
      {"horizon_empty", test_horizon_empty, false, 3000000},
      {"horizon_sparse", test_horizon_sparse, false, 3000000},
      {"backward", test_backward, false, 1000000},
      {"close_roll", test_close_roll, false, 400000},
      {"roll32", test_roll32, false, 800000},
      {"gtd_offsets", test_gtd_offsets, false, 400000},
      {"roll_pool", test_roll_pool, false, 800000},
      {"near_cur", test_near_cur, false, 1000000},
      {"close_vs_tick", test_close_vs_tick, false, 800000},
      {"dual", test_dual, true, 1500000},
      {"dual_close_ticks", test_dual_close_ticks, true, 1500000},
      {"close_timing", test_close_timing, false, 1000000},
      {"perf_event_rate", test_perf_event_rate, false, 1500000},
      {"perf_first_request", test_perf_first_request, false, 1500000},
      {"perf_drain", test_perf_drain, false, 800000},
      {"rebuild", test_rebuild, false, 1200000},
      {"rebuild_due", test_rebuild_due, false, 600000},
      {"rebuild_cascade", test_rebuild_cascade, false, 1000000},
      {"rebuild_tick", test_rebuild_tick, false, 600000},
      {"rebuild_events", test_rebuild_events, false, 600000},
      {"rebuild_drain", test_rebuild_drain, false, 600000},
      {"rebuild_slot", test_rebuild_slot, false, 600000},
      {"rebuild_gtd_today", test_rebuild_gtd_today, false, 600000},
      {"disable", test_disable, false, 600000},
      {"amend_repop", test_amend_repop, false, 600000},
      {"page_end_drain", test_page_end_drain, false, 1000000},
      {"skip_insert", test_skip_insert, false, 1000000},
      {"reuse_after_accept", test_reuse_after_accept, false, 600000},
      {"ecc_single", test_ecc_single, false, 600000},
      {"ecc_double", test_ecc_double, false, 400000},
      {"stale_overtake", test_stale_overtake, false, 600000},
      {"close_in_fault", test_close_in_fault, false, 800000},
      {"roll_in_fault", test_roll_in_fault, false, 800000},
      {"roll_before_fault", test_roll_before_fault, false, 800000},
      {"rebuild_prefetch_day", test_rebuild_prefetch_day, false, 800000},
      {"rebuild_prefetch_time", test_rebuild_prefetch_time, false, 800000},
      {"close_replicas", test_close_replicas, true, 2000000},
      {"withdrawn_request", test_withdrawn_request, false, 600000},
      {"scrub_count", test_scrub_count, false, 3000000},
      {"scrub_back_pointer", test_scrub_back_pointer, false, 3000000},
      {"scrub_correct", test_scrub_correct, false, 3000000},
      {"scrub_double", test_scrub_double, false, 3000000},
      {"scrub_traffic", test_scrub_traffic, false, 1500000},
      {"scrub_long_list", test_scrub_long_list, false, 5000000},
      {"scrub_stop", test_scrub_stop, false, 3500000},
      {"perf_first_request_pages", test_perf_first_request_pages, false, 3000000},
      {"model_reuse_before_unlink", test_model_reuse_before_unlink, false, 800000},
      {"model_reuse_in_repop", test_model_reuse_in_repop, false, 800000},
      {"abandoned_replies", test_abandoned_replies, false, 400000},
      {"framing_before_enable", test_framing_before_enable, false, 200000},
      {"abandoned_day_orders", test_abandoned_day_orders, false, 400000},
      {"level1_orders", test_level1_orders, false, 200000},
      {"session_burst", test_session_burst, false, 200000},
      {"stale_reuse", test_stale_reuse, false, 1500000},
      {"repop_reuse_early", test_repop_reuse_early, false, 1500000},
      {"reuse_refiled_linked", test_reuse_refiled_linked, false, 1500000},
      {"fault_session_stream", test_fault_session_stream, false, 1000000},
      {"levels_drain", test_levels_drain, false, 600000},
      {"handle_reuse_after_stale", test_handle_reuse_after_stale, false, 1300000},
      {"ninth_close", test_ninth_close, false, 220000},
      {"levels_during_drain", test_levels_during_drain, false, 230000},
      {"rebuild_close_stream", test_rebuild_close_stream, false, 1350000},
      {"rebuild_close_pause", test_rebuild_close_pause, false, 1350000},
      {"random_release", test_random_release, false, 900000},
      {"cover_page_steps", test_cover_page_steps, false, 600000},
      {"cover_window_full", test_cover_window_full, false, 600000},
      {"cover_reply_with_cancel", test_cover_reply_with_cancel, false, 600000},
      {"cover_fault_emitter", test_cover_fault_emitter, false, 800000},
      {"cover_snap_abandons", test_cover_snap_abandons, false, 800000},
      {"cover_fault_snapshot", test_cover_fault_snapshot, false, 1000000},
      {"cover_horizon_step", test_cover_horizon_step, false, 600000},
      {"cover_cascade_l3", test_cover_cascade_l3, false, 600000},
      {"snap_misplaced", test_snap_misplaced, false, 1200000},
      {"errlog_after_fault", test_errlog_after_fault, false, 400000},
      {"rebuild_overdue_key", test_rebuild_overdue_key, false, 420000},
      {"amend_then_stale_cancel", test_amend_then_stale_cancel, false, 900000},
      {"session_inserts", test_session_inserts, false, 400000},
      {"overdue_pair", test_overdue_pair, false, 400000},
      {"overdue_sparse_grant", test_overdue_sparse_grant, false, 400000},
      {"overdue_sparse_stretch", test_overdue_sparse_stretch, false, 500000},
      {"overdue_sparse_rare", test_overdue_sparse_rare, false, 400000},
      {"reuse_during_drain", test_reuse_during_drain, false, 600000},
      {"reuse_race_random", test_reuse_race_random, false, 600000},
      {"accept_refiled_wrap", test_accept_refiled_wrap, false, 600000},
      {"accept_amend_behind", test_accept_amend_behind, false, 1000000},
      {"rebuild_tvalid_held", test_rebuild_tvalid_held, false, 400000},
      {"accept_refiled_second", test_accept_refiled_second, false, 300000},
      {"perf_rebuild_close", test_perf_rebuild_close, false, 1100000},
      {"reuse_ahead_of_unlink", test_reuse_ahead_of_unlink, false, 1500000},
      {"pair_fault_hold", test_pair_fault_hold, false, 2000000},
  };
  return tests;
}

}  // namespace tb
