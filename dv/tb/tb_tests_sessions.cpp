// Sessions, CLOSE and ROLL, and trading dates

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <numeric>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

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

// More waiting closes than buckets. None is made due ahead of its close
// tick, and every list leaves right after the slot of its own tick.
void test_ninth_close(Env& env) {
  const unsigned date = 40;
  start(env, 5000, date);
  env.book.timing = {2, 20, true};
  RequestLog log;
  log.attach(env);
  auto insert_day = [&](unsigned first) {
    std::vector<std::vector<unsigned>> day(8);
    for (unsigned b = 0; b < 8; ++b)
      for (unsigned k = 0; k < 3; ++k) {
        unsigned h = first + 3 * b + k;
        env.send(env.book.insert_day(h, b, env.cycle()));
        day[b].push_back(h);
      }
    return day;
  };
  auto first_day = insert_day(0);
  env.wait_events_sent();
  uint64_t rate = freeze_time(env);
  uint64_t cur = env.model.cur_lo();

  // Close ticks out of stream order, so the closes leave out of stream order too
  auto close_ticks = [&](uint64_t base, unsigned count) {
    std::vector<uint64_t> ticks;
    for (unsigned b = 0; b < count; ++b) ticks.push_back(base + 20 * b);
    std::shuffle(ticks.begin(), ticks.end(), env.rng);
    return ticks;
  };
  auto first_ticks = close_ticks(cur + 100, 8);
  auto second_ticks = close_ticks(cur + 300, 8);
  auto third_ticks = close_ticks(cur + 500, 4);

  // Expected lists by tick, the TIME orders of a tick ahead of its closes
  struct Due {
    uint64_t tick;
    bool close;
    std::vector<unsigned> handles;
  };
  std::vector<Due> due;
  unsigned handle = 1000;
  auto timed = [&](uint64_t tick) {
    insert_time(env, handle, tick);
    due.push_back({tick, false, {handle}});
    return handle++;
  };
  for (const auto* ticks : {&first_ticks, &second_ticks, &third_ticks})
    for (uint64_t t : *ticks) {
      timed(t);
      timed(t + 1);
    }
  auto close = [&](unsigned b, uint64_t tick, const std::vector<unsigned>& day) {
    env.send(Event::close(b, (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick));
    due.push_back({tick, true, day});
  };
  auto expect_waiting = [&](uint64_t count, const char* what) {
    if (env.model.waiting_closes() != count)
      throw Fail(format("the model holds %" PRIu64 " waiting closes %s, the test meant %" PRIu64,
                        env.model.waiting_closes(), what, count));
  };

  // Eight closes wait
  for (unsigned b = 0; b < 8; ++b) close(b, first_ticks[b], first_day[b]);
  env.wait_events_sent();
  env.run(200);
  expect_waiting(8, "after the first set");
  if (!log.seen.empty()) throw Fail(format("h=%u requested while every close waits", log.seen[0].second.handle));

  // Eight more wait behind them while time stands still
  env.send(Event::roll(date + 1, 0));
  expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL with eight closes waiting");
  auto second_day = insert_day(100);
  env.wait_events_sent();
  env.run(100);
  for (unsigned b = 0; b < 8; ++b) close(b, second_ticks[b], second_day[b]);
  env.wait_events_sent();
  env.run(3000);
  expect_waiting(16, "after the second set");
  if (!log.seen.empty())
    throw Fail(format("h=%u requested with sixteen closes waiting and time standing still", log.seen[0].second.handle));

  // With time running, four more closes wait as well, and each time only a
  // TIME order a few ticks on is requested
  env.send(Event::roll(date + 2, 0));
  expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL with sixteen closes waiting");
  auto third_day = insert_day(200);
  env.wait_events_sent();
  env.run(200);
  env.set_time_rate(rate);
  for (unsigned b = 0; b < 4; ++b) {
    env.run(400);
    sync_cur(env, 32);
    size_t before = log.seen.size();
    uint64_t soon = safe_tick(env) + 3;
    unsigned h = timed(soon);
    close(b, third_ticks[b], third_day[b]);
    env.wait_events_sent();
    env.wait_until([&] { return log.seen.size() > before; }, 20000,
                   format("the TIME order at tick %" PRIu64 " behind CLOSE %u of the third set", soon, b));
    env.run(200);
    std::vector<unsigned> seen;
    for (size_t i = before; i < log.seen.size(); ++i) seen.push_back(log.seen[i].second.handle);
    expect_sequence(seen, {h}, format("requests with CLOSE %u of the third set waiting", b));
  }
  expect_waiting(20, "after the third set");

  // Every list at its own tick
  std::stable_sort(due.begin(), due.end(),
                   [](const Due& a, const Due& b) { return a.tick != b.tick ? a.tick < b.tick : !a.close && b.close; });
  std::vector<unsigned> expected;
  for (const Due& d : due) expected.insert(expected.end(), d.handles.begin(), d.handles.end());
  env.wait_events_sent();
  uint64_t at = env.jump_time((due.back().tick + 3) * kNsPerTick + 1);
  env.run(at - env.cycle() + 100);
  env.wait_until([&] { return log.seen.size() >= expected.size(); }, 20000, "the orders of every close");
  env.final_checks();
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  expect_sequence(seen, expected, "requests by close tick");
  env.info(format("%zu requests, DATE %u", log.seen.size(), env.model.date()));
}

// CLOSE and ROLL among AMENDs at the full event rate. Each AMEND is two list
// operations, so the front end queues up and its operations are granted back
// to back, and every CLOSE and ROLL must still leave the cycle after it free.
void test_session_burst(Env& env) {
  start(env, 5000, 20);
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
  start(env, 5000, 20);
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

namespace {

std::vector<unsigned> handles_of(const RequestLog& log, unsigned cls) {
  std::vector<unsigned> handles;
  for (const auto& entry : log.seen)
    if (entry.second.cls == cls) handles.push_back(entry.second.handle);
  return handles;
}

// POOL must read value, and the model must expect exactly that
void expect_pool(Env& env, unsigned value, const char* what) {
  uint32_t pool = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle());
  if (expect.lo != value || expect.hi != value)
    throw Fail(format("POOL %s: the model expects %s, the test meant %u", what, expect.text().c_str(), value));
  if (pool != value) throw Fail(format("POOL = %u %s, expected %u", pool, what, value));
}

// POOL inside the range the model allows
void expect_pool(Env& env, const char* what) {
  uint32_t pool = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle());
  if (!expect.contains(pool)) throw Fail(format("POOL = %u %s, the model expects %s", pool, what, expect.text().c_str()));
}

}  // namespace

// A CLOSE whose close tick lies H or more ticks ahead of cur is rejected and
// leaves its bucket open. Some of the rejected ticks share their low 26 bits
// with a tick just ahead of cur, so a compare on the wheel bits alone would
// close the bucket there.
void test_close_past_horizon(Env& env) {
  const unsigned date = 60;
  const unsigned bucket = 1 + unsigned(env.options.seed % 7);
  start(env, 5000, date);
  env.book.timing = {2, 20, true};
  RequestLog log;
  log.attach(env);

  std::vector<std::vector<unsigned>> day(8);
  unsigned handle = 100;
  auto insert_day = [&](unsigned b, unsigned count) {
    for (unsigned k = 0; k < count; ++k) {
      env.send(env.book.insert_day(handle, b, env.cycle()));
      day[b].push_back(handle++);
    }
  };
  for (unsigned b = 0; b < 8; ++b) insert_day(b, 4);
  env.wait_events_sent();
  uint64_t rate = freeze_time(env);
  uint64_t cur = env.model.cur_lo();

  // Rejected closes
  std::vector<uint64_t> offsets = {kHorizon, kHorizon + 5, 2 * kHorizon + 1, 3 * kHorizon + 2, uint64_t(1) << 40};
  std::shuffle(offsets.begin(), offsets.end(), env.rng);
  std::vector<uint64_t> rejected;
  for (uint64_t offset : offsets) {
    env.send(Event::close(bucket, expiry_in(env, cur + offset)));
    rejected.push_back(newest(env));
    insert_day(bucket, 2);
  }
  env.send(Event::close(bucket, ~uint64_t(0)));
  rejected.push_back(newest(env));
  insert_day(bucket, 2);
  env.wait_events_sent();
  env.run(200);
  for (uint64_t index : rejected) expect_outcome(env, index, mg::kRejected, mg::kErrPastHorizon, "CLOSE past the horizon");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after the rejected CLOSEs");
  env.drain_errlog();

  // Time runs past the aliased ticks
  env.set_time_rate(rate);
  run_to_tick(env, cur + 12);
  freeze_time(env);
  if (!log.seen.empty())
    throw Fail(format("h=%u requested after CLOSEs rejected with PAST_HORIZON", log.seen[0].second.handle));

  // One tick short of the horizon the CLOSE waits
  cur = env.model.cur_lo();
  env.send(Event::close(bucket, expiry_in(env, cur + kHorizon - 1)));
  expect_outcome(env, newest(env), mg::kEffect, 0, "CLOSE one tick inside the horizon");
  env.send(Event::day_order(mg::kInsert, 60000, 1, bucket));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrSessionClosed, "DAY insert behind the waiting CLOSE");
  env.run(2000);
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~(1u << bucket), "BUCKETS with the far CLOSE waiting");
  if (!log.seen.empty()) throw Fail(format("h=%u requested while the far CLOSE waits", log.seen[0].second.handle));
  env.drain_errlog();

  // Eight more closes leave at their own ticks while the far one waits
  env.send(Event::roll(date + 1, bucket));
  std::vector<unsigned> reopened;
  for (unsigned k = 0; k < 3; ++k) {
    env.send(env.book.insert_day(handle, bucket, env.cycle()));
    reopened.push_back(handle++);
  }
  std::vector<unsigned> order;
  for (unsigned b = 0; b < 8; ++b)
    if (b != bucket) order.push_back(b);
  std::shuffle(order.begin(), order.end(), env.rng);
  order.push_back(bucket);
  for (size_t i = 0; i < order.size(); ++i) env.send(Event::close(order[i], expiry_in(env, cur + 50 + 10 * i)));
  env.wait_events_sent();
  env.run(2000);
  if (env.model.waiting_closes() != 9)
    throw Fail(format("the model holds %" PRIu64 " waiting closes, the test meant nine", env.model.waiting_closes()));
  if (!log.seen.empty())
    throw Fail(format("h=%u requested with nine closes waiting and time standing still", log.seen[0].second.handle));

  std::vector<unsigned> expected;
  for (unsigned b : order) {
    const std::vector<unsigned>& list = b == bucket ? reopened : day[b];
    expected.insert(expected.end(), list.begin(), list.end());
  }
  env.set_time_rate(rate);
  uint64_t at = env.jump_time((cur + 50 + 10 * order.size()) * kNsPerTick + 1);
  env.run(at - env.cycle() + 100);
  env.wait_until([&] { return log.seen.size() >= expected.size(); }, 20000, "the orders of the eight closes");
  env.run(2000);
  expect_sequence(handles_of(log, mg::kDay), expected, "DAY orders ahead of the far CLOSE");
  sync_cur(env, 32);
  if (env.model.waiting_closes() != 1)
    throw Fail(format("the model holds %" PRIu64 " waiting closes, the test meant the far one alone",
                      env.model.waiting_closes()));

  // The far CLOSE once time passes its tick, which takes a catch-up over
  // nearly the whole horizon (about 2.2 million cycles)
  uint64_t step = env.cycle();
  reach_close_ticks(env);
  expected.insert(expected.end(), day[bucket].begin(), day[bucket].end());
  env.wait_until([&] { return log.seen.size() >= expected.size(); }, 2800000, "the orders of the far CLOSE");
  env.info(format("the far CLOSE's orders came %" PRIu64 " cycles after the step to its close tick",
                  env.cycle() - step));
  env.run(2000);
  expect_sequence(handles_of(log, mg::kDay), expected, "DAY orders after the far CLOSE");
  env.final_checks();
}

// A ROLL takes one pool list for every closed bucket, so with several closed
// it is rejected with ROLL_POOL while one list short, and goes through once
// exactly as many are free. The grant is withheld, so every CLOSE list waits.
void test_roll_pool_closed(Env& env) {
  static const unsigned kClosed[3] = {2, 5, 8};
  const unsigned closed = kClosed[env.options.seed % 3];
  const unsigned date = 200, held = 70;
  const unsigned free_lists = unsigned(env.model.params().pool - env.model.params().bound_lists());
  start(env, 5000, date);
  env.set_grant(Grant::kOff);
  unsigned handle = 0;

  // Lists of bucket 0 left waiting
  const unsigned rounds = free_lists + 1 - closed;
  for (unsigned round = 0; round < rounds; ++round) {
    unsigned count = round < 2 ? held : 3;
    for (unsigned k = 0; k < count; ++k) env.send(env.book.insert_day(handle++, 0, env.cycle()));
    env.send(Event::close(0));
    env.wait_events_sent();
    env.send(Event::roll(env.model.date() + 1, 0));
    expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL with one closed bucket");
  }
  env.run(200);
  expect_pool(env, closed - 1, "with the bucket 0 lists waiting");

  // Close the buckets of the test
  const unsigned date_now = env.model.date();
  std::vector<unsigned> gtd;
  for (unsigned k = 0; k < 4; ++k) {
    env.send(env.book.insert_gtd(handle, date_now + 1, env.cycle()));
    gtd.push_back(handle++);
  }
  for (unsigned b = 0; b < closed; ++b) {
    for (unsigned k = 0; k < 3; ++k) env.send(env.book.insert_day(handle++, b, env.cycle()));
    env.send(Event::close(b));
  }
  env.wait_events_sent();
  env.run(200);
  const uint32_t closed_mask = (1u << closed) - 1;
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~closed_mask, "BUCKETS before the ROLL");
  expect_pool(env, closed - 1, "one short of the closed buckets");

  // One list short
  const unsigned named = unsigned(env.rng() % closed);
  env.send(Event::roll(date_now + 1, named));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrRollPool, "ROLL one pool list short");
  env.send(Event::day_order(mg::kInsert, 60000, 1, named));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrSessionClosed, "DAY insert after the rejected ROLL");
  env.send(Event::gtd_order(mg::kInsert, 60001, 1, date_now + 33));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrDateRange, "GTD insert past the unchanged ring");
  env.send(env.book.insert_gtd(handle++, date_now + 32, env.cycle()));
  expect_outcome(env, newest(env), mg::kEffect, 0, "GTD insert at the end of the unchanged ring");
  env.run(200);
  expect_reg(env, MG_GTD_DATE, date_now, "DATE after the rejected ROLL");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~closed_mask, "BUCKETS after the rejected ROLL");
  expect_pool(env, closed - 1, "after the rejected ROLL");
  env.drain_errlog();

  // Let the oldest list drain, and no other
  uint64_t granted = 0;
  env.on_request = [&](uint64_t, const mg::Request&, uint32_t) {
    if (++granted == held) env.set_grant(Grant::kOff);
  };
  env.set_grant(Grant::kAlways);
  env.wait_until([&] { return granted >= held; }, 40000, "the oldest CLOSE list to drain");
  env.run(300);
  env.on_request = nullptr;
  expect_pool(env, closed, "with the oldest list drained");

  // Exactly enough
  env.send(Event::roll(date_now + 1, named));
  expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL with as many free lists as closed buckets");
  env.run(200);
  expect_reg(env, MG_GTD_DATE, (date_now + 1) & 0xFFFF, "DATE after the ROLL");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after the ROLL");
  expect_pool(env, 0, "after the ROLL");
  env.send(env.book.insert_gtd(handle++, date_now + 33, env.cycle()));
  expect_outcome(env, newest(env), mg::kEffect, 0, "GTD insert for the new ring date");
  env.send(env.book.insert_day(handle++, named, env.cycle()));
  expect_outcome(env, newest(env), mg::kEffect, 0, "DAY insert into the reopened bucket");

  // Drain it all, then close the bucket that took the GTD orders
  env.set_grant(Grant::kAlways);
  env.quiesce();
  expect_pool(env, free_lists, "with every list drained");
  RequestLog log;
  log.attach(env);
  env.send(Event::close(named));
  env.quiesce();
  std::vector<unsigned> gtd_seen = handles_of(log, mg::kGtd);
  expect_sequence(gtd_seen, gtd, "GTD orders of the rolled date");
  env.final_checks();
}

// A ROLL that breaks ROLL_POOL together with ROLL_DATE or ROLL_OPEN gets
// the earlier code. The grant is withheld, so bucket 0's CLOSE lists wait
// and hold the pool empty with two other buckets closed.
void test_roll_precedence(Env& env) {
  const unsigned today = 300;
  start(env, 5000, today);
  env.set_grant(Grant::kOff);
  const unsigned free_lists = unsigned(env.model.params().pool - env.model.params().bound_lists());
  unsigned handle = 0;

  // Empty the pool
  for (unsigned round = 0; round < free_lists; ++round) {
    unsigned count = round == 0 ? 70 : 3;
    for (unsigned k = 0; k < count; ++k) env.send(env.book.insert_day(handle++, 0, env.cycle()));
    env.send(Event::close(0));
    env.wait_events_sent();
    env.send(Event::roll(env.model.date() + 1, 0));
    expect_outcome(env, newest(env), mg::kEffect, 0, format("ROLL %u of bucket 0", round));
  }
  env.run(200);
  expect_reg(env, MG_GTD_POOL, 0, "POOL with the bucket 0 lists waiting");

  // Two more buckets closed
  const unsigned closed[2] = {1 + unsigned(env.rng() % 3), 4 + unsigned(env.rng() % 4)};
  uint32_t mask = 0xFF;
  for (unsigned b : closed) {
    for (unsigned k = 0; k < 2; ++k) env.send(env.book.insert_day(handle++, b, env.cycle()));
    env.send(Event::close(b));
    mask &= ~(1u << b);
  }
  env.wait_events_sent();
  env.run(200);
  expect_reg(env, MG_GTD_BUCKETS, mask, "BUCKETS with two buckets closed");
  std::vector<unsigned> open;
  for (unsigned b = 0; b < 8; ++b)
    if (mask >> b & 1) open.push_back(b);

  // Each ROLL breaks the pool rule as well
  const unsigned date = env.model.date();
  auto any_open = [&] { return open[env.rng() % open.size()]; };
  struct Case {
    Event event;
    unsigned code;
    std::string why;
  };
  std::vector<Case> cases = {
      {Event::roll((date + 1) & 0xFFFF, any_open()), mg::kErrRollOpen, "ROLL of D+1 naming an open bucket"},
      {Event::roll((date + 1) & 0xFFFF, any_open()), mg::kErrRollOpen, "ROLL of D+1 naming an open bucket"},
      {Event::roll((date + 2) & 0xFFFF, closed[0]), mg::kErrRollDate, "ROLL of D+2 naming a closed bucket"},
      {Event::roll(date, closed[1]), mg::kErrRollDate, "ROLL of D naming a closed bucket"},
      {Event::roll((date - 3) & 0xFFFF, closed[0]), mg::kErrRollDate, "ROLL of D-3 naming a closed bucket"},
      {Event::roll((date + 2) & 0xFFFF, any_open()), mg::kErrRollDate, "ROLL of D+2 naming an open bucket"},
      {Event::roll((date + 1) & 0xFFFF, closed[1]), mg::kErrRollPool, "ROLL of D+1 naming a closed bucket"},
  };
  std::shuffle(cases.begin(), cases.end(), env.rng);
  for (const Case& c : cases) {
    env.send(c.event);
    expect_outcome(env, newest(env), mg::kRejected, c.code, c.why + " with the pool empty");
  }
  env.run(200);
  env.drain_errlog();
  expect_reg(env, MG_GTD_DATE, date, "DATE after the rejected ROLLs");
  expect_reg(env, MG_GTD_BUCKETS, mask, "BUCKETS after the rejected ROLLs");
  expect_reg(env, MG_GTD_POOL, 0, "POOL after the rejected ROLLs");
  env.check_counters();

  // With the lists drained the ROLL goes through
  env.set_grant(Grant::kAlways);
  env.quiesce();
  uint32_t pool = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle());
  if (!expect.contains(pool)) throw Fail(format("POOL = %u after the drain, model expects %s", pool, expect.text().c_str()));
  env.send(Event::roll((date + 1) & 0xFFFF, closed[0]));
  expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL of D+1 with the pool refilled");
  env.run(200);
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after the ROLL");
  env.final_checks();
}

// Trading dates across 0xFFFF to 0x0000. GTD orders are filed on every ring
// date around the wrap, and 40 CLOSE and ROLL pairs carry D through it. Each
// CLOSE after a ROLL must send exactly the GTD orders of the new date, in
// insertion order and with the date as key, and then the DAY order of the
// bucket. Inserts for D and for D + 33 are rejected at every step.
void test_roll_date_wrap(Env& env) {
  const unsigned first = 0x10000u - 2 - unsigned(env.options.seed % 3);
  start(env, 5000, first);
  env.book.timing = {2, 10, true};
  RequestLog log;
  log.attach(env);
  std::map<unsigned, std::vector<unsigned>> gtd;
  unsigned handle = 0;
  auto insert_gtd = [&](unsigned date) {
    date &= 0xFFFF;
    env.send(env.book.insert_gtd(handle, date, env.cycle()));
    gtd[date].push_back(handle++);
  };

  std::vector<unsigned> offsets;
  for (unsigned offset = 1; offset <= 32; ++offset) offsets.insert(offsets.end(), 2, offset);
  std::shuffle(offsets.begin(), offsets.end(), env.rng);
  for (unsigned offset : offsets) insert_gtd(first + offset);
  env.wait_events_sent();

  for (unsigned round = 0; round < 40; ++round) {
    const unsigned bucket = round % 8;
    const unsigned date = (env.model.date() + 1) & 0xFFFF;
    size_t seen_from = log.seen.size();
    env.send(Event::close(bucket));
    env.send(Event::roll(date, bucket));
    expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL of D + 1");
    insert_gtd(date + 32);
    if (env.rng() % 2) insert_gtd(date + 1 + env.rng() % 32);
    env.send(Event::gtd_order(mg::kInsert, 60000, 1, date));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrDateRange, "GTD insert for D");
    env.send(Event::gtd_order(mg::kInsert, 60001, 1, (date + 33) & 0xFFFF));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrDateRange, "GTD insert for D + 33");
    unsigned day = handle++;
    env.send(env.book.insert_day(day, bucket, env.cycle()));
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.wait_until([&] { return env.model.undrained_closes() == 0 && env.outstanding() == 0; }, 20000,
                   "the CLOSE lists to drain");
    env.run(100);
    expect_reg(env, MG_GTD_DATE, date, "DATE after the ROLL");

    std::vector<unsigned> expected = gtd[date];
    expected.push_back(day);
    std::vector<unsigned> seen;
    for (size_t k = seen_from; k < log.seen.size(); ++k) {
      const mg::Request& q = log.seen[k].second;
      seen.push_back(q.handle);
      uint32_t key = q.cls == mg::kGtd ? date : bucket;
      if (q.cls != (q.handle == day ? mg::kDay : mg::kGtd) || q.key != key)
        throw Fail(format("h=%u requested with class %u and key 0x%x after the ROLL of 0x%04x", q.handle, q.cls, q.key,
                          date));
    }
    expect_sequence(seen, expected, format("CLOSE %u after the ROLL of 0x%04x", bucket, date));
    gtd.erase(date);
    env.drain_errlog();
  }
  if (env.model.date() != ((first + 40) & 0xFFFF)) throw Fail("DATE did not advance through 40 rolls");
  env.info(format("DATE from 0x%04x to 0x%04x, %zu requests checked", first, env.model.date(), log.seen.size()));
  env.final_checks();
}

// CLOSEs of empty buckets that wait for close ticks ahead keep their pool
// lists, so a ROLL behind them takes fresh lists and POOL stays low until
// each waiting CLOSE leaves the close FIFO. POOL is read against the model
// after each step and at every tick up to the last close tick.
void test_pool_empty_close(Env& env) {
  static const unsigned kClosed[3] = {1, 3, 8};
  const unsigned closed = kClosed[env.options.seed % 3];
  start(env, 5000, 300);
  env.book.timing = {2, 10, true};
  uint64_t rate = freeze_time(env);
  uint64_t cur = env.model.cur_lo();
  expect_pool(env, "at the start");

  std::vector<unsigned> buckets = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(buckets.begin(), buckets.end(), env.rng);
  buckets.resize(closed);
  uint64_t tick = cur + 20;
  for (int round = 0; round < 3; ++round) {
    for (unsigned b : buckets) {
      tick += 3 + env.rng() % 5;
      env.send(Event::close(b, expiry_in(env, tick)));
      expect_outcome(env, newest(env), mg::kEffect, 0, "CLOSE of an empty bucket for a tick ahead");
    }
    env.run(200);
    expect_pool(env, format("with %u empty CLOSEs waiting, round %d", closed, round).c_str());
    const unsigned named = buckets[env.rng() % closed];
    env.send(Event::roll(env.model.date() + 1, named));
    env.wait_events_sent();
    env.run(200);
    expect_pool(env, format("after the ROLL of round %d", round).c_str());
    expect_reg(env, MG_GTD_BUCKETS, env.model.buckets_open_mask(), "BUCKETS after the ROLL");
    env.drain_errlog();
  }

  // One tick at a time through the close ticks. The model knows POOL only
  // for a cur it has seen, so cur is read before every POOL read. We then
  // wait 64 cycles, because the list of a CLOSE due at that tick comes back
  // a few cycles after CUR_TICK shows the tick and the model has no window
  // for that.
  uint64_t reads = 0;
  for (uint64_t t = cur + 1; t <= tick + 2; ++t) {
    env.jump_time(t * kNsPerTick + 1);
    env.settle_time();
    sync_cur(env, 16);
    env.run(64);
    expect_pool(env, format("with cur at %" PRIu64 " and the last close tick %" PRIu64, t, tick).c_str());
    ++reads;
  }
  env.info(format("%" PRIu64 " POOL reads while the closes left", reads));
  env.set_time_rate(rate);
  env.send(Event::close(buckets[0]));
  env.wait_events_sent();
  env.final_checks();
}

}  // namespace tb
