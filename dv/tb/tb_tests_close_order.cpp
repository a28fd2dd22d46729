// Order of CLOSE lists against each other and against the ticks

#include <cinttypes>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Ticks ahead of cur that every size can file, since the small horizon is 256
constexpr uint64_t kNear = 10, kEarly = 50, kMiddle = 150, kLate = 200, kLater = 220;

// Handles below 16 fit the small node RAM
enum : unsigned { kDay0 = 1, kDay1 = 2, kTime1 = 3, kTime2 = 4, kVictim = 5, kDayAfter = 6 };

struct CloseBench {
  Env& env;
  RequestLog log;
  uint64_t cur = 0;

  explicit CloseBench(Env& e) : env(e) {
    start(env, 0, 40);
    env.book.timing = {2, 40, true};
    sync_cur(env, 32);
    cur = env.model.cur_lo();
    if (kLater >= env.model.params().horizon())
      throw Fail(format("the test's close ticks lie past the horizon of %" PRIu64 " ticks", env.model.params().horizon()));
    log.attach(env);
  }

  uint64_t close_ns(uint64_t tick) { return (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick; }

  void insert_day(unsigned handle, unsigned bucket) { env.send(env.book.insert_day(handle, bucket, env.cycle())); }

  // time_ns steps into the tick and stands there
  void step_time(uint64_t tick) {
    env.wait_events_sent();
    uint64_t at = env.jump_time(tick * kNsPerTick + 1);
    if (at > env.cycle()) env.run(at - env.cycle());
  }

  std::vector<unsigned> handles() const {
    std::vector<unsigned> seen;
    for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
    return seen;
  }

  // Exactly these requests while time stands still
  void expect_still(const std::vector<unsigned>& expected, uint64_t cycles, const std::string& what) {
    env.wait_until([&] { return log.seen.size() >= expected.size(); }, cycles, what);
    env.run(cycles);
    expect_sequence(handles(), expected, what);
  }
};

}  // namespace

// A CLOSE that is late behind one that waits for a tick far ahead is due at
// once, and nothing else is requested while time stands still
void test_close_late_behind(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  bench.insert_day(kDay0, 0);
  bench.insert_day(kDay1, 1);
  insert_time(env, kTime1, c + kNear);
  insert_time(env, kTime2, c + kMiddle);
  env.send(Event::close(0, bench.close_ns(c + kLate)));
  env.send(Event::close(1));
  env.wait_events_sent();
  uint64_t taken = env.model.record(newest(env)).cycle;
  bench.expect_still({kDay1}, 3000, "the late CLOSE's order with time standing still");
  env.info(format("late CLOSE's order rose %" PRIu64 " cycles after its last beat", bench.log.seen[0].first - taken));

  bench.step_time(c + kLate + 1);
  env.wait_until([&] { return bench.log.seen.size() >= 4; }, 20000, "the orders once time passes the close tick");
  env.final_checks();
  expect_sequence(bench.handles(), {kDay1, kTime1, kTime2, kDay0}, "a late CLOSE behind a waiting one");
}

// Waiting closes leave by close tick, the later CLOSE first here
void test_close_tick_order(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  bench.insert_day(kDay0, 0);
  bench.insert_day(kDay1, 1);
  insert_time(env, kTime1, c + kMiddle);
  env.send(Event::close(0, bench.close_ns(c + kLate)));
  env.send(Event::close(1, bench.close_ns(c + kEarly)));
  env.wait_events_sent();
  bench.expect_still({}, 1000, "no request before the first close tick");

  bench.step_time(c + kEarly + 1);
  bench.expect_still({kDay1}, 3000, format("time standing at tick %" PRIu64 ", past the earlier close tick", c + kEarly + 1));

  bench.step_time(c + kLate + 1);
  env.wait_until([&] { return bench.log.seen.size() >= 3; }, 20000, "the orders once time passes both close ticks");
  env.final_checks();
  expect_sequence(bench.handles(), {kDay1, kTime1, kDay0}, "waiting closes out of stream order");
}

// Every bucket waits for one close tick, then a ROLL reopens them and one
// more CLOSE waits. None of them is made due before its close tick.
void test_close_no_forced(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  const unsigned buckets = unsigned(env.model.params().sessions);
  bench.insert_day(kDay0, 0);
  insert_time(env, kTime1, c + kMiddle);
  for (unsigned k = 0; k < buckets; ++k) env.send(Event::close(k, bench.close_ns(c + kLate)));
  env.send(Event::roll(env.model.date() + 1, 0));
  expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL that reopens every bucket");
  bench.insert_day(kDayAfter, 0);
  env.send(Event::close(0, bench.close_ns(c + kLater)));
  expect_outcome(env, newest(env), mg::kEffect, 0, format("CLOSE behind %u waiting closes", buckets));
  env.wait_events_sent();
  bench.expect_still({}, 3000, format("no request with %u closes waiting", buckets + 1));

  bench.step_time(c + kLater + 1);
  env.wait_until([&] { return bench.log.seen.size() >= 3; }, 20000, "the orders once time passes the close ticks");
  env.final_checks();
  expect_sequence(bench.handles(), {kTime1, kDay0, kDayAfter}, "a CLOSE that finds every bucket's CLOSE waiting");
}

// Two closes wait out of tick order at a fault. The rebuild keeps both, and
// after SNAP_END they leave by close tick with the snapshot's DAY records.
void test_close_kept_rebuild(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  bench.insert_day(kDay0, 0);
  bench.insert_day(kDay1, 1);
  insert_time(env, kTime1, c + kMiddle);
  insert_time(env, kVictim, c + kLater);
  env.send(Event::close(0, bench.close_ns(c + kLate)));
  env.send(Event::close(1, bench.close_ns(c + kEarly)));
  env.wait_events_sent();
  env.run(200);

  strike_known(env, kVictim, env.book.cancel(kVictim, false, env.cycle()), kFrontEnd);
  rebuild(env, Clearing::kStrict);
  expect_reg(env, MG_GTD_BUCKETS, env.model.buckets_open_mask(), "BUCKETS after the rebuild");
  bench.expect_still({}, 2000, "no request after SNAP_END before the first close tick");

  bench.step_time(c + kEarly + 1);
  bench.expect_still({kDay1}, 3000, format("time standing at tick %" PRIu64 " after the rebuild", c + kEarly + 1));

  bench.step_time(c + kLater + 1);
  env.wait_until([&] { return bench.log.seen.size() >= 3; }, 20000, "the orders once time passes both close ticks");
  env.final_checks();
  expect_sequence(bench.handles(), {kDay1, kTime1, kDay0}, "waiting closes kept across the rebuild");
  for (const auto& entry : bench.log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u of a waiting CLOSE list sent as overdue", entry.second.handle));
}

}  // namespace tb
