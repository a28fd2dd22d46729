// Reset in a rebuild, snapshot rejects, error order and ROLL precedence

#include <algorithm>
#include <cinttypes>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;

namespace tb {

namespace {

// Handles above the book's random traffic, free for the test's own orders
constexpr unsigned kMixHandles = 32768;

// Book traffic with orders resting, then quiet streams
void busy_block(Env& env, uint64_t cycles) {
  env.mix = order_mix();
  env.mix.handle_count = kMixHandles;
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.6);
  run_mix(env, cycles);
  env.set_grant(Grant::kAlways);
  env.wait_events_sent();
}

// Live events in FAULT, built without the book so that it still rests what
// the block holds
Event live_event(Env& env, const std::vector<std::pair<unsigned, BookOrder>>& orders, unsigned fresh) {
  uint64_t ahead = expiry_in(env, safe_tick(env) + 3000 + env.rng() % 500);
  if (orders.empty() || env.rng() % 3 == 0) return Event::time_order(mg::kInsert, fresh, 1, ahead);
  const auto& pick = orders[env.rng() % orders.size()];
  switch (env.rng() % 3) {
    case 0: return Event::remove(mg::kCancel, pick.first, pick.second.gen);
    case 1: return Event::remove(mg::kFill, pick.first, pick.second.gen);
    default: return Event::time_order(mg::kAmend, pick.first, pick.second.gen, ahead);
  }
}

// Back out of a reset into normal operation: register values of a fresh
// block, NOT_ENABLED before the enable, then traffic and expiries
void after_reset(Env& env, const std::string& when, unsigned date) {
  env.faults_injected = false;
  env.wait_ready();
  env.write_date(date);
  size_t index = env.model.events_seen();
  env.send(Event::time_order(mg::kInsert, 100, 1, expiry_in(env, safe_tick(env) + 500)));
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(100);
  for (size_t k = index; k < index + 2; ++k)
    expect_outcome(env, k, mg::kRejected, mg::kErrNotEnabled, when + ", before the enable");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, (when + ", BUCKETS before the enable").c_str());
  env.drain_errlog();
  env.enable();
  expect_reg(env, MG_GTD_DATE, date, (when + ", DATE after the enable").c_str());

  RequestLog log;
  log.attach(env);
  uint64_t tick = safe_tick(env) + 10;
  std::vector<std::pair<uint64_t, unsigned>> timed;
  for (unsigned h = 40000; h < 40012; ++h) {
    uint64_t t = tick + env.rng() % 6;
    insert_time(env, h, t);
    timed.push_back({t, h});
  }
  env.wait_events_sent();
  run_to_tick(env, tick + 8);
  env.run(600);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  expect_sequence(seen, close_order(timed, 0, {}), when + ", the first orders after reset");
  detach(env);
  busy_block(env, 15000);
}

}  // namespace

// rst_n asserted while the clear pass of a rebuild runs and again in the
// middle of a snapshot, each time with orders resting and live events on
// s_evt. The block must come out of reset like a fresh one and work
// normally. The seed picks the point in the clear pass, from the wait for
// list operations in flight to its last part.
void test_reset_in_rebuild(Env& env) {
  start(env, 5000, 100);
  busy_block(env, 20000);
  far_orders(env, 41000, 12);

  // Reset in the clear pass
  strike_known(env, 41005, env.book.cancel(41005, false, env.cycle()), kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  uint64_t requested = env.cycle();
  uint64_t offset;
  switch (env.options.seed % 3) {
    case 0: offset = 2 + env.rng() % 10; break;
    case 1: offset = 200 + env.rng() % 30000; break;
    default: offset = 30000 + env.rng() % 30000; break;
  }
  unsigned live = 0;
  auto resting = env.book.snapshot();
  while (env.cycle() < requested + offset) {
    if (env.events_queued() < 4) env.send(live_event(env, resting, 42000 + live++ % 20000));
    env.step();
  }
  if (offset > 100) {
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & MG_GTD_STATUS_CLEARING))
      throw Fail(format("STATUS = 0x%x %" PRIu64 " cycles after REBUILD_REQ, the clear pass has ended", status, offset));
  }
  env.info(format("reset %" PRIu64 " cycles into the clear pass, %u live events", env.cycle() - requested, live));
  env.reset_dut(1 + unsigned(env.rng() % 8));
  after_reset(env, "reset in the clear pass", 200);

  // Reset in the snapshot
  far_orders(env, 41000, 12);
  strike_known(env, 41007, env.book.cancel(41007, false, env.cycle()), kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  wait_answered(env, Port::kEmpty, 20000);
  auto orders = env.book.snapshot();
  size_t cut = orders.size() / 4 + env.rng() % (orders.size() / 2);
  uint64_t first = env.model.events_seen();
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k < orders.size(); ++k) {
    env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
    if (k % 5 == 4) env.send(live_event(env, orders, 42000 + live++ % 20000));
  }
  env.wait_until([&] { return env.model.events_seen() >= first + 1 + cut + cut / 5; }, 20000, "the records ahead of the reset");
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_SNAPSHOT)) throw Fail(format("STATUS = 0x%x in the snapshot", status));
  env.info(format("reset after %" PRIu64 " of %zu snapshot records and live events", env.model.events_seen() - first,
                  orders.size()));
  env.reset_dut(1 + unsigned(env.rng() % 8));
  after_reset(env, "reset in the snapshot", 300);
  env.final_checks();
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

// With ENABLE clear every event is NOT_ENABLED, in FAULT, during the clear
// pass, at REBUILD_READY and in the snapshot. INSERT, CANCEL, FILL and
// AMEND are RECOVERING there only with ENABLE set, and a CLOSE or ROLL that
// would take effect in FAULT changes nothing.
void test_not_enabled_in_fault(Env& env) {
  const unsigned today = 200;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  uint64_t tick = safe_tick(env) + 1000;
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, tick + env.rng() % 20);
  for (unsigned h = 200; h < 206; ++h) env.send(env.book.insert_day(h, 2, env.cycle()));
  for (unsigned h = 300; h < 306; ++h) env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
  env.send(Event::close(5));
  far_orders(env, 1000, 10);
  strike_known(env, 1003, env.book.cancel(1003, false, env.cycle()), kFrontEnd);
  env.drain_errlog();

  unsigned fresh = 5000;
  auto disabled = [&](const std::string& phase, uint32_t status_bit) {
    env.enable(false);
    uint32_t buckets = env.read(MG_GTD_BUCKETS);
    auto orders = env.book.snapshot();
    const auto& o = orders[env.rng() % orders.size()];
    std::vector<Event> events = {
        Event::time_order(mg::kInsert, fresh++, 1, expiry_in(env, tick + 100)),
        Event::remove(mg::kCancel, o.first, o.second.gen),
        Event::remove(mg::kFill, o.first, o.second.gen),
        Event::time_order(mg::kAmend, o.first, o.second.gen, expiry_in(env, tick + 200)),
        Event::order(mg::kInsert, fresh++, 1, 3, 0, 0, 0),
        Event::close(3),
        Event::roll((today + 1) & 0xFFFF, 5),
        Event::raw(11),
    };
    std::shuffle(events.begin(), events.end(), env.rng);
    uint64_t index = env.model.events_seen();
    for (const Event& e : events) env.send(e);
    env.wait_events_sent();
    env.run(150);
    for (size_t k = 0; k < events.size(); ++k)
      expect_outcome(env, index + k, mg::kRejected, mg::kErrNotEnabled, phase + ", ENABLE clear");
    expect_reg(env, MG_GTD_BUCKETS, buckets, (phase + ", BUCKETS after events with ENABLE clear").c_str());
    expect_reg(env, MG_GTD_DATE, today, (phase + ", DATE after a ROLL with ENABLE clear").c_str());
    env.enable(true);
    env.send(Event::remove(mg::kCancel, o.first, o.second.gen));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrRecovering, phase + ", ENABLE set");
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & status_bit)) throw Fail(format("%s: STATUS = 0x%x at the end of the round", phase.c_str(), status));
    env.drain_errlog();
  };

  disabled("FAULT", MG_GTD_STATUS_FAULT);
  request_rebuild(env, Clearing::kUnchecked);
  disabled("clear pass", MG_GTD_STATUS_CLEARING);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  disabled("REBUILD_READY", MG_GTD_STATUS_REBUILD_READY);

  wait_answered(env, Port::kEmpty, 20000);
  auto orders = env.book.snapshot();
  size_t half = orders.size() / 2;
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k < half; ++k) env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  disabled("snapshot", MG_GTD_STATUS_SNAPSHOT);
  for (size_t k = half; k < orders.size(); ++k) env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env, 400000, 8);
  env.drain_errlog();

  // The orders expire as before
  RequestLog log;
  log.attach(env);
  env.set_time_rate(50000);
  run_to_tick(env, tick + 30);
  env.set_time_rate(5000);
  env.send(Event::close(2));
  env.send(Event::roll((today + 1) & 0xFFFF, 5));
  env.send(Event::close(5));
  env.wait_events_sent();
  env.quiesce();
  size_t expected = 0;
  for (const auto& o : orders) expected += o.first < 1000;
  size_t seen = 0;
  for (const auto& entry : log.seen) seen += entry.second.handle < 1000;
  if (seen != expected) throw Fail(format("%zu requests after the rebuild for %zu orders", seen, expected));
  detach(env);
  env.final_checks();
}

namespace {

// The first uncorrectable word of the FAULT, met by the emitter or by the
// scrubber, then a CANCEL over a second bad word. Returns FAULT_INFO.
uint32_t first_fault(Env& env, int source) {
  env.book.timing = {2, 6, false};
  far_orders(env, 1000, 20);
  env.wait_events_sent();
  if (source == kAudit) {
    env.run(100);
    corrupt(env, Ram::kInfo, 1005);
    env.write(MG_GTD_SCRUB_INTERVAL, 0);
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
    wait_fault(env, 200000, kReadCause | kReadCur, kAudit);
  } else {
    uint64_t tick = level0_tick(env);
    for (unsigned h = 2000; h < 2006; ++h) insert_time(env, h, tick);
    env.wait_events_sent();
    env.run(100);
    corrupt(env, Ram::kInfo, 2003);
    run_to_tick(env, tick);
    wait_fault(env, 8 * 200 * 4, kReadCause | kReadCur, kEmitter);
  }
  const uint32_t first = 1u | unsigned(source) << 8;

  // The CANCEL is rejected, and no list operation of it may change the cause
  corrupt(env, Ram::kInfo, 1012);
  env.send(env.book.cancel(1012, false, env.cycle()));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrRecovering, "CANCEL in FAULT");
  env.run(200);
  env.info(format("CNT_UNCORRECTABLE %u after a CANCEL in FAULT over a bad word", env.read(MG_GTD_CNT_UNCORRECTABLE)));
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO after a CANCEL in FAULT over a second bad word");
  env.drain_errlog();
  return first;
}

void orders_after_reset(Env& env) {
  env.reset_dut();
  env.faults_injected = false;
  env.wait_ready();
  env.enable();
  env.set_time_rate(5000);
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < 8; ++h) insert_time(env, h, tick + h);
  run_to_tick(env, tick + 12);
  env.run(200);
  env.final_checks();
}

}  // namespace

// FAULT_INFO keeps the cause of the first uncorrectable word, here from the
// emitter or the scrubber, through the FAULT, the clear pass and
// REBUILD_READY, and the block recovers with the rebuild.
void test_fault_info_first(Env& env) {
  start(env, 5000);
  const uint32_t first = first_fault(env, env.options.seed % 2 ? kAudit : kEmitter);
  request_rebuild(env, Clearing::kUnchecked);
  env.run(1000 + env.rng() % 30000);
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_CLEARING)) throw Fail(format("STATUS = 0x%x, the clear pass has ended", status));
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO in the clear pass");
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO at REBUILD_READY");
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.info(format("FAULT_INFO 0x%x after SNAP_END", env.read(MG_GTD_FAULT_INFO)));
  env.drain_errlog();
  step_to(env, env.model.cur_lo() + 21500);
  env.final_checks();
  orders_after_reset(env);
}

// A second uncorrectable word met by a SNAP_ORDER. The rebuild started at
// REBUILD_REQ, so this is a new FAULT, and FAULT_INFO names its cause (an
// uncorrectable word met by the front end) although STATUS.FAULT never
// dropped. The model has no notion of a snapshot cut short, so the test
// reads the registers and starts over from reset.
void test_fault_info_snapshot(Env& env) {
  start(env, 5000);
  const uint32_t first = first_fault(env, env.options.seed % 2 ? kAudit : kEmitter);
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  wait_answered(env, Port::kEmpty, 20000);
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO at REBUILD_READY");
  uint32_t uncorrectable = env.read(MG_GTD_CNT_UNCORRECTABLE);

  auto orders = env.book.snapshot();
  size_t k = env.rng() % (orders.size() / 2);
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t i = 0; i < k; ++i) env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, orders[k].first);
  env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  env.wait_events_sent();
  env.run(200);
  uint32_t count = env.read(MG_GTD_CNT_UNCORRECTABLE);
  if (count != uncorrectable + 1)
    throw Fail(format("CNT_UNCORRECTABLE = %u after record %zu met a double-bit error, expected %u", count, k,
                      uncorrectable + 1));
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_FAULT)) throw Fail(format("STATUS = 0x%x after the second word", status));
  env.info(format("STATUS 0x%x after the record over the second word", status));
  expect_reg(env, MG_GTD_FAULT_INFO, 1u | unsigned(kFrontEnd) << 8, "FAULT_INFO after a second word met in the snapshot");
  orders_after_reset(env);
}

}  // namespace tb
