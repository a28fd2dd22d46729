// Snapshot records and the orders that come back after a rebuild

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Held requests across SNAP_BEGIN

// A double-bit error under the event, and the rebuild up to REBUILD_READY
void fault_to_ready(Env& env, unsigned victim, const Event& event) {
  strike_order(env, victim, event, kReadCur);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
}

// SNAP_BEGIN, then a stale-reject for each held request, which comes after
// SNAP_BEGIN has abandoned its tag
void answer_abandoned(Env& env, const std::vector<mg::Request>& held) {
  env.send(Event::raw(mg::kSnapBegin));
  env.wait_events_sent();
  env.run(300);
  for (const auto& q : held) {
    env.inject_reply(reply_word(q, false));
    env.run(8);
  }
  env.run(100);
}

// The records after SNAP_BEGIN, and SNAP_END
void send_records(Env& env, const std::vector<std::pair<unsigned, BookOrder>>& orders) {
  for (const auto& entry : orders) env.send(env.book.snapshot_record(entry.first, entry.second));
  env.send(Event::raw(mg::kSnapEnd));
}

// Records of lists the fault lost

// A DAY order the book took while the block was in FAULT. The block rejects
// the INSERT with RECOVERING, and the book dates it as it rests.
void book_day_in_fault(Env& env, unsigned handle, unsigned bucket) {
  env.send(env.book.insert_day(handle, bucket, env.cycle()));
  BookOrder order = *env.book.find(handle);
  order.date = env.model.date();
  env.book.add(handle, order);
}

void expect_logged(Env& env, uint64_t index, unsigned code, const char* what) {
  const mg::EventRecord& r = env.model.record(index);
  if (r.possible != mg::kRejected || r.code != code || !r.logged)
    throw Fail(format("%s: ev#%" PRIu64 " %s is not logged as %s", what, index, r.event.text().c_str(),
                      mg::error_name(code)));
}

// POOL and LEVELS at a read, against the model and the values the test expects
void expect_pool(Env& env, uint32_t pool, int due, const std::string& what) {
  mg::Request port = mg::Request::decode(env.waiting_data());
  const mg::Request* on_port = env.request_waiting() ? &port : nullptr;
  uint32_t read = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle(), on_port);
  if (read != pool || !expect.contains(read))
    throw Fail(format("%s: POOL = %u, expected %u, model %s", what.c_str(), read, pool, expect.text().c_str()));
  if (due < 0) return;
  uint32_t levels = env.read(MG_GTD_LEVELS);
  mg::Counter lists = env.model.due_lists(env.apb_access_cycle(), on_port);
  if (MG_GTD_LEVELS_DUE(levels) != unsigned(due) || !lists.contains(MG_GTD_LEVELS_DUE(levels)))
    throw Fail(format("%s: LEVELS = 0x%x with %u due lists, expected %d, model %s", what.c_str(), levels,
                      MG_GTD_LEVELS_DUE(levels), due, lists.text().c_str()));
}

// One grant, then the wait for the next request to rise
void grant_one(Env& env) {
  env.set_grant(Grant::kAlways);
  env.step();
  env.set_grant(Grant::kOff);
  env.step();
}

std::vector<unsigned> handles_from(const RequestLog& log, size_t first) {
  std::vector<unsigned> handles;
  for (size_t i = first; i < log.seen.size(); ++i) handles.push_back(log.seen[i].second.handle);
  return handles;
}

void wait_requests(Env& env, const RequestLog& log, size_t count, const std::string& what) {
  env.wait_until([&] { return log.seen.size() >= count && env.outstanding() == 0; }, 40000, what);
  env.run(400);
}

// Sparse grants

struct GrantPattern {
  enum Kind { kPulse, kStretch, kRare } kind;
  unsigned low, high;
  unsigned open_low = 0, open_high = 0;
  double probability = 0;
};

unsigned pick(Env& env, unsigned low, unsigned high) { return low + unsigned(env.rng() % (high - low + 1)); }

// Runs until done, with the grant given as the pattern says, and returns the
// number of granted cycles
uint64_t sparse_until(Env& env, const GrantPattern& pattern, const std::function<bool()>& done, uint64_t limit,
                      const std::string& what) {
  uint64_t end = env.cycle() + limit, grants = 0;
  auto off = [&](unsigned cycles) {
    env.set_grant(Grant::kOff);
    for (unsigned k = 0; k < cycles && !done(); ++k) env.step();
  };
  while (!done()) {
    if (env.cycle() >= end) throw Fail(format("timeout after %" PRIu64 " cycles waiting for %s", limit, what.c_str()));
    switch (pattern.kind) {
      case GrantPattern::kPulse:
        // TREADY follows the mode one cycle late, so the grant lands in the second step
        off(pick(env, pattern.low, pattern.high) - 2);
        if (done()) break;
        env.set_grant(Grant::kAlways);
        env.step();
        env.set_grant(Grant::kOff);
        env.step();
        ++grants;
        break;
      case GrantPattern::kStretch: {
        off(pick(env, pattern.low, pattern.high));
        if (done()) break;
        unsigned open = pick(env, pattern.open_low, pattern.open_high);
        env.set_grant(Grant::kAlways);
        env.run(open);
        grants += open;
        break;
      }
      case GrantPattern::kRare: {
        bool grant = double(env.rng() % 1000000) < pattern.probability * 1e6;
        env.set_grant(grant ? Grant::kAlways : Grant::kOff);
        env.step();
        grants += grant;
        break;
      }
    }
  }
  env.set_grant(Grant::kOff);
  return grants;
}

// Overdue list ahead of ordinary lists

struct OverdueCase {
  unsigned overdue;
  unsigned overdue_day;
  unsigned ticks;
  unsigned per_tick;
  unsigned day;
  bool running;
  GrantPattern grant;
};

// The book holds orders that the block never had (a lost list), with ticks
// behind cur, so every one of them comes back on the overdue list. TIME
// orders for the ticks after the fault and a closed bucket wait behind it.
// With time running the fault defers their ticks, and with time frozen a
// late CLOSE in FAULT and the ticks just after recovery provide them.
void overdue_case(Env& env, const OverdueCase& c) {
  const unsigned today = 20, bucket = 3, old_bucket = 1;
  uint64_t base = ((1000000 + env.rng() % 4000000) & ~uint64_t(255)) + 100 + env.rng() % 100;
  env.jump_time(base * kNsPerTick + 1);
  start(env, 0, today);
  sync_cur(env, 32);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  const unsigned victim = 1000;
  far_orders(env, victim, 8);

  // DAY records dated before their bucket's reopening, whose old list has drained
  std::set<unsigned> lost;
  if (c.overdue_day) {
    for (unsigned h = 900; h < 904; ++h) env.send(env.book.insert_day(h, old_bucket, env.cycle()));
    env.send(Event::close(old_bucket));
    env.wait_events_sent();
    wait_answered(env, Port::kEmpty, 40000);
    env.send(Event::roll(today + 1, old_bucket));
    env.wait_events_sent();
    env.run(100);
    for (unsigned k = 0; k < c.overdue_day; ++k) {
      unsigned h = 800 + k;
      BookOrder order;
      order.gen = env.book.next_gen(h);
      order.cls = mg::kDay;
      order.session = old_bucket;
      order.date = today;
      env.book.add(h, order);
      lost.insert(h);
    }
  }
  if (c.running) env.set_time_rate(1000);

  // Ordinary lists, with lost TIME records between their inserts
  uint64_t cur = env.model.cur_lo();
  uint64_t first = c.running ? safe_tick(env) + 8 : cur + 1;
  unsigned handle = 0, placed = 0;
  auto add_lost = [&]() {
    unsigned h = 600 + placed++;
    BookOrder order;
    order.gen = env.book.next_gen(h);
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, cur - 5 - env.rng() % 700);
    env.book.add(h, order);
    lost.insert(h);
  };
  for (unsigned k = 0; k < c.day; ++k) {
    env.send(env.book.insert_day(handle++, bucket, env.cycle()));
    if (placed < c.overdue && env.rng() % 3 == 0) add_lost();
  }
  for (unsigned t = 0; t < c.ticks; ++t) {
    uint64_t tick = first + (c.running ? 5 * t : t);
    for (unsigned n = pick(env, 1, c.per_tick); n > 0; --n) {
      insert_time(env, handle++, tick);
      if (placed < c.overdue && env.rng() % 3 == 0) add_lost();
    }
  }
  while (placed < c.overdue) add_lost();
  if (c.running) env.send(Event::close(bucket, expiry_in(env, first + 23)));
  env.wait_events_sent();
  wait_answered(env, Port::kEmpty, 40000);
  unsigned ordinary = handle;

  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kAnySource);
  if (!c.running) {
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.run(100);
  }
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 150000, Clearing::kFault, 8);

  // Snapshot with the grant withheld, so the prefetch queue is full at SNAP_END
  std::vector<unsigned> expected;
  for (const auto& entry : env.book.snapshot())
    if (lost.count(entry.first)) expected.push_back(entry.first);
  env.set_grant(Grant::kOff);
  size_t before = log.seen.size();
  wait_answered(env, Port::kEmpty, 40000);
  send_snapshot(env, Snapshot::kNow);
  wait_recovered(env, 400000, 8);
  uint64_t recovered = env.cycle();
  if (!c.running) env.set_time_rate(5000);

  size_t total = expected.size() + ordinary;
  uint64_t grants = sparse_until(env, c.grant, [&] { return log.seen.size() >= before + total && !env.outstanding(); },
                                 total * 4000 + 200000, format("%zu requests after the rebuild", total));
  env.set_grant(Grant::kAlways);
  env.run(500);

  // The lost orders lead in snapshot order, with the overdue bit, and nothing else carries it
  std::vector<unsigned> leading;
  for (size_t i = before; i < before + expected.size(); ++i) leading.push_back(log.seen[i].second.handle);
  if (leading != expected) {
    size_t at = 0;
    while (at < expected.size() && leading[at] == expected[at]) ++at;
    throw Fail(format("request %zu after the rebuild is h=%u, the overdue list in snapshot order gives h=%u", at,
                      leading[at], expected[at]));
  }
  for (size_t i = before; i < log.seen.size(); ++i) {
    const mg::Request& q = log.seen[i].second;
    bool overdue = i < before + expected.size();
    if (q.overdue != unsigned(overdue))
      throw Fail(format("request %zu after the rebuild (h=%u g=%u, cycle %" PRIu64 ") has overdue bit %u, expected %d",
                        i - before, q.handle, q.gen, log.seen[i].first, q.overdue, int(overdue)));
  }
  uint64_t last_overdue = log.seen[before + expected.size() - 1].first;
  uint64_t first_ordinary = log.seen[before + expected.size()].first;
  uint64_t drained = log.seen.back().first;
  env.final_checks();
  env.info(format("%zu overdue and %u ordinary requests in %" PRIu64 " cycles after recovery with %" PRIu64
                  " granted cycles, the last overdue one at %" PRIu64 " and the first ordinary one %" PRIu64
                  " cycles later",
                  expected.size(), ordinary, drained - recovered, grants, last_overdue - recovered,
                  first_ordinary - last_overdue));
}

}  // namespace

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

  strike_order(env, 40, env.book.cancel(40, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  rebuild(env, Clearing::kStrict);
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
  far_orders(env, victim, 8);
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

  fault_to_ready(env, victim, env.book.amend(victim, far_time(env, safe_tick(env) + 30000)));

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
  send_records(env, orders);
  env.set_grant(Grant::kRandom, 0.2);
  wait_recovered(env, 400000, 8);

  // every held order again
  unsigned back = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { back += q.handle >= first && q.handle < first + count; };
  env.wait_until([&] { return back == count; }, 20000, "the held orders after the rebuild");
  env.on_request = nullptr;
  env.set_grant(Grant::kAlways);
  env.final_checks();
}

// DAY orders of a bucket that closed and reopened, whose requests are open
// at SNAP_BEGIN. The CLOSE list has drained and gone back to the pool by
// then, so the records dated before the ROLL fit no waiting list.
void test_abandoned_day_orders(Env& env) {
  const unsigned bucket = 3, yesterday = 20;
  start(env, 5000, yesterday);

  const unsigned victim = 1;
  far_orders(env, victim, 8);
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

  fault_to_ready(env, victim, env.book.cancel(victim, false, env.cycle()));
  auto orders = env.book.snapshot();
  answer_abandoned(env, held);
  send_records(env, orders);
  wait_recovered(env, 400000, 8);

  unsigned back = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { back += q.handle >= first && q.handle < first + count; };
  env.wait_until([&] { return back == count; }, 20000, "the held orders after the rebuild");
  env.on_request = nullptr;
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
  far_orders(env, victim, 8);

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

  fault_to_ready(env, victim, env.book.cancel(victim, false, env.cycle()));
  auto orders = env.book.snapshot();
  answer_abandoned(env, held);

  // no grant until the overdue list and the due lists behind it are loaded
  env.set_grant(Grant::kOff);
  send_records(env, orders);
  env.wait_events_sent();
  env.run(2000);
  env.set_grant(Grant::kAlways);
  wait_recovered(env, 400000, 8);
  env.final_checks();
}

// SNAP_BEGIN while a request is outstanding, with CLOSE and ROLL of empty
// buckets in REBUILD_READY and during the snapshot
void test_cover_snap_abandons(Env& env) {
  const unsigned today = 20;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  Watch watch;
  watch.attach(env);
  far_orders(env, 1000, 40);
  const unsigned held = 1100;
  watch.follow(held);
  env.book.hold(held);
  insert_time(env, held, safe_tick(env) + 3);
  env.wait_until([&] { return !watch.requests.empty(); }, 20000, "the held request");
  mg::Request request = watch.requests[0].second;

  const unsigned victim = 1010;
  corrupt(env, Ram::kInfo, victim);
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env, 4000, kReadCause, kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  if (env.outstanding() != 1) throw Fail(format("%u requests outstanding at REBUILD_READY, expected 1", env.outstanding()));

  env.send(Event::close(5));
  env.send(Event::roll(today + 1, 5));
  env.wait_events_sent();
  env.run(50);

  env.wait_until([&] { return !env.book.replies_pending(); }, 20000, "the replies ahead of the snapshot");
  send_snapshot(env, Snapshot::kNow, [&](size_t i) {
    if (i == 0) {
      env.send(Event::close(6));
      env.send(Event::roll(today + 2, 6));
    }
  });
  env.wait_until([&] { return env.model.snapshot(); }, 20000, "SNAP_BEGIN");
  // SNAP_BEGIN takes effect up to the longest event latency after its last
  // beat, and only then is the tag abandoned.
  env.inject_reply(reply_word(request, true), 100);
  wait_recovered(env, 400000, 8);
  env.run(3000);
  env.drain_errlog();
  if (env.read(MG_GTD_CNT_PROTOCOL)) throw Fail("the reply to an abandoned tag was counted as a protocol error");
  if (watch.requests.size() != 2) throw Fail(format("%zu requests for the abandoned order, expected 2", watch.requests.size()));
  if (!watch.requests[1].second.overdue) throw Fail("the abandoned order came back without the overdue bit");
  detach(env);
  env.final_checks();
}

// The pool runs dry in FAULT, so SNAP_BEGIN finds no list for the overdue
// records. Three rounds of eight CLOSEs and a ROLL keep 24 lists out.
void test_snap_misplaced(Env& env) {
  const unsigned first = 50;
  start(env, 5000, first);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  // Before the fault
  std::vector<unsigned> day_old, gtd_lost, gtd_kept, gtd_today, gtd_ahead, timed;
  for (unsigned h = 0; h < 4; ++h) {
    env.send(env.book.insert_day(h, 1, env.cycle()));
    day_old.push_back(h);
  }
  for (unsigned h = 4; h < 7; ++h) {
    env.send(env.book.insert_day(h, 2, env.cycle()));
    day_old.push_back(h);
  }
  auto gtd = [&](std::vector<unsigned>& group, unsigned from, unsigned count, unsigned date) {
    for (unsigned h = from; h < from + count; ++h) {
      env.send(env.book.insert_gtd(h, date, env.cycle()));
      group.push_back(h);
    }
  };
  gtd(gtd_lost, 10, 3, first + 1);
  gtd(gtd_kept, 20, 3, first + 2);
  gtd(gtd_today, 30, 2, first + 3);
  gtd(gtd_ahead, 40, 2, first + 4);
  uint64_t base = safe_tick(env);
  std::vector<std::pair<uint64_t, unsigned>> ticks;
  for (unsigned h = 60; h < 72; ++h) {
    uint64_t tick = base + (h < 66 ? 200 + env.rng() % 200 : 1300 + env.rng() % 200);
    insert_time(env, h, tick);
    ticks.push_back({tick, h});
  }
  std::stable_sort(ticks.begin(), ticks.end(),
                   [](const auto& a, const auto& b) { return a.first < b.first; });
  for (const auto& t : ticks) timed.push_back(t.second);
  const unsigned victim = 90;
  insert_time(env, victim, base + 5000);
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
  request_rebuild(env, Clearing::kUnchecked);

  // In FAULT, three rounds empty the pool. The book also rests DAY orders
  // taken in FAULT, dated first + 2 and first + 3.
  const unsigned rolled[3] = {3, 4, 0};
  std::vector<unsigned> day_previous, day_open, day_closed;
  for (unsigned round = 0; round < 3; ++round) {
    if (round == 2)
      for (unsigned h = 100; h < 102; ++h) {
        book_day_in_fault(env, h, 6);
        day_previous.push_back(h);
      }
    for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b));
    env.send(Event::roll(first + round + 1, rolled[round]));
    env.wait_events_sent();
    env.run(100);
    env.drain_errlog();
  }
  for (unsigned h = 110; h < 113; ++h) {
    book_day_in_fault(env, h, 5);
    day_open.push_back(h);
  }
  for (unsigned h = 120; h < 122; ++h) {
    book_day_in_fault(env, h, 7);
    day_closed.push_back(h);
  }
  env.send(Event::close(7));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  if (env.model.date() != first + 3) throw Fail(format("DATE %u after three ROLLs in FAULT", env.model.date()));
  if (env.model.expected_pool() != 0) throw Fail(format("the model leaves %" PRIu64 " pool lists", env.model.expected_pool()));
  uint32_t pool = env.read(MG_GTD_POOL);
  if (pool != 0) throw Fail(format("POOL = %u before SNAP_BEGIN, model expects 0", pool));

  wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
  uint64_t begin_index = env.model.events_seen();
  auto orders = env.book.snapshot();
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.run(200);
  env.drain_errlog();
  if (env.model.overdue_list()) throw Fail("the model took an overdue list from an empty pool");

  // Records of lists the fault lost are turned away, the rest are filed
  std::vector<unsigned> misplaced = day_old;
  misplaced.insert(misplaced.end(), gtd_lost.begin(), gtd_lost.end());
  unsigned rejected = 0;
  for (size_t i = 0; i < orders.size(); ++i) {
    uint64_t index = begin_index + 1 + i;
    unsigned h = orders[i].first;
    bool lost = std::find(misplaced.begin(), misplaced.end(), h) != misplaced.end();
    if (lost) {
      expect_logged(env, index, mg::kErrSnapMisplaced, "record of a lost list with the pool empty");
      env.book.remove(h, env.cycle());
      ++rejected;
    } else if (env.model.record(index).possible != mg::kEffect) {
      throw Fail(format("ev#%" PRIu64 " %s was not filed", index, env.model.record(index).event.text().c_str()));
    }
  }

  // The kept lists go first in CLOSE order, then the deferred ticks
  std::vector<unsigned> expected = gtd_kept;
  expected.insert(expected.end(), day_previous.begin(), day_previous.end());
  expected.insert(expected.end(), day_closed.begin(), day_closed.end());
  size_t near = 0;
  for (const auto& t : ticks) near += t.first < base + 1000;
  expected.insert(expected.end(), timed.begin(), timed.begin() + near);
  run_to_tick(env, base + 600);
  wait_requests(env, log, expected.size(), "the kept lists and the deferred ticks");
  expect_sequence(handles_from(log, 0), expected, "requests after the rebuild");
  for (const auto& entry : log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u sent as overdue without an overdue list", entry.second.handle));

  // The rest expire at their own ticks and closes
  size_t mark = log.seen.size();
  run_to_tick(env, base + 1600);
  env.send(Event::close(0));
  env.send(Event::close(5));
  env.send(Event::roll(first + 4, 0));
  env.send(Event::close(0));
  env.wait_events_sent();
  expected.assign(timed.begin() + near, timed.end());
  expected.insert(expected.end(), gtd_today.begin(), gtd_today.end());
  expected.insert(expected.end(), day_open.begin(), day_open.end());
  expected.insert(expected.end(), gtd_ahead.begin(), gtd_ahead.end());
  wait_requests(env, log, mark + expected.size(), "the records filed for later");
  expect_sequence(handles_from(log, mark), expected, "records filed for later");
  env.final_checks();
  env.info(format("%zu snapshot records, %u rejected as SNAP_MISPLACED, %zu requests", orders.size(), rejected,
                  log.seen.size()));
}

// Overdue records whose tick lies up to two horizons behind cur
void test_rebuild_overdue_key(Env& env) {
  const uint64_t horizon = env.model.params().horizon();
  uint64_t base = 3 * horizon + 1000000 + env.rng() % 1000000;
  env.jump_time(base * kNsPerTick + 1);
  start(env, 0);
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  std::vector<std::pair<unsigned, uint64_t>> orders;
  for (unsigned h = 0; h < 12; ++h) {
    uint64_t tick = cur + 20 + env.rng() % 40;
    insert_time(env, h, tick);
    orders.push_back({h, tick});
  }
  const unsigned victim = 50;
  insert_time(env, victim, cur + 5000);
  env.wait_events_sent();
  env.run(200);

  // Orders the block never held, as after a lost list
  const uint64_t behind[] = {1, horizon - 1, horizon, horizon + 5, 2 * horizon + 3};
  std::vector<unsigned> overdue;
  for (unsigned k = 0; k < 5; ++k) {
    unsigned h = 60 + k;
    BookOrder order;
    order.gen = env.book.next_gen(h);
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, cur - behind[k]);
    env.book.add(h, order);
    orders.push_back({h, cur - behind[k]});
    overdue.push_back(h);
  }

  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  wait_requests(env, log, overdue.size(), "the overdue records");
  env.set_time_rate(20000);
  run_to_tick(env, cur + 70);
  wait_requests(env, log, orders.size(), "every record");

  std::vector<unsigned> leading = handles_from(log, 0);
  leading.resize(std::min(leading.size(), overdue.size()));
  expect_sequence(leading, overdue, "first requests after the rebuild");
  std::string misses;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    auto it = std::find_if(orders.begin(), orders.end(), [&](const auto& o) { return o.first == q.handle; });
    if (it == orders.end()) throw Fail(format("request for h=%u, which no record holds", q.handle));
    bool late = std::find(overdue.begin(), overdue.end(), q.handle) != overdue.end();
    uint32_t key = uint32_t(env.model.time_key(it->second, cur));
    if (q.key != key || q.overdue != unsigned(late))
      misses += format(" h=%u T=%" PRIu64 " key %u od %u, expected key %u od %d;", q.handle, it->second, q.key,
                       q.overdue, key, int(late));
  }
  if (!misses.empty()) throw Fail("request keys after the rebuild with cur " + std::to_string(cur) + ":" + misses);
  env.final_checks();
  env.info(format("cur %" PRIu64 " at the fault, %zu requests", cur, log.seen.size()));
}

// The overdue list is out of the pool from SNAP_BEGIN until the request of
// its last record is committed, which is when its TVALID rises, so the grant
// is held back to look at each step. Time stands still, so three records
// behind cur that the block never held are overdue. In the second round no
// record is overdue, and the empty list is back before the first request
// after the rebuild is committed.
void test_overdue_pool_return(Env& env) {
  start(env, 0);
  sync_cur(env, 32);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  const uint32_t free = uint32_t(env.model.expected_pool());

  for (unsigned round = 0; round < 2; ++round) {
    bool overdue = round == 0;
    uint64_t cur = env.model.cur_lo();
    unsigned victim = 90 + round;
    insert_time(env, victim, cur + 5000);
    uint64_t due = cur + 3;
    if (!overdue) insert_time(env, 40, due);
    std::vector<unsigned> late;
    for (unsigned k = 0; overdue && k < 3; ++k) {
      unsigned h = 60 + k;
      BookOrder order;
      order.gen = env.book.next_gen(h);
      order.cls = mg::kTime;
      order.expiry = expiry_in(env, cur - 2 - k);
      env.book.add(h, order);
      late.push_back(h);
    }
    env.wait_events_sent();
    env.run(200);
    expect_pool(env, free, 0, "before the fault");

    strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
    request_rebuild(env, Clearing::kUnchecked);
    wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
    env.drain_errlog();
    wait_answered(env, Port::kEmpty, 20000);
    expect_pool(env, free, -1, "before SNAP_BEGIN");

    env.set_grant(Grant::kOff);
    env.send(Event::raw(mg::kSnapBegin));
    env.wait_events_sent();
    env.wait_until([&] { return env.read(MG_GTD_STATUS) & MG_GTD_STATUS_SNAPSHOT; }, 400, "STATUS.SNAPSHOT");
    expect_pool(env, free - 1, 0, "during the snapshot");
    size_t mark = log.seen.size();
    send_records(env, env.book.snapshot());
    wait_recovered(env, 400000, 4);

    if (overdue) {
      for (size_t k = 0; k < late.size(); ++k) {
        if (k) grant_one(env);
        env.wait_until([&] { return env.request_waiting(); }, 2000, format("overdue request %zu on the port", k));
        env.run(8);
        mg::Request q = mg::Request::decode(env.waiting_data());
        if (!q.overdue || q.handle != late[k])
          throw Fail(format("request %zu after the rebuild is h=%u od=%u, expected overdue h=%u", k, q.handle,
                            q.overdue, late[k]));
        bool last = k + 1 == late.size();
        expect_pool(env, last ? free : free - 1, last ? 0 : 1,
                    format("overdue request %zu of %zu waiting for the grant", k + 1, late.size()));
      }
    } else {
      uint64_t at = env.jump_time(due * kNsPerTick + 1);
      env.run(at - env.cycle());
      env.wait_until([&] { return env.request_waiting(); }, 4000, "the first request after the rebuild");
      env.run(8);
      mg::Request q = mg::Request::decode(env.waiting_data());
      if (q.overdue || q.handle != 40)
        throw Fail(format("first request after the rebuild is h=%u od=%u, expected h=40", q.handle, q.overdue));
      expect_pool(env, free, 0, "first request after the rebuild waiting for the grant");
    }

    env.set_grant(Grant::kAlways);
    wait_answered(env, Port::kEmpty, 20000);
    env.run(200);
    expect_pool(env, free, 0, "after the overdue list");
    if (log.seen.size() - mark != (overdue ? late.size() : 1))
      throw Fail(format("round %u: %zu requests after the rebuild", round, log.seen.size() - mark));
  }
  env.final_checks();
}

// A second record for a handle that an earlier record of the snapshot made
// live, with a tick behind cur whose due list no longer waits. It needs the
// overdue list, so it is HANDLE_LIVE when the pool has a list at SNAP_BEGIN
// and SNAP_MISPLACED when three rounds of CLOSEs and a ROLL in FAULT have
// emptied it. No request is sent for it either way.
void test_snap_duplicate_overdue(Env& env) {
  const unsigned first = 50;
  start(env, 0, first);
  sync_cur(env, 32);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  for (bool empty : {false, true}) {
    const char* what = empty ? "pool empty at SNAP_BEGIN" : "free pool list at SNAP_BEGIN";
    uint64_t cur = env.model.cur_lo();
    unsigned h = empty ? 8 : 7, victim = empty ? 91 : 90;
    uint64_t ahead = cur + 40;
    insert_time(env, h, ahead);
    insert_time(env, victim, cur + 5000);
    env.wait_events_sent();
    env.run(200);
    env.drain_errlog();

    strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
    request_rebuild(env, Clearing::kUnchecked);
    for (unsigned round = 0; empty && round < 3; ++round) {
      for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b));
      env.send(Event::roll((env.model.date() + 1) & 0xFFFF, round));
      env.wait_events_sent();
      env.run(100);
    }
    wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
    env.drain_errlog();
    expect_pool(env, empty ? 0 : uint32_t(env.model.expected_pool()), -1, format("%s, before SNAP_BEGIN", what));

    // The book's own record first, then the duplicate
    wait_answered(env, Port::kEmpty, 20000);
    env.send(Event::raw(mg::kSnapBegin));
    auto orders = env.book.snapshot();
    for (const auto& entry : orders) env.send(env.book.snapshot_record(entry.first, entry.second));
    unsigned gen = (env.book.find(h)->gen + 1) & 0xFF;
    env.send(Event::order(mg::kSnapOrder, h, gen, mg::kTime, expiry_in(env, cur - 3), 0, 0));
    uint64_t duplicate = env.model.events_seen() + 1 + orders.size();
    env.send(Event::raw(mg::kSnapEnd));
    wait_recovered(env, 400000, 8);
    env.run(200);
    env.drain_errlog();
    if (env.model.overdue_list() == empty) throw Fail(format("%s: the model has the wrong overdue list", what));
    expect_logged(env, duplicate, empty ? mg::kErrSnapMisplaced : mg::kErrHandleLive,
                  format("%s, duplicate record", what).c_str());

    size_t mark = log.seen.size();
    step_to(env, ahead + 1);
    env.run(400);
    for (size_t k = mark; k < log.seen.size(); ++k) {
      const mg::Request& q = log.seen[k].second;
      if (q.handle == h && q.gen == gen) throw Fail(format("%s: request for the duplicate record", what));
      if (q.overdue) throw Fail(format("%s: overdue request for h=%u", what, q.handle));
    }
    if (log.seen.size() != mark + 1 || log.seen[mark].second.handle != h || log.seen[mark].second.key != ahead)
      throw Fail(format("%s: %zu requests after the rebuild, expected the first record of h=%u", what,
                        log.seen.size() - mark, h));
  }
  env.final_checks();
}

void test_overdue_sparse_grant(Env& env) {
  overdue_case(env, {16, 0, 10, 4, 12, false, {GrantPattern::kPulse, 40, 100}});
}

void test_overdue_sparse_stretch(Env& env) {
  overdue_case(env, {14, 4, 14, 5, 30, true, {GrantPattern::kStretch, 1500, 3000, 1, 6}});
}

void test_overdue_sparse_rare(Env& env) {
  GrantPattern rare{GrantPattern::kRare, 0, 0};
  rare.probability = 1.0 / 60;
  overdue_case(env, {10, 0, 20, 3, 40, false, rare});
}

// SNAP_ORDER records that break CLASS, PAST_HORIZON or DATE_RANGE among
// the records of the book's orders. Some of them carry the handle of an
// order whose own record comes later, which must still be filed. The
// accepted records are requested as usual, the rejected ones only logged,
// and their fresh handles are free for an INSERT after the rebuild.
void test_snap_rejects_mixed(Env& env) {
  const unsigned today = 400;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  uint64_t tick = safe_tick(env) + 800;
  for (unsigned h = 100; h < 120; ++h) insert_time(env, h, tick + env.rng() % 40);
  for (unsigned h = 200; h < 212; ++h) env.send(env.book.insert_day(h, 2, env.cycle()));
  for (unsigned h = 300; h < 312; ++h) env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
  far_orders(env, 1000, 10);
  env.wait_events_sent();
  strike_known(env, 1004, env.book.cancel(1004, false, env.cycle()), kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  wait_answered(env, Port::kEmpty, 20000);
  uint64_t cur = env.read_cur_tick();

  // Bad records, on fresh handles and on handles whose record comes later
  auto orders = env.book.snapshot();
  std::vector<unsigned> later;
  for (const auto& o : orders) later.push_back(o.first);
  std::shuffle(later.begin(), later.end(), env.rng);
  struct Bad {
    Event event;
    unsigned code;
    std::string why;
  };
  std::vector<Bad> bad;
  unsigned fresh = 5000;
  for (unsigned k = 0; k < 12; ++k) {
    bool on_later = k % 2;
    unsigned h = on_later ? later[k] : fresh++;
    unsigned gen = on_later ? env.book.find(h)->gen : 1 + unsigned(env.rng() % 200);
    std::string where = on_later ? format("h=%u whose record follows", h) : format("fresh h=%u", h);
    switch (k % 6) {
      case 0:
        bad.push_back({Event::order(mg::kSnapOrder, h, gen, 3, expiry_in(env, tick), unsigned(env.rng() % 8), today),
                       mg::kErrClass, "class 3 record, " + where});
        break;
      case 1:
        bad.push_back({Event::time_order(mg::kSnapOrder, h, gen, expiry_in(env, cur + kHorizon + 100 + env.rng() % 5000)),
                       mg::kErrPastHorizon, "TIME record past the horizon, " + where});
        break;
      case 2:
        bad.push_back({Event::order(mg::kSnapOrder, h, gen, mg::kDay, 0, 2, (today + 1 + env.rng() % 100) & 0xFFFF),
                       mg::kErrDateRange, "DAY record dated after D, " + where});
        break;
      case 3:
        bad.push_back({Event::order(mg::kSnapOrder, h, gen, mg::kGtd, 0, 2, today), mg::kErrDateRange,
                       "GTD record for D with no ROLL since reset, " + where});
        break;
      case 4:
        bad.push_back({Event::order(mg::kSnapOrder, h, gen, mg::kGtd, 0, 5, (today - 1 - env.rng() % 50) & 0xFFFF),
                       mg::kErrDateRange, "GTD record before D with no ROLL since reset, " + where});
        break;
      default:
        bad.push_back({Event::gtd_order(mg::kSnapOrder, h, gen, (today + 33 + env.rng() % 100) & 0xFFFF),
                       mg::kErrDateRange, "GTD record past the ring, " + where});
        break;
    }
  }

  // Snapshot with the bad records spread in, each ahead of any record of its handle
  std::vector<size_t> slots;
  for (const Bad& b : bad) {
    unsigned h = b.event.handle();
    size_t own = orders.size();
    for (size_t k = 0; k < orders.size(); ++k)
      if (orders[k].first == h) own = k;
    slots.push_back(env.rng() % (std::min(own, orders.size()) + 1));
  }
  std::vector<uint64_t> bad_index(bad.size());
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k <= orders.size(); ++k) {
    for (size_t b = 0; b < bad.size(); ++b)
      if (slots[b] == k) {
        env.send(bad[b].event);
        bad_index[b] = newest(env);
      }
    if (k < orders.size()) env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  }
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env, 400000, 8);
  env.run(200);
  env.drain_errlog();
  for (size_t b = 0; b < bad.size(); ++b) expect_outcome(env, bad_index[b], mg::kRejected, bad[b].code, bad[b].why);
  env.check_counters();

  // Fresh handles of the bad records are free
  for (unsigned h = 5000; h < fresh; ++h) {
    insert_time(env, h, tick + 50);
    expect_outcome(env, newest(env), mg::kEffect, 0, format("INSERT on h=%u after its rejected record", h));
  }

  // Every accepted record expires
  env.set_time_rate(50000);
  run_to_tick(env, tick + 60);
  env.set_time_rate(5000);
  env.send(Event::close(2));
  env.send(Event::close(3));
  env.send(Event::roll(today + 1, 3));
  env.send(Event::close(3));
  env.wait_events_sent();
  env.quiesce();
  std::vector<unsigned> expected;
  for (const auto& o : orders)
    if (o.first < 1000) expected.push_back(o.first);
  for (unsigned h = 5000; h < fresh; ++h) expected.push_back(h);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen)
    if (entry.second.handle < 1000 || (entry.second.handle >= 5000 && entry.second.handle < fresh))
      seen.push_back(entry.second.handle);
  std::sort(expected.begin(), expected.end());
  std::sort(seen.begin(), seen.end());
  expect_sequence(seen, expected, "orders requested after the rebuild, by handle");
  detach(env);
  env.final_checks();
}

}  // namespace tb
