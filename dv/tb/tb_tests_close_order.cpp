// Order of CLOSE lists against each other and against the ticks

#include <algorithm>
#include <cinttypes>
#include <numeric>
#include <set>
#include <string>
#include <vector>

#include "Vmg_sweeper___024root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Ticks ahead of cur that every size can file, since the small horizon is 256
constexpr uint64_t kNear = 10, kEarly = 50, kMiddle = 150, kLate = 200, kLater = 220;

// Handles below 16 fit the small node RAM
enum : unsigned { kDay0 = 1, kDay1 = 2, kTime1 = 3, kTime2 = 4, kVictim = 5 };

struct CloseBench {
  Env& env;
  RequestLog log;
  uint64_t cur = 0;
  uint64_t first_event = 0;

  explicit CloseBench(Env& e, uint64_t tick = 0) : env(e) {
    if (tick) {
      // The jump reaches time_ns only after the 256-cycle time lookahead, and
      // a small build finishes initialization sooner, so ENABLE waits until
      // now_tick has followed it
      env.jump_time(tick * kNsPerTick + 1);
      env.set_time_rate(0);
      env.init();
      env.settle_time();
      env.run(1024);
      env.write_date(40);
      env.enable();
    } else {
      start(env, 0, 40);
    }
    env.book.timing = {2, 40, true};
    sync_cur(env, 32);
    cur = env.now_tick();
    if (env.model.cur_lo() != cur)
      throw Fail(format("cur is %" PRIu64 " after the enable, time_ns gives %" PRIu64, env.model.cur_lo(), cur));
    if (kLater >= env.model.params().horizon())
      throw Fail(format("the test's close ticks lie past the horizon of %" PRIu64 " ticks", env.model.params().horizon()));
    first_event = env.model.events_seen();
    log.attach(env);
  }

  uint64_t close_ns(uint64_t tick) { return (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick; }

  // A case's tick ahead of cur, or the smaller one where the case's tick
  // lies past the horizon of a small build
  uint64_t ahead(uint64_t full, uint64_t small) const {
    return cur + (full < env.model.params().horizon() ? full : small);
  }

  void insert_day(unsigned handle, unsigned bucket) { env.send(env.book.insert_day(handle, bucket, env.cycle())); }

  // Every event sent so far must take effect, or the checks that follow prove nothing
  void expect_taken(const std::string& what) {
    env.wait_events_sent();
    for (uint64_t index = first_event; index < env.model.events_seen(); ++index)
      expect_outcome(env, index, mg::kEffect, 0, what);
  }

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

  // Every request of the test, then the end checks
  void finish(const std::vector<unsigned>& expected, uint64_t limit, const std::string& what) {
    env.wait_until([&] { return log.seen.size() >= expected.size(); }, limit, format("the requests of %s", what.c_str()));
    env.final_checks();
    expect_sequence(handles(), expected, what);
  }
};

// Due lists by tick, the TIME orders of a tick ahead of its close lists, and
// each kind in stream order
struct DuePlan {
  struct Item {
    uint64_t tick;
    bool close;
    uint64_t order;
    std::vector<unsigned> handles;
  };
  std::vector<Item> items;
  uint64_t sent = 0;

  void time(uint64_t tick, unsigned handle) { items.push_back({tick, false, sent++, {handle}}); }
  void close(uint64_t tick, const std::vector<unsigned>& handles) { items.push_back({tick, true, sent++, handles}); }

  uint64_t last_tick() const {
    uint64_t last = 0;
    for (const Item& item : items) last = std::max(last, item.tick);
    return last;
  }

  // Orders that leave their close lists for the overdue list
  void drop(const std::set<unsigned>& gone) {
    for (Item& item : items)
      item.handles.erase(
          std::remove_if(item.handles.begin(), item.handles.end(), [&](unsigned h) { return gone.count(h) > 0; }),
          item.handles.end());
  }

  // Appends what is due once cur reaches tick
  void take(uint64_t tick, std::vector<unsigned>& out) {
    std::stable_sort(items.begin(), items.end(), [](const Item& a, const Item& b) {
      if (a.tick != b.tick) return a.tick < b.tick;
      if (a.close != b.close) return !a.close;
      return a.order < b.order;
    });
    size_t due = 0;
    while (due < items.size() && items[due].tick <= tick) {
      out.insert(out.end(), items[due].handles.begin(), items[due].handles.end());
      ++due;
    }
    items.erase(items.begin(), items.begin() + due);
  }
};

}  // namespace

// A CLOSE that is late behind one that waits for a tick far ahead is due at
// once, and nothing else is requested while time stands still
void test_close_late_behind(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  const uint64_t close_tick = bench.ahead(400, 200);
  bench.insert_day(kDay0, 0);
  bench.insert_day(kDay1, 1);
  insert_time(env, kTime1, c + kNear);
  insert_time(env, kTime2, bench.ahead(300, 150));
  env.send(Event::close(0, close_tick * kNsPerTick));
  env.send(Event::close(1, 0));
  bench.expect_taken("an event of the late CLOSE case");

  // A late list is due when its CLOSE issues, at most 64 cycles after the
  // last beat, and we allow it the 40 cycles that a tick's first request may take
  uint64_t taken = env.model.record(newest(env)).cycle;
  uint64_t limit = uint64_t(env.model.params().latency_max) + 40;
  bench.expect_still({kDay1}, 3000, "the late CLOSE's order with time standing still");
  uint64_t latency = bench.log.seen[0].first - taken;
  env.info(format("late CLOSE's order sent %" PRIu64 " cycles after its last beat", latency));
  if (latency > limit)
    throw Fail(format("the late CLOSE's order was sent %" PRIu64 " cycles after its last beat, the limit is %" PRIu64,
                      latency, limit));

  bench.step_time(close_tick + 1);
  bench.finish({kDay1, kTime1, kTime2, kDay0}, 20000, "a late CLOSE behind a waiting one");
}

// Waiting closes leave by close tick, the later CLOSE first here
void test_close_tick_order(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  const uint64_t close_tick = bench.ahead(400, 200);
  const uint64_t early = c + kEarly;
  bench.insert_day(kDay0, 0);
  bench.insert_day(kDay1, 1);
  insert_time(env, kTime1, bench.ahead(300, 150));
  env.send(Event::close(0, close_tick * kNsPerTick));
  env.send(Event::close(1, early * kNsPerTick));
  bench.expect_taken("an event of the waiting closes case");
  bench.expect_still({}, 1000, "no request before the first close tick");

  bench.step_time(early);
  bench.expect_still({kDay1}, 3000, format("time standing at the earlier close tick %" PRIu64, early));

  bench.step_time(close_tick + 1);
  bench.finish({kDay1, kTime1, kDay0}, 20000, "waiting closes out of stream order");
}

// Every bucket waits for one close tick, then a ROLL reopens them and one
// more CLOSE waits. None of them is made due before its close tick.
void test_close_no_forced(Env& env) {
  CloseBench bench(env);
  const uint64_t c = bench.cur;
  const unsigned buckets = unsigned(env.model.params().sessions);
  bench.insert_day(kDay0, 0);
  for (unsigned k = 0; k < buckets; ++k) env.send(Event::close(k, (c + kLate) * kNsPerTick));
  env.send(Event::roll(env.model.date() + 1, 0));
  env.send(Event::close(0, (c + kLater) * kNsPerTick));
  bench.expect_taken(format("an event of the case with %u closes waiting", buckets + 1));
  bench.expect_still({}, 3000, format("no request with %u closes waiting", buckets + 1));

  // Nothing is due once cur has caught up with the tick before the close tick
  bench.step_time(c + kLate - 1);
  sync_cur(env, 32);
  bench.expect_still({}, 3000, format("no request with time standing at tick %" PRIu64, c + kLate - 1));

  bench.step_time(c + kLate);
  bench.expect_still({kDay0}, 3000, format("time standing at the close tick %" PRIu64, c + kLate));

  bench.step_time(c + kLater + 1);
  bench.finish({kDay0}, 20000, "a CLOSE that finds every bucket's CLOSE waiting");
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
  bench.finish({kDay1, kTime1, kDay0}, 20000, "waiting closes kept across the rebuild");
  for (const auto& entry : bench.log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u of a waiting CLOSE list sent as overdue", entry.second.handle));
}

// The pool bounds the waiting closes (32 at full size, 4 at the small size).
// Rounds of CLOSEs with late ones among them, each round but the last
// followed by a ROLL, fill the queue. A rebuild comes once the first close
// has left, and the rest leave by close tick after SNAP_END.
void test_close_queue_full(Env& env) {
  // Starts well above tick 0 so that a late CLOSE can carry a close tick below cur
  CloseBench bench(env, 1000);
  const uint64_t c = bench.cur;
  const mg::Params& params = env.model.params();
  const unsigned buckets = unsigned(params.sessions);
  const unsigned spare = unsigned(params.pool - params.bound_lists());
  const unsigned capacity = spare + buckets;
  const unsigned handle_count = 1u << params.node_aw;
  const bool roomy = handle_count >= 256;
  const uint64_t first = 2 * kNear;
  const uint64_t spacing = (kLater - first) / capacity;
  DuePlan plan;
  std::vector<unsigned> expected;

  unsigned next_handle = 1;
  auto take_handle = [&] {
    if (next_handle >= handle_count) throw Fail(format("the test needs more than %u handles", handle_count));
    return next_handle++;
  };
  auto add_time = [&](uint64_t tick) {
    unsigned h = take_handle();
    insert_time(env, h, tick);
    plan.time(tick, h);
  };

  // Waiting closes of each round, the rest of its CLOSEs late
  std::vector<unsigned> waiting_in_round;
  for (unsigned kept = 0; kept < spare;) {
    unsigned count = std::min(buckets - 1, spare - kept);
    waiting_in_round.push_back(count);
    kept += count;
  }
  waiting_in_round.push_back(buckets);
  const unsigned last_round = unsigned(waiting_in_round.size() - 1);

  // Close ticks in stream order, with two ties
  std::vector<unsigned> slots(capacity);
  std::iota(slots.begin(), slots.end(), 0u);
  std::shuffle(slots.begin(), slots.end(), env.rng);
  std::vector<uint64_t> ticks;
  for (unsigned slot : slots) ticks.push_back(c + first + spacing * slot);
  ticks[capacity - 1] = ticks[0];
  if (capacity >= 8) ticks[capacity - 2] = ticks[capacity - 3];

  // TIME orders between the close ticks and on some of them
  std::vector<std::vector<uint64_t>> time_ticks(last_round + 1);
  time_ticks[0].push_back(c + kNear);
  for (unsigned slot = 0; slot < capacity; ++slot) {
    uint64_t tick = c + first + spacing * slot;
    time_ticks[slot % (last_round + 1)].push_back(tick + spacing / 2);
    if (slot % 3 == 1) time_ticks[(slot + 1) % (last_round + 1)].push_back(tick);
  }

  unsigned victim = take_handle();
  insert_time(env, victim, c + kLater + 10);

  struct Waiting {
    unsigned round;
    uint64_t tick;
    std::vector<unsigned> members;
  };
  std::vector<Waiting> waiting;
  std::vector<std::vector<unsigned>> filling(buckets);
  std::vector<unsigned> rolled;
  unsigned lists = 0, lates = 0;

  for (unsigned round = 0; round <= last_round; ++round) {
    // Orders of the round
    if (round < last_round) {
      unsigned h = take_handle();
      env.send(env.book.insert_gtd(h, (env.model.date() + 1) & 0xFFFF, env.cycle()));
      rolled.push_back(h);
    }
    for (uint64_t tick : time_ticks[round]) add_time(tick);
    for (unsigned b = 0; b < buckets; ++b) {
      unsigned count = roomy ? (lists++ % 5 == 4 ? 0 : 1 + unsigned(env.rng() % 2)) : 1;
      for (unsigned k = 0; k < count; ++k) {
        unsigned h = take_handle();
        bench.insert_day(h, b);
        filling[b].push_back(h);
      }
    }

    // CLOSEs in shuffled bucket order, the late ones among them
    std::vector<unsigned> order(buckets);
    std::iota(order.begin(), order.end(), 0u);
    std::shuffle(order.begin(), order.end(), env.rng);
    std::vector<bool> late(buckets, false);
    std::fill(late.begin() + waiting_in_round[round], late.end(), true);
    std::shuffle(late.begin(), late.end(), env.rng);
    for (unsigned k = 0; k < buckets; ++k) {
      unsigned b = order[k];
      if (late[k]) {
        // Close time 0, or a close tick at or a little below cur
        uint64_t ns = lates++ % 2 ? 0 : bench.close_ns(c - env.rng() % 4);
        env.send(Event::close(b, ns));
        expected.insert(expected.end(), filling[b].begin(), filling[b].end());
      } else {
        uint64_t tick = ticks[waiting.size()];
        env.send(Event::close(b, bench.close_ns(tick)));
        plan.close(tick, filling[b]);
        waiting.push_back({round, tick, filling[b]});
      }
      filling[b].clear();
    }
    env.wait_events_sent();
    bench.expect_still(expected, 3000,
                       format("round %u with %zu closes waiting and time standing still", round, waiting.size()));
    if (env.model.waiting_closes() != waiting.size())
      throw Fail(format("the model holds %" PRIu64 " waiting closes after round %u, the test meant %zu",
                        env.model.waiting_closes(), round, waiting.size()));

    if (round < last_round) {
      unsigned b = unsigned(env.rng() % buckets);
      env.send(Event::roll((env.model.date() + 1) & 0xFFFF, b));
      expect_outcome(env, newest(env), mg::kEffect, 0, format("ROLL with %zu closes waiting", waiting.size()));
      filling[b] = rolled;
      rolled.clear();
    }
  }

  // The queue is full, and the pool has no list for another ROLL
  expect_reg(env, MG_GTD_POOL, uint32_t(env.model.expected_pool()), "POOL with the close queue full");
  env.send(Event::roll((env.model.date() + 1) & 0xFFFF, 0));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrRollPool, format("ROLL with %u closes waiting", capacity));

  // The first close leaves and frees a list for the overdue list
  uint64_t early = *std::min_element(ticks.begin(), ticks.end()) + 1;
  plan.take(early, expected);
  bench.step_time(early);
  bench.expect_still(expected, 3000, format("time standing at tick %" PRIu64 ", past the least close tick", early));
  sync_cur(env, 32);
  if (env.model.expected_pool() == 0) throw Fail("no pool list is free for the rebuild's overdue list");
  expect_reg(env, MG_GTD_POOL, uint32_t(env.model.expected_pool()), "POOL once the first close has left");

  // A rebuild files the records of lists older than a bucket's previous one
  // onto the overdue list
  std::set<unsigned> old;
  for (const Waiting& list : waiting)
    if (list.round + 1 < last_round && list.tick > early) old.insert(list.members.begin(), list.members.end());
  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
  for (const auto& order : env.book.snapshot())
    if (old.count(order.first)) expected.push_back(order.first);
  plan.drop(old);
  rebuild(env, Clearing::kStrict);
  expect_reg(env, MG_GTD_BUCKETS, env.model.buckets_open_mask(), "BUCKETS after the rebuild");
  bench.expect_still(expected, 3000, format("the %zu overdue records after SNAP_END", old.size()));

  uint64_t last = plan.last_tick() + 1;
  plan.take(last, expected);
  bench.step_time(last);
  bench.finish(expected, 60000, format("%u waiting closes across a rebuild", capacity));
  for (const auto& entry : bench.log.seen)
    if (bool(entry.second.overdue) != (old.count(entry.second.handle) > 0))
      throw Fail(format("h=%u sent with the overdue bit %u", entry.second.handle, entry.second.overdue));
  env.info(format("%u waiting closes in %u rounds, %u late CLOSEs, %zu overdue records", capacity, last_round + 1,
                  lates, old.size()));
}

// Closes wait on both sides of a multiple of 2^27 ticks, where the close
// ticks the design keeps wrap
void test_close_tick_wrap(Env& env) {
  const uint64_t wrap = 1ull << 27;
  const uint64_t boundary = wrap * (1 + env.rng() % (1u << 17));
  CloseBench bench(env, boundary - 20);
  const uint64_t c = bench.cur;
  if (c != boundary - 20) throw Fail(format("cur is %" PRIu64 ", the test meant %" PRIu64, c, boundary - 20));
  const unsigned buckets = unsigned(env.model.params().sessions);
  const unsigned per_list = env.model.params().node_aw >= 8 ? 2 : 1;
  DuePlan plan;
  std::vector<unsigned> expected;
  unsigned next_handle = 1;

  for (uint64_t ahead : {3, 8, 10, 15, 20, 22, 28, 33}) {
    insert_time(env, next_handle, c + ahead);
    plan.time(c + ahead, next_handle++);
  }

  // Close ticks in stream order, 0 for the late CLOSE. A build with few
  // buckets rolls between them while the pool still has the lists.
  const std::vector<uint64_t> aheads = {5, 30, 0, 10, 25};
  const uint64_t spare = uint64_t(env.model.params().pool - env.model.params().bound_lists());
  std::vector<bool> open(buckets, true);
  for (size_t k = 0; k < aheads.size(); ++k) {
    size_t open_count = std::count(open.begin(), open.end(), true);
    if (aheads.size() - k > open_count && open_count < buckets && env.model.waiting_closes() <= spare) {
      unsigned closed = unsigned(std::find(open.begin(), open.end(), false) - open.begin());
      env.send(Event::roll((env.model.date() + 1) & 0xFFFF, closed));
      expect_outcome(env, newest(env), mg::kEffect, 0, "ROLL between the CLOSEs");
      std::fill(open.begin(), open.end(), true);
    }
    unsigned bucket = unsigned(std::find(open.begin(), open.end(), true) - open.begin());
    if (bucket == buckets) throw Fail("no bucket is open for the next CLOSE");
    open[bucket] = false;
    std::vector<unsigned> members;
    for (unsigned n = 0; n < per_list; ++n) {
      bench.insert_day(next_handle, bucket);
      members.push_back(next_handle++);
    }
    if (aheads[k]) {
      env.send(Event::close(bucket, bench.close_ns(c + aheads[k])));
      plan.close(c + aheads[k], members);
    } else {
      env.send(Event::close(bucket, bench.close_ns(c - 3)));
      expected.insert(expected.end(), members.begin(), members.end());
      env.wait_events_sent();
      bench.expect_still(expected, 3000, "the late CLOSE's orders with time standing still");
    }
  }
  env.wait_events_sent();
  if (env.model.waiting_closes() != 4)
    throw Fail(format("the model holds %" PRIu64 " waiting closes, the test meant 4", env.model.waiting_closes()));
  bench.expect_still(expected, 2000, "only the late CLOSE's orders before the first close tick");

  // Below the boundary, just past it and past every close tick
  for (uint64_t ahead : {12, 21, 40}) {
    plan.take(c + ahead, expected);
    bench.step_time(c + ahead);
    bench.expect_still(expected, 3000,
                       format("time standing at tick %" PRIu64 " (boundary %+d)", c + ahead, int(ahead) - 20));
  }
  bench.finish(expected, 0, format("closes across tick %" PRIu64, boundary));
}

// cur stands on the last tick of a page and a CLOSE waits on a tick of the
// next page, with no order filed there up to the close tick. One jump of
// time_ns past the close tick must still stop cur on it, for a close tick on
// slot 0, 1, a middle slot and the last slot, each with a jump to the tick
// after it and a jump into the page after.
void test_close_next_page(Env& env) {
  // Read from the build, because layout() serves only the full size
  const uint64_t page = 1ull << Vmg_sweeper___024root::mg_sweeper__DOT__u_node_store__DOT__L0_BITS;
  CloseBench bench(env, page * (4000 + env.rng() % 4000) - 1);
  const unsigned buckets = unsigned(env.model.params().sessions);
  DuePlan plan;
  std::vector<unsigned> expected;

  std::vector<std::pair<uint64_t, bool>> cases;
  for (uint64_t slot : {uint64_t(0), uint64_t(1), 2 + env.rng() % (page - 3), page - 1})
    for (bool short_jump : {true, false}) cases.push_back({slot, short_jump});
  std::shuffle(cases.begin(), cases.end(), env.rng);

  for (size_t round = 0; round < cases.size(); ++round) {
    const uint64_t slot = cases[round].first;
    const bool short_jump = cases[round].second;
    const uint64_t next = bench.cur + 1;
    const uint64_t close_tick = next + slot;
    const uint64_t after = next + page;
    const uint64_t last = after + page - 1;
    const std::string name = format("round %zu (close tick %" PRIu64 " on slot %" PRIu64 " of the next page, %s jump)",
                                    round, close_tick, slot, short_jump ? "short" : "long");

    // Orders of the round, the handles reused once the last round's are answered
    unsigned handle = 1;
    const unsigned bucket = unsigned(env.rng() % buckets);
    std::vector<unsigned> members;
    for (unsigned k = 1 + unsigned(env.rng() % 2); k > 0; --k) {
      bench.insert_day(handle, bucket);
      members.push_back(handle++);
    }
    std::vector<uint64_t> times;
    const uint64_t room = page - 1 - slot;
    if (room) {
      times.push_back(close_tick + 1 + (short_jump ? 0 : env.rng() % room));
      times.push_back(close_tick + 1 + env.rng() % room);
    }
    times.push_back(short_jump && !room ? after : after + env.rng() % page);
    times.push_back(after + env.rng() % page);
    for (uint64_t tick : times) {
      insert_time(env, handle, tick);
      plan.time(tick, handle++);
    }
    env.send(Event::close(bucket, bench.close_ns(close_tick)));
    plan.close(close_tick, members);
    bench.expect_taken(format("an event of %s", name.c_str()));
    if (env.model.waiting_closes() != 1)
      throw Fail(format("the model holds %" PRIu64 " waiting closes in %s, the test meant 1",
                        env.model.waiting_closes(), name.c_str()));
    bench.expect_still(expected, 1000, format("no new request before the jump of %s", name.c_str()));

    // One jump past the close tick, then on to the end of the page after
    const uint64_t latest = *std::max_element(times.begin(), times.end());
    const uint64_t target = short_jump ? close_tick + 1 : latest + env.rng() % (last - latest + 1);
    std::vector<uint64_t> stands = {target};
    if (target < last) stands.push_back(last);
    for (uint64_t tick : stands) {
      plan.take(tick, expected);
      bench.step_time(tick);
      bench.expect_still(expected, 2000, format("time standing at tick %" PRIu64 " in %s", tick, name.c_str()));
      sync_cur(env, 0);
      uint64_t cur = env.read_cur_tick();
      if (cur != tick)
        throw Fail(format("CUR_TICK %" PRIu64 " with time standing at tick %" PRIu64 " in %s", cur, tick, name.c_str()));
    }
    bench.cur = last;

    wait_answered(env, Port::kEmpty, 20000);
    if (round + 1 < cases.size()) {
      env.send(Event::roll((env.model.date() + 1) & 0xFFFF, bucket));
      expect_outcome(env, newest(env), mg::kEffect, 0, format("ROLL after %s", name.c_str()));
    }
  }
  bench.finish(expected, 20000, "closes on the next page after a jump of time");
}

// A waiting close becomes due while a second CLOSE is being taken into the
// close queue, ahead of a close that waits longer. The second CLOSE's last
// beat is placed 20 cycles before the step of time_ns to 40 cycles after it,
// one round per offset, each round after the last one's lists have gone.
void test_close_push_sweep(Env& env) {
  CloseBench bench(env);
  const unsigned buckets = unsigned(env.model.params().sessions);
  std::vector<bool> open(buckets, true);
  std::vector<unsigned> expected;
  int64_t lead_lo = INT64_MAX, lead_hi = INT64_MIN;

  auto roll = [&](const std::string& why) {
    unsigned closed = unsigned(std::find(open.begin(), open.end(), false) - open.begin());
    env.send(Event::roll((env.model.date() + 1) & 0xFFFF, closed));
    expect_outcome(env, newest(env), mg::kEffect, 0, why);
    std::fill(open.begin(), open.end(), true);
  };
  // An open bucket, after a ROLL when every bucket is closed
  auto take_bucket = [&](const std::string& why) {
    if (std::find(open.begin(), open.end(), true) == open.end()) roll(why);
    std::vector<unsigned> choices;
    for (unsigned b = 0; b < buckets; ++b)
      if (open[b]) choices.push_back(b);
    unsigned b = choices[env.rng() % choices.size()];
    open[b] = false;
    return b;
  };

  for (int offset = -20; offset <= 40; ++offset) {
    const uint64_t c = bench.cur;
    const std::string name = format("the round with the second CLOSE %+d cycles from the step", offset);
    if (std::count(open.begin(), open.end(), false)) roll(format("ROLL ahead of %s", name.c_str()));
    const uint64_t round_start = env.model.events_seen();
    DuePlan plan;
    unsigned handle = 1;

    // Close ticks. The first close is due at the step, onto its tick or one
    // past it, and the second CLOSE waits ahead of at least one other close.
    const uint64_t due_tick = c + 1 + env.rng() % 2;
    const uint64_t target = due_tick + env.rng() % 2;
    const unsigned others = 1 + unsigned(env.rng() % 2);
    std::vector<uint64_t> spread(8);
    std::iota(spread.begin(), spread.end(), target + 2);
    std::shuffle(spread.begin(), spread.end(), env.rng);
    spread.resize(others + 1);
    std::sort(spread.begin(), spread.end());
    const uint64_t second_tick = spread[env.rng() % others];
    spread.erase(std::find(spread.begin(), spread.end(), second_tick));
    std::shuffle(spread.begin(), spread.end(), env.rng);

    // The waiting closes and the second CLOSE's bucket
    auto close_with_order = [&](uint64_t tick) {
      unsigned b = take_bucket(format("ROLL in %s", name.c_str()));
      bench.insert_day(handle, b);
      env.send(Event::close(b, bench.close_ns(tick)));
      plan.close(tick, {handle++});
    };
    close_with_order(due_tick);
    for (uint64_t tick : spread) close_with_order(tick);
    const unsigned second_bucket = take_bucket(format("ROLL in %s", name.c_str()));
    const unsigned second_order = handle++;
    bench.insert_day(second_order, second_bucket);

    // TIME orders on the first close tick now and then, between the later
    // close ticks and after the last
    const uint64_t latest = std::max(*std::max_element(spread.begin(), spread.end()), second_tick);
    std::vector<uint64_t> times = {target + 1 + env.rng() % (latest - target), latest + 1};
    if (env.rng() % 2) times.push_back(due_tick);
    for (uint64_t tick : times) {
      insert_time(env, handle, tick);
      plan.time(tick, handle++);
    }
    env.wait_events_sent();
    env.run(uint64_t(env.model.params().latency_max) + 16);
    for (uint64_t index = round_start; index < env.model.events_seen(); ++index)
      expect_outcome(env, index, mg::kEffect, 0, format("an event of %s", name.c_str()));

    // An idle queue takes the last beat two cycles after the send
    const uint64_t step = env.jump_time(target * kNsPerTick + 1);
    const uint64_t beat = uint64_t(int64_t(step) + offset);
    env.run(beat - 2 - env.cycle());
    env.send(Event::close(second_bucket, bench.close_ns(second_tick)));
    plan.close(second_tick, {second_order});
    last_record(env, beat, "the second CLOSE");
    expect_outcome(env, newest(env), mg::kEffect, 0, format("the second CLOSE of %s", name.c_str()));

    // The first close's list, then the rest once time passes every close tick
    const size_t before = bench.log.seen.size();
    plan.take(target, expected);
    bench.expect_still(expected, 600, format("time standing at tick %" PRIu64 " in %s", target, name.c_str()));
    for (size_t k = before; k < bench.log.seen.size(); ++k)
      if (bench.log.seen[k].second.cls == mg::kDay) {
        int64_t lead = int64_t(bench.log.seen[k].first) - int64_t(beat);
        lead_lo = std::min(lead_lo, lead);
        lead_hi = std::max(lead_hi, lead);
      }
    plan.take(latest + 1, expected);
    bench.step_time(latest + 1);
    bench.expect_still(expected, 600, format("time standing past every close tick of %s", name.c_str()));
    sync_cur(env, 0);
    uint64_t cur = env.read_cur_tick();
    if (cur != latest + 1)
      throw Fail(format("CUR_TICK %" PRIu64 " with time standing at tick %" PRIu64 " after %s", cur, latest + 1,
                        name.c_str()));
    bench.cur = latest + 1;
    wait_answered(env, Port::kEmpty, 20000);
  }
  env.info(format("first close's request %+" PRId64 " to %+" PRId64 " cycles from the second CLOSE's last beat",
                  lead_lo, lead_hi));
  bench.finish(expected, 20000, "a close due as a second CLOSE is taken");
}

}  // namespace tb
