// Sessions, CLOSE and ROLL, and trading dates

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <numeric>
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

// More waiting closes than buckets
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

  // Close ticks out of stream order, so later closes also chain behind earlier ones
  auto close_ticks = [&](uint64_t base, unsigned count) {
    std::vector<uint64_t> ticks;
    for (unsigned b = 0; b < count; ++b) ticks.push_back(base + 20 * b);
    std::shuffle(ticks.begin(), ticks.end(), env.rng);
    return ticks;
  };
  auto first_ticks = close_ticks(cur + 100, 8);
  auto second_ticks = close_ticks(cur + 300, 8);
  auto third_ticks = close_ticks(cur + 500, 4);
  unsigned handle = 1000;
  for (const auto* ticks : {&first_ticks, &second_ticks, &third_ticks})
    for (uint64_t t : *ticks) {
      insert_time(env, handle++, t);
      insert_time(env, handle++, t + 1);
    }
  auto close_at = [&](uint64_t tick) { return (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick; };

  // Eight closes wait
  for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b, close_at(first_ticks[b])));
  env.wait_events_sent();
  env.run(200);
  if (env.model.waiting_closes() != 8) throw Fail("the model does not hold eight waiting closes");
  if (!log.seen.empty()) throw Fail(format("h=%u requested while every close waits", log.seen[0].second.handle));

  // Each close of the second set makes the oldest waiting one due, back to back
  env.send(Event::roll(date + 1, 0));
  auto second_day = insert_day(100);
  env.wait_events_sent();
  env.run(100);
  for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b, close_at(second_ticks[b])));
  env.wait_events_sent();
  std::vector<unsigned> expected;
  for (const auto& list : first_day) expected.insert(expected.end(), list.begin(), list.end());
  env.wait_until([&] { return log.seen.size() >= expected.size(); }, 20000, "the orders of the eight forced closes");
  env.run(500);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  expect_sequence(seen, expected, "closes made due by the second set");
  env.info(format("first set drained %" PRIu64 " cycles after the last CLOSE",
                  log.seen.back().first - env.model.last_event_cycle()));

  // With time running, four more closes each make one of the second set due,
  // ahead of a TIME order a few ticks on
  env.send(Event::roll(date + 2, 0));
  insert_day(200);
  env.wait_events_sent();
  env.run(200);
  env.set_time_rate(rate);
  for (unsigned b = 0; b < 4; ++b) {
    env.run(400);
    sync_cur(env, 32);
    size_t before = log.seen.size();
    insert_time(env, handle++, safe_tick(env) + 3);
    env.send(Event::close(b, close_at(third_ticks[b])));
    env.wait_events_sent();
    env.wait_until([&] {
      size_t day = 0;
      for (size_t i = before; i < log.seen.size(); ++i) day += log.seen[i].second.cls == mg::kDay;
      return day >= 3;
    }, 20000, format("the orders of bucket %u, made due by CLOSE %u of the third set", b, b));
    std::vector<unsigned> day;
    for (size_t i = before; i < log.seen.size(); ++i)
      if (log.seen[i].second.cls == mg::kDay) day.push_back(log.seen[i].second.handle);
    expect_sequence(day, second_day[b], format("CLOSE %u of the second set, made due by the third", b));
    if (env.now_tick() >= second_ticks[b])
      throw Fail(format("the forced close of bucket %u was only drained at its own close tick", b));
  }

  // The rest drain at their close ticks
  uint64_t last = std::max(*std::max_element(second_ticks.begin(), second_ticks.end()),
                           *std::max_element(third_ticks.begin(), third_ticks.end()));
  env.wait_events_sent();
  uint64_t at = env.jump_time((last + 3) * kNsPerTick + 1);
  env.run(at - env.cycle() + 100);
  env.final_checks();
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

}  // namespace tb
