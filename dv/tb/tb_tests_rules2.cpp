// Close and roll limits, high tick bits, counter clear and repeated faults

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

uint64_t close_time(Env& env, uint64_t tick) { return (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick; }

std::vector<unsigned> handles_of(const RequestLog& log, unsigned cls) {
  std::vector<unsigned> handles;
  for (const auto& entry : log.seen)
    if (entry.second.cls == cls) handles.push_back(entry.second.handle);
  return handles;
}

void expect_pool(Env& env, unsigned value, const char* what) {
  uint32_t pool = env.read(MG_GTD_POOL);
  mg::Counter expect = env.model.pool(env.apb_access_cycle());
  if (expect.lo != value || expect.hi != value)
    throw Fail(format("POOL %s: the model expects %s, the test meant %u", what, expect.text().c_str(), value));
  if (pool != value) throw Fail(format("POOL = %u %s, expected %u", pool, what, value));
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
    env.send(Event::close(bucket, close_time(env, cur + offset)));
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
  env.send(Event::close(bucket, close_time(env, cur + kHorizon - 1)));
  expect_outcome(env, newest(env), mg::kEffect, 0, "CLOSE one tick inside the horizon");
  env.send(Event::day_order(mg::kInsert, 60000, 1, bucket));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrSessionClosed, "DAY insert behind the waiting CLOSE");
  env.run(2000);
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~(1u << bucket), "BUCKETS with the far CLOSE waiting");
  if (!log.seen.empty()) throw Fail(format("h=%u requested while the far CLOSE waits", log.seen[0].second.handle));
  env.drain_errlog();

  // Eight more waiting closes push the far one out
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
  for (size_t i = 0; i < order.size(); ++i) env.send(Event::close(order[i], close_time(env, cur + 50 + 10 * i)));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= day[bucket].size(); }, 20000, "the orders of the far CLOSE");
  env.run(500);
  expect_sequence(handles_of(log, mg::kDay), day[bucket], "the far CLOSE made due by the eighth waiting one");

  env.set_time_rate(rate);
  reach_close_ticks(env);
  env.run(2000);
  std::vector<unsigned> expected = day[bucket];
  for (unsigned b : order) {
    const std::vector<unsigned>& list = b == bucket ? reopened : day[b];
    expected.insert(expected.end(), list.begin(), list.end());
  }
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

// Ticks with the upper bits in CUR_TICK_HI and NOW_TICK_HI and the TIME key
// carrying T[31:0]. Today's PTP time is near 2^40.7 ticks, far above where
// the other tests run. By seed time crosses a 2^32 boundary, where the key
// wraps to 0, or the edge of bit 31.
void test_tick_high_bits(Env& env) {
  static const uint64_t kEdges[3] = {uint64_t(0x19B) << 32, (uint64_t(0x800) << 32) + (1ull << 31),
                                     (uint64_t(0x19B) << 32) + (1ull << 31)};
  const uint64_t edge = kEdges[env.options.seed % 3];
  const uint64_t first = edge - 40;
  start_at(env, first, 0, 500);
  env.book.timing = {2, 10, true};
  RequestLog log;
  log.attach(env);

  auto expect_ticks = [&](uint64_t tick, const char* what) {
    uint32_t now_lo = env.read(MG_GTD_NOW_TICK_LO), now_hi = env.read(MG_GTD_NOW_TICK_HI);
    uint32_t cur_lo = env.read(MG_GTD_CUR_TICK_LO), cur_hi = env.read(MG_GTD_CUR_TICK_HI);
    if (now_lo != uint32_t(tick) || now_hi != uint32_t(tick >> 32) || cur_lo != uint32_t(tick) ||
        cur_hi != uint32_t(tick >> 32))
      throw Fail(format("%s: NOW_TICK %x:%08x and CUR_TICK %x:%08x, expected %" PRIx64 " in both", what, now_hi, now_lo,
                        cur_hi, cur_lo, tick));
    env.read_cur_tick();
  };
  sync_cur(env, 200);
  expect_ticks(first, "at the start");

  // Orders on both sides of the boundary
  std::vector<std::pair<uint64_t, unsigned>> timed;
  unsigned handle = 10;
  std::vector<uint64_t> ticks;
  for (int k = -3; k <= 3; ++k) ticks.insert(ticks.end(), 2, edge + k);
  std::shuffle(ticks.begin(), ticks.end(), env.rng);
  for (uint64_t tick : ticks) {
    insert_time(env, handle, tick);
    timed.push_back({tick, handle++});
  }
  const uint64_t exact[3] = {edge * kNsPerTick - 1, edge * kNsPerTick, edge * kNsPerTick + 1};
  for (uint64_t ns : exact) {
    env.send(env.book.insert_time(handle, ns, env.cycle()));
    timed.push_back({mg::tick_of_expiry(ns), handle++});
  }
  std::vector<unsigned> day;
  for (unsigned k = 0; k < 3; ++k) {
    env.send(env.book.insert_day(handle, 2, env.cycle()));
    day.push_back(handle++);
  }
  env.send(Event::close(2, edge * kNsPerTick + 500));

  // Horizon and elapsed checks at full width
  env.send(Event::time_order(mg::kInsert, 60000, 1, first * kNsPerTick));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrElapsed, "TIME insert at cur");
  env.send(Event::time_order(mg::kInsert, 60001, 1, (first + kHorizon) * kNsPerTick));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrPastHorizon, "TIME insert a horizon ahead");
  env.send(env.book.insert_time(handle++, (first + kHorizon - 1) * kNsPerTick, env.cycle()));
  expect_outcome(env, newest(env), mg::kEffect, 0, "TIME insert one tick inside the horizon");
  env.run(200);
  env.drain_errlog();
  if (!log.seen.empty()) throw Fail(format("h=%u requested before its tick", log.seen[0].second.handle));

  // Across the boundary
  env.set_time_rate(10000);
  run_to_tick(env, edge - 1);
  uint32_t hi = env.read(MG_GTD_NOW_TICK_HI);
  if (hi != uint32_t((edge - 1) >> 32)) throw Fail(format("NOW_TICK_HI = 0x%x one tick before the boundary", hi));
  run_to_tick(env, edge + 8);
  freeze_time(env);
  expect_ticks(env.now_tick(), "past the boundary");

  std::vector<unsigned> expected = close_order(timed, edge + 1, day);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    seen.push_back(q.handle);
    if (q.cls != mg::kTime) continue;
    auto it = std::find_if(timed.begin(), timed.end(), [&](const auto& t) { return t.second == q.handle; });
    if (it != timed.end() && q.key != uint32_t(it->first))
      throw Fail(format("h=%u for tick %" PRIx64 " has key 0x%08x", q.handle, it->first, q.key));
  }
  expect_sequence(seen, expected, "requests across the edge");
  env.final_checks();
}

// COUNTER_CLEAR zeroes every counter at once, including those only errors,
// the scrubber and a rebuild move, and they count afresh from there. The
// error log keeps its entries.
void test_counter_clear(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  const uint32_t counters[] = {MG_GTD_CNT_EVENTS,        MG_GTD_CNT_REJECTED,  MG_GTD_CNT_STALE,
                               MG_GTD_CNT_REQUESTS,      MG_GTD_CNT_ACCEPTS,   MG_GTD_CNT_STALE_REJECTS,
                               MG_GTD_CNT_PROTOCOL,      MG_GTD_CNT_CORRECTED, MG_GTD_CNT_UNCORRECTABLE,
                               MG_GTD_CNT_DROPPED,       MG_GTD_CNT_SCRUB_LISTS, MG_GTD_CNT_SCRUB_MISMATCH,
                               MG_GTD_CNT_ERRLOG_LOST};
  const char* const names[] = {"CNT_EVENTS",   "CNT_REJECTED",     "CNT_STALE",          "CNT_REQUESTS",
                               "CNT_ACCEPTS",  "CNT_STALE_REJECTS", "CNT_PROTOCOL",      "CNT_CORRECTED",
                               "CNT_UNCORRECTABLE", "CNT_DROPPED", "CNT_SCRUB_LISTS",    "CNT_SCRUB_MISMATCH",
                               "CNT_ERRLOG_LOST"};
  const size_t count = sizeof counters / sizeof counters[0];
  far_orders(env, 1000, 12);
  uint64_t tick = safe_tick(env) + 6;
  for (unsigned h = 0; h < 6; ++h) insert_time(env, h, tick + h);
  env.wait_events_sent();
  run_to_tick(env, tick + 8);
  env.run(300);

  // A stale-reject of an order the book cancelled under its request
  Watch watch;
  watch.attach(env);
  mg::Request held = held_request(env, watch, 50, 20000);
  env.send(env.book.cancel(50, false, env.cycle()));
  env.wait_events_sent();
  env.inject_reply(reply_word(held, false), 2);
  env.run(100);
  detach(env);

  // Protocol error, stale event, lost log entries
  env.inject_reply(uint32_t(30) | 77u << 8 | 3u << 24);
  env.send(Event::remove(mg::kCancel, 1000, (env.book.find(1000)->gen + 1) & 0xFF));
  env.drain_errlog();
  for (int k = 0; k < 18; ++k) env.send(Event::raw(0x100ull * k));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  // Corrected on a CANCEL, then a scrub pass
  uint64_t word = env.peek(Ram::kInfo, 1001);
  env.run(8);
  if (env.peek(Ram::kInfo, 1001) != word) throw Fail("the info word of h=1001 is still changing");
  env.poke(Ram::kInfo, 1001, word ^ (1ull << (env.rng() % Env::ram_width(Ram::kInfo))));
  env.send(env.book.cancel(1001, false, env.cycle()));
  env.wait_events_sent();
  env.write(MG_GTD_SCRUB_INTERVAL, 0);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  env.run(10000);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);

  // Uncorrectable, and the rebuild after it
  strike_known(env, 1002, env.book.cancel(1002, false, env.cycle()), kFrontEnd);
  rebuild(env, Clearing::kReady);
  env.quiesce();
  env.check_counters();
  const uint32_t moved[] = {MG_GTD_CNT_EVENTS,       MG_GTD_CNT_REJECTED,  MG_GTD_CNT_STALE,
                            MG_GTD_CNT_REQUESTS,     MG_GTD_CNT_ACCEPTS,   MG_GTD_CNT_STALE_REJECTS,
                            MG_GTD_CNT_PROTOCOL,     MG_GTD_CNT_CORRECTED, MG_GTD_CNT_UNCORRECTABLE,
                            MG_GTD_CNT_SCRUB_LISTS,  MG_GTD_CNT_ERRLOG_LOST};
  for (uint32_t addr : moved) {
    size_t i = size_t(std::find(counters, counters + count, addr) - counters);
    if (!env.read(addr)) throw Fail(format("%s is still 0 before COUNTER_CLEAR", names[i]));
  }

  // Clear with three entries in the log
  for (int k = 0; k < 3; ++k) env.send(Event::raw(0x200ull * (k + 1)));
  env.wait_events_sent();
  env.run(200);
  uint32_t high_water = env.read(MG_GTD_SKID_HIGH_WATER);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_COUNTER_CLEAR);
  expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_ENABLE, "CTRL after COUNTER_CLEAR");
  for (size_t i = 0; i < count; ++i) {
    uint32_t value = env.read(counters[i]);
    if (value) throw Fail(format("%s = %u after COUNTER_CLEAR", names[i], value));
  }
  expect_reg(env, MG_GTD_ERRLOG_LEVEL, 3, "ERRLOG_LEVEL after COUNTER_CLEAR");
  env.info(format("SKID_HIGH_WATER %u before COUNTER_CLEAR and %u after", high_water,
                  env.read(MG_GTD_SKID_HIGH_WATER)));
  env.drain_errlog();
  env.faults_injected = false;
  env.errors_injected = false;

  // Counting afresh
  env.set_time_rate(5000);
  tick = safe_tick(env) + 6;
  for (unsigned h = 100; h < 104; ++h) insert_time(env, h, tick);
  env.send(Event::raw(0x300));
  env.send(Event::remove(mg::kFill, 1003, (env.book.find(1003)->gen + 1) & 0xFF));
  env.wait_events_sent();
  run_to_tick(env, tick + 2);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  uint64_t scrub_from = env.apb_access_cycle();
  env.run(5000);
  uint32_t lists = env.read(MG_GTD_CNT_SCRUB_LISTS);
  uint64_t most = (env.apb_access_cycle() - scrub_from) / 7 + 1;
  if (!lists || lists > most)
    throw Fail(format("CNT_SCRUB_LISTS = %u %" PRIu64 " cycles after SCRUB_EN, expected 1 to %" PRIu64, lists,
                      env.apb_access_cycle() - scrub_from, most));
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
  env.final_checks();
}

namespace {

// Places a double-bit error where the given unit meets it first, and waits
// for FAULT with FAULT_INFO naming that unit
void fault_from(Env& env, int source, unsigned victim) {
  switch (source) {
    case kFrontEnd:
      strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
      return;
    case kAudit:
      env.wait_events_sent();
      env.run(100);
      corrupt(env, Ram::kInfo, victim);
      env.write(MG_GTD_SCRUB_INTERVAL, 0);
      env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
      wait_fault(env, 200000, kReadCause | kReadCur, kAudit);
      return;
    default: {
      uint64_t tick = level0_tick(env);
      for (unsigned k = 0; k < 6; ++k) insert_time(env, victim - 3 + k, tick);
      env.wait_events_sent();
      env.run(100);
      corrupt(env, Ram::kInfo, victim);
      run_to_tick(env, tick);
      wait_fault(env, 8 * 200 * 4, kReadCause | kReadCur, kEmitter);
      return;
    }
  }
}

}  // namespace

// FAULT_INFO names the cause of the latest FAULT, so after a rebuild a
// second fault from another unit must show that unit, and IRQ_STATUS.FAULT
// must rise again after it was cleared in the first FAULT.
void test_fault_info_second(Env& env) {
  static const int kPairs[3][2] = {{kFrontEnd, kAudit}, {kAudit, kEmitter}, {kEmitter, kFrontEnd}};
  const int* sources = kPairs[env.options.seed % 3];
  start(env, 5000);
  env.book.timing = {2, 6, false};
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_FAULT);
  far_orders(env, 1000, 20);
  env.wait_events_sent();

  const unsigned victims[2] = {1005, 1013};
  const unsigned emitter_victims[2] = {2003, 2103};
  for (int round = 0; round < 2; ++round) {
    int source = sources[round];
    fault_from(env, source, source == kEmitter ? emitter_victims[round] : victims[round]);
    uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
    if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x in FAULT %d", irq, round + 1));
    uint32_t info = env.read(MG_GTD_FAULT_INFO);
    if (info != (1u | unsigned(source) << 8))
      throw Fail(format("FAULT_INFO = 0x%x in FAULT %d, expected 0x%x", info, round + 1, 1u | unsigned(source) << 8));

    // W1C in FAULT, and the bit stays clear until the next FAULT
    env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_FAULT);
    irq = env.read(MG_GTD_IRQ_STATUS);
    if (irq & MG_GTD_IRQ_FAULT) throw Fail(format("IRQ_STATUS = 0x%x after clearing FAULT in FAULT", irq));
    rebuild(env, Clearing::kReady);
    irq = env.read(MG_GTD_IRQ_STATUS);
    if (irq & MG_GTD_IRQ_FAULT) throw Fail(format("IRQ_STATUS = 0x%x after the rebuild, FAULT set again", irq));
    env.write(MG_GTD_IRQ_STATUS, 0x7F);
    env.info(format("FAULT_INFO 0x%x after rebuild %d", env.read(MG_GTD_FAULT_INFO), round + 1));
    env.run(2000);
  }

  uint64_t tick = safe_tick(env) + 6;
  for (unsigned h = 100; h < 108; ++h) insert_time(env, h, tick + h % 3);
  run_to_tick(env, tick + 4);
  env.run(500);
  env.final_checks();
}

}  // namespace tb
