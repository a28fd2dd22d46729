// TIME orders and CLOSEs near cur while now_tick is 2^49 ns away from it

#include <algorithm>
#include <cinttypes>
#include <map>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

constexpr uint64_t kStartNs = 1ull << 50;
constexpr uint64_t kStepNs = 1ull << 49;
constexpr unsigned kSpare = 15;

// Time stands at ns through reset and initialization, so the enable sets cur
// to its tick
uint64_t start_far(Env& env, uint64_t ns) {
  env.set_time_rate(0);
  uint64_t at = env.jump_time(ns);
  env.run(at - env.cycle() + 100);
  start(env, 0);
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  if (cur != ns / kNsPerTick)
    throw Fail(format("CUR_TICK %" PRIu64 " after the enable at time_ns %" PRIu64 ", expected %" PRIu64, cur, ns,
                      ns / kNsPerTick));
  return cur;
}

uint64_t read_now_tick(Env& env) {
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO);
  uint64_t hi = env.read(MG_GTD_NOW_TICK_HI);
  uint64_t again = env.read(MG_GTD_NOW_TICK_LO);
  if (again != lo) hi = env.read(MG_GTD_NOW_TICK_HI);
  return (hi & Env::kTickHighMask) << 32 | again;
}

// now_tick must follow any step within 1,024 cycles
void step_far(Env& env, uint64_t ns, const char* what) {
  uint64_t at = env.jump_time(ns);
  env.run(at - env.cycle() + 1024);
  uint64_t now = read_now_tick(env);
  if (now != ns / kNsPerTick)
    throw Fail(format("NOW_TICK %" PRIu64 " 1,024 cycles after the %s, expected %" PRIu64, now, what, ns / kNsPerTick));
}

struct Expected {
  uint64_t index;
  unsigned code;
  const char* what;
};

// Sends an event whose outcome the model must know for sure, as the test means it
void sure(Env& env, std::vector<Expected>& expected, const Event& event, unsigned code, const char* what) {
  env.send(event);
  uint64_t index = newest(env);
  expect_outcome(env, index, code ? mg::kRejected : mg::kEffect, code, what);
  expected.push_back({index, code, what});
}

void expect_codes(Env& env, std::vector<Expected>& expected) {
  std::map<uint64_t, unsigned> codes = drain_codes(env);
  for (const Expected& e : expected) {
    unsigned code = code_of(codes, e.index);
    if (code != e.code)
      throw Fail(format("%s (ev#%" PRIu64 "): log code %u, expected %u", e.what, e.index, code, e.code));
  }
  expected.clear();
}

void expect_buckets(Env& env) {
  uint32_t buckets = env.read(MG_GTD_BUCKETS);
  if (buckets != env.model.buckets_open_mask())
    throw Fail(format("BUCKETS = 0x%x, model expects 0x%x", buckets, env.model.buckets_open_mask()));
}

std::vector<unsigned> handles_of(const RequestLog& log) {
  std::vector<unsigned> handles;
  for (const auto& entry : log.seen) handles.push_back(entry.second.handle);
  return handles;
}

void wait_requests(Env& env, const RequestLog& log, size_t count, uint64_t limit, const char* what) {
  env.wait_until([&] { return log.seen.size() >= count; }, limit, what);
}

void expect_keys(const RequestLog& log, const std::map<unsigned, uint64_t>& ticks) {
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    auto it = ticks.find(q.handle);
    if (q.cls == mg::kTime && it != ticks.end() && q.key != uint32_t(it->second))
      throw Fail(format("h=%u for tick %" PRIu64 " requested with key %u", q.handle, it->second, q.key));
  }
}

// An event the model leaves open to ELAPSED, which the test expects filed
void open_filed(Env& env, uint64_t index, const char* what) {
  const mg::EventRecord& r = env.model.record(index);
  if (!(r.possible & mg::kEffect))
    throw Fail(format("%s: the model takes ev#%" PRIu64 " %s as %s, the test expects it filed", what, index,
                      r.event.text().c_str(), mg::error_name(r.code)));
}

}  // namespace

// now_tick 2^49 ns behind cur. Every judgement is against cur, so TIME orders
// and closes just ahead of cur are filed or wait, and the horizon counts from
// cur. Time then comes back just past cur and the orders leave in order.
void test_far_time_backward(Env& env) {
  const uint64_t horizon = env.model.params().horizon();
  const uint64_t cur = start_far(env, kStartNs);
  RequestLog log;
  log.attach(env);

  step_far(env, kStartNs - kStepNs, "backward step");
  const uint64_t back = (kStartNs - kStepNs) / kNsPerTick;
  if (env.read_cur_tick() != cur) throw Fail("CUR_TICK moved on the backward step");
  if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP) throw Fail("CATCHING_UP set after the backward step");

  // Late closes
  std::vector<Expected> expected;
  std::vector<unsigned> late = {0, 1, 2, 3};
  for (unsigned h : late) sure(env, expected, env.book.insert_day(h, h / 2, env.cycle()), 0, "DAY insert");
  sure(env, expected, Event::close(0, expiry_in(env, cur - 3)), 0, "CLOSE 0 three ticks before cur");
  sure(env, expected, Event::close(1, cur * kNsPerTick), 0, "CLOSE 1 at cur");
  env.run(150);
  expect_codes(env, expected);
  wait_requests(env, log, late.size(), 5000, "the requests of the late closes");
  expect_sequence(handles_of(log), late, "late closes");
  wait_answered(env, Port::kEmpty, 5000);
  env.run(200);
  sure(env, expected, Event::roll(env.model.date() + 1, 0), 0, "ROLL reopening both buckets");

  // TIME inserts
  std::vector<std::pair<uint64_t, unsigned>> timed;
  auto filed = [&](unsigned h, uint64_t tick, const char* what) {
    sure(env, expected, env.book.insert_time(h, expiry_in(env, tick), env.cycle()), 0, what);
    timed.push_back({tick, h});
  };
  filed(4, cur + 5, "INSERT at cur + 5");
  filed(5, cur + 6, "INSERT at cur + 6");
  filed(6, cur + 7, "INSERT at cur + 7");
  filed(7, cur + 1, "INSERT at cur + 1");
  sure(env, expected, env.book.insert_time(8, expiry_in(env, cur + horizon - 1), env.cycle()), 0,
       "INSERT at cur + H - 1");
  sure(env, expected, Event::time_order(mg::kInsert, kSpare, 1, cur * kNsPerTick), mg::kErrElapsed, "INSERT at cur");
  sure(env, expected, Event::time_order(mg::kInsert, kSpare, 1, expiry_in(env, cur + horizon)), mg::kErrPastHorizon,
       "INSERT at cur + H");
  sure(env, expected, Event::time_order(mg::kInsert, kSpare, 1, expiry_in(env, back + 5)), mg::kErrElapsed,
       "INSERT five ticks past now_tick");

  // AMENDs
  filed(9, cur + 9, "INSERT at cur + 9");
  sure(env, expected, env.book.insert_time(10, expiry_in(env, cur + 10), env.cycle()), 0, "INSERT at cur + 10");
  filed(11, cur + 11, "INSERT at cur + 11");
  sure(env, expected, Event::time_order(mg::kAmend, 9, env.book.find(9)->gen, expiry_in(env, cur + horizon)),
       mg::kErrPastHorizon, "AMEND to cur + H");
  sure(env, expected, env.book.amend(10, far_time(env, cur + 3)), 0, "AMEND to cur + 3");
  timed.push_back({cur + 3, 10});
  sure(env, expected, Event::time_order(mg::kAmend, 11, env.book.find(11)->gen, cur * kNsPerTick), mg::kErrElapsed,
       "AMEND to cur");

  // Closes ahead of cur
  std::vector<unsigned> day = {12, 13};
  for (unsigned h : day) sure(env, expected, env.book.insert_day(h, 0, env.cycle()), 0, "DAY insert");
  sure(env, expected, Event::close(0, expiry_in(env, cur + 6)), 0, "CLOSE 0 at cur + 6");
  sure(env, expected, Event::close(1, expiry_in(env, cur + horizon)), mg::kErrPastHorizon, "CLOSE 1 at cur + H");
  sure(env, expected, Event::close(1, expiry_in(env, cur + horizon - 1)), 0, "CLOSE 1 at cur + H - 1");
  env.run(150);
  expect_codes(env, expected);
  if (log.seen.size() != late.size())
    throw Fail(format("h=%u requested with now_tick behind cur", log.seen.back().second.handle));
  expect_buckets(env);
  if (env.read_cur_tick() != cur) throw Fail("CUR_TICK moved with now_tick behind it");

  // Back past cur
  step_far(env, (cur + 12) * kNsPerTick + 1, "step back past cur");
  std::vector<unsigned> order = late;
  for (unsigned h : close_order(timed, cur + 6, day)) order.push_back(h);
  wait_requests(env, log, order.size(), 20000, "the requests after time passed cur");
  env.final_checks();
  expect_sequence(handles_of(log), order, "requests after time passed cur");
  std::map<unsigned, uint64_t> ticks;
  for (const auto& t : timed) ticks[t.second] = t.first;
  expect_keys(log, ticks);
}

// Orders just ahead of cur with now_tick 2^49 ns behind it, then a step to
// 2^49 ns past the start. While cur catches up, orders and a close a little
// ahead of it are filed and leave when cur reaches them, and a close behind
// it is late.
void test_far_time_forward(Env& env) {
  const uint64_t horizon = env.model.params().horizon();
  const uint64_t start_tick = start_far(env, kStartNs);
  RequestLog log;
  log.attach(env);
  std::vector<Expected> expected;
  sure(env, expected, env.book.insert_day(0, 1, env.cycle()), 0, "DAY insert");
  sure(env, expected, env.book.insert_day(1, 0, env.cycle()), 0, "DAY insert");
  sure(env, expected, env.book.insert_day(2, 0, env.cycle()), 0, "DAY insert");

  step_far(env, kStartNs - kStepNs, "backward step");
  std::vector<unsigned> order;
  for (unsigned h = 3; h < 6; ++h) {
    sure(env, expected, env.book.insert_time(h, expiry_in(env, start_tick + 2 + h), env.cycle()), 0,
         "INSERT just ahead of cur after the backward step");
    order.push_back(h);
  }
  env.run(150);
  expect_codes(env, expected);

  step_far(env, kStartNs + kStepNs, "forward step");
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP)) throw Fail("CATCHING_UP clear during the catch-up");
  wait_requests(env, log, order.size(), 1000, "the requests of the orders inserted after the backward step");

  // Ahead of cur and behind it, sent back to back
  const uint64_t cur = env.read_cur_tick();
  const uint64_t ahead = cur + std::min<uint64_t>(200000, horizon / 2);
  uint64_t first = env.model.events_seen();
  env.send(Event::close(1, expiry_in(env, cur - 5)));
  env.send(Event::time_order(mg::kInsert, kSpare, 1, expiry_in(env, cur - 5)));
  std::vector<std::pair<uint64_t, unsigned>> timed = {{ahead, 6}, {ahead + 1, 7}, {ahead + 2, 8}};
  env.send(env.book.insert_time(6, expiry_in(env, ahead), env.cycle()));
  env.send(env.book.insert_time(7, expiry_in(env, ahead + 1), env.cycle()));
  env.send(Event::close(0, expiry_in(env, ahead + 1)));
  env.send(env.book.insert_time(8, expiry_in(env, ahead + 2), env.cycle()));
  uint64_t last = newest(env);
  const uint64_t last_beat = env.model.record(last).cycle;
  env.run(last_beat + 70 - env.cycle());
  const uint64_t after = env.read_cur_tick();
  if (after >= ahead)
    throw Fail(format("cur reached %" PRIu64 " within 70 cycles of the last beat, the orders at %" PRIu64
                      " may have elapsed",
                      after, ahead));
  // The model leaves the orders ahead open to ELAPSED, because nothing bounds
  // how fast cur catches up. CUR_TICK read after their issue bounds cur, so
  // we demand them filed.
  expected = {{first, 0, "CLOSE 1 five ticks behind cur"},
              {first + 1, mg::kErrElapsed, "INSERT five ticks behind cur"},
              {first + 2, 0, "INSERT ahead of cur"},
              {first + 3, 0, "INSERT ahead of cur"},
              {first + 4, 0, "CLOSE 0 ahead of cur"},
              {first + 5, 0, "INSERT ahead of cur"}};
  expect_outcome(env, first, mg::kEffect, 0, "CLOSE 1 five ticks behind cur");
  expect_outcome(env, first + 1, mg::kRejected, mg::kErrElapsed, "INSERT five ticks behind cur");
  expect_outcome(env, first + 4, mg::kEffect, 0, "CLOSE 0 ahead of cur");
  expect_codes(env, expected);

  order.push_back(0);
  for (unsigned h : close_order(timed, ahead + 1, {1, 2})) order.push_back(h);
  wait_requests(env, log, order.size(), 200000, "the requests of the orders ahead of cur");
  env.run(2000);
  wait_answered(env, Port::kEmpty, 5000);
  expect_sequence(handles_of(log), order, "requests during the catch-up");
  std::map<unsigned, uint64_t> ticks;
  for (const auto& t : timed) ticks[t.second] = t.first;
  for (unsigned h = 3; h < 6; ++h) ticks[h] = start_tick + 2 + h;
  expect_keys(log, ticks);
  env.check_counters();
  expect_buckets(env);
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP)) throw Fail("CATCHING_UP clear before cur caught up");
  env.info(format("cur %" PRIu64 " when the orders at %" PRIu64 " were sent, %" PRIu64 " 70 cycles after", cur, ahead,
                  after));
}

// Two orders due in the start page with the grant withheld, then a step to
// 2^49 ns past the start. cur must stop at the last tick of that page, so it
// is known while now_tick is far ahead, and the boundaries of ELAPSED and of
// the late CLOSE are judged against it.
void test_far_time_held(Env& env) {
  const uint64_t horizon = env.model.params().horizon();
  const uint64_t start_tick = start_far(env, kStartNs);
  // A level 0 page holds 256 ticks at full size and 4 at the small size, so
  // edge ends the page of due at both
  const uint64_t edge = (start_tick + 5) | 255;
  const uint64_t due = edge - 3;
  RequestLog log;
  log.attach(env);
  env.set_grant(Grant::kOff);

  // Orders that wait behind the held list
  std::vector<Expected> expected;
  sure(env, expected, env.book.insert_day(0, 0, env.cycle()), 0, "DAY insert into bucket 0");
  sure(env, expected, env.book.insert_day(1, 1, env.cycle()), 0, "DAY insert into bucket 1");
  for (unsigned h = 2; h < 4; ++h)
    sure(env, expected, env.book.insert_time(h, expiry_in(env, due), env.cycle()), 0, "INSERT before the page end");
  env.run(150);
  expect_codes(env, expected);

  // Hold at the page end
  step_far(env, kStartNs + kStepNs, "forward step");
  uint64_t cur = env.read_cur_tick();
  for (int polls = 0; cur < edge; ++polls) {
    if (polls > 1000) throw Fail(format("CUR_TICK %" PRIu64 " after the forward step, expected %" PRIu64, cur, edge));
    env.run(32);
    cur = env.read_cur_tick();
  }
  if (cur != edge)
    throw Fail(format("CUR_TICK %" PRIu64 " left the page of tick %" PRIu64 " with its due list waiting", cur, due));
  env.run(2000);
  if (env.read_cur_tick() != edge) throw Fail("CUR_TICK moved on with the grant withheld");
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP)) throw Fail("CATCHING_UP clear while cur is held");

  // Judged against the held tick
  uint64_t first = env.model.events_seen();
  env.send(Event::time_order(mg::kInsert, kSpare, 1, expiry_in(env, edge)));
  env.send(Event::close(0, expiry_in(env, edge)));
  env.send(Event::close(1, expiry_in(env, edge + 1)));
  env.send(env.book.insert_time(4, expiry_in(env, edge + 1), env.cycle()));
  env.send(env.book.insert_time(5, expiry_in(env, edge + horizon - 1), env.cycle()));
  uint64_t last = newest(env);
  env.run(env.model.record(last).cycle + 70 - env.cycle());
  if (env.read_cur_tick() != edge) throw Fail("CUR_TICK moved while the events at the page end issued");
  // The model bounds cur only by time_ns and CUR_TICK, so it leaves the two
  // orders ahead of cur open to ELAPSED. CUR_TICK read before and after their
  // issue pins cur, so we demand them filed.
  expect_outcome(env, first, mg::kRejected, mg::kErrElapsed, "INSERT at cur");
  expect_outcome(env, first + 1, mg::kEffect, 0, "CLOSE 0 at cur");
  expect_outcome(env, first + 2, mg::kEffect, 0, "CLOSE 1 at cur + 1");
  open_filed(env, first + 3, "INSERT at cur + 1");
  open_filed(env, first + 4, "INSERT at cur + H - 1");
  expected = {{first, mg::kErrElapsed, "INSERT at cur"},
              {first + 1, 0, "CLOSE 0 at cur"},
              {first + 2, 0, "CLOSE 1 at cur + 1"},
              {first + 3, 0, "INSERT at cur + 1"},
              {first + 4, 0, "INSERT at cur + H - 1"}};
  expect_codes(env, expected);
  if (!log.seen.empty()) throw Fail("a request was taken with the grant withheld");

  // Time back past the page, then the grant
  step_far(env, (edge + 10) * kNsPerTick + 1, "backward step");
  if (env.read_cur_tick() != edge) throw Fail("CUR_TICK moved on the backward step");
  env.set_grant(Grant::kAlways);
  std::vector<unsigned> order = {2, 3, 0, 4, 1};
  wait_requests(env, log, order.size(), 5000, "the requests around the page end");
  env.run(2000);
  wait_answered(env, Port::kEmpty, 5000);
  expect_sequence(handles_of(log), order, "requests after the grant");
  std::map<unsigned, uint64_t> ticks = {{2, due}, {3, due}, {4, edge + 1}, {5, edge + horizon - 1}};
  expect_keys(log, ticks);
  sync_cur(env, 32);
  cur = env.read_cur_tick();
  if (cur != edge + 10)
    throw Fail(format("CUR_TICK %" PRIu64 " after catching up, expected %" PRIu64, cur, edge + 10));

  // The order at cur + H - 1, where its tick is in reach
  if (horizon <= 1u << 16) {
    order.push_back(5);
    step_far(env, (edge + horizon + 2) * kNsPerTick + 1, "step past cur + H");
    wait_requests(env, log, order.size(), 20000, "the request at cur + H - 1");
    env.run(2000);
    wait_answered(env, Port::kEmpty, 5000);
    expect_sequence(handles_of(log), order, "requests after the step past cur + H");
    expect_keys(log, ticks);
  }
  env.check_counters();
  expect_buckets(env);
}

}  // namespace tb
