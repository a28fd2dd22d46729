// Rejected events, error precedence and event fields

#include <algorithm>
#include <cinttypes>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;

namespace tb {

namespace {

// The newest event must have been rejected with the given code
void expect_rejected(Env& env, unsigned code, const std::string& what) {
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kRejected || r.code != code)
    throw Fail(format("%s: the model does not reject ev#%" PRIu64 " %s with %s", what.c_str(), r.index,
                      r.event.text().c_str(), mg::error_name(code)));
}

// A live INSERT on h in the class the round asks for, built without the book
Event live_insert(Env& env, unsigned kind, unsigned h, unsigned gen) {
  if (kind == 1) return Event::day_order(mg::kInsert, h, gen, 3);
  if (kind == 2) return Event::gtd_order(mg::kInsert, h, gen, (env.model.date() + 1) & 0xFFFF);
  return Event::time_order(mg::kInsert, h, gen, expiry_in(env, safe_tick(env) + 3000));
}

const char* kind_name(unsigned kind) { return kind == 1 ? "DAY" : kind == 2 ? "GTD" : "TIME"; }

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

// An AMEND moves h to a tick that comes due while its first request is out,
// so the refiled order is taken off its list and its second request waits
// for the first reply. The book then sends an INSERT on h that the block
// must refuse with HANDLE_LIVE, and later answers the first request. Time
// stands still from the pop on and the block stays quiet for well over 64
// cycles before the reply, so the model demands the second request after an
// accept, and after a stale-reject the refiled order stays filed and must be
// requested all the same.
void test_refused_insert_second_request(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 6, false};
  Traffic traffic;
  traffic.attach(env);

  struct Round {
    unsigned kind;
    bool accept;
    bool same_gen;
  };
  std::vector<Round> rounds = {
      {0, true, false}, {1, true, true}, {2, true, false}, {0, false, false}, {1, false, true}};
  std::rotate(rounds.begin(), rounds.begin() + env.options.seed % rounds.size(), rounds.end());

  unsigned handle = 3000 + unsigned(env.rng() % 1000);
  for (const Round& round : rounds) {
    unsigned h = handle++;
    std::string name = format("h=%u, refused %s INSERT, first reply %s", h, kind_name(round.kind),
                              round.accept ? "accept" : "stale-reject");

    // First request out and held
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return traffic.count(h) == 1; }, 40000, name + ": the first request");
    mg::Request first = traffic.requests[h][0].second;

    // Refile to a tick that comes due, then stop time
    uint64_t moved = safe_tick(env) + 2 + env.rng() % 4;
    env.send(env.book.amend(h, far_time(env, moved)));
    env.wait_events_sent();
    run_to_tick(env, moved + 1);
    uint64_t rate = freeze_time(env);
    env.run(200);
    if (traffic.count(h) != 1) throw Fail(name + ": the refiled order was requested before the first reply");

    // The refused INSERT
    unsigned gen = round.same_gen ? first.gen : (first.gen + 1 + env.rng() % 254) & 0xFF;
    env.send(live_insert(env, round.kind, h, gen));
    env.wait_events_sent();
    uint64_t insert_at = env.model.record(env.model.events_seen() - 1).cycle;
    expect_rejected(env, mg::kErrHandleLive, name);
    env.run(150);
    env.drain_errlog();
    env.run(100);
    if (traffic.count(h) != 1) throw Fail(name + ": a request for h before the first reply");

    // First reply, 64 quiet cycles or more after the INSERT
    if (round.accept) env.book.remove(h, env.cycle());
    uint64_t reply_at = env.cycle() + 1;
    env.inject_reply(reply_word(first, round.accept), 1);
    uint64_t limit = env.cycle() + 4000;
    while (!(traffic.count(h) == 2 && traffic.replies[h].size() == 2) && env.cycle() < limit) env.step();
    if (traffic.count(h) < 2) {
      env.info(format("%s: INSERT taken at cycle %" PRIu64 ", reply at %" PRIu64 ", no second request by %" PRIu64,
                      name.c_str(), insert_at, reply_at, env.cycle()));
      // The model reports the missing request when it demands one
      env.final_checks();
      throw Fail(name + ": no second request, and the model does not demand one");
    }
    const mg::Request& second = traffic.requests[h][1].second;
    bool reply_accept = traffic.replies[h][1].second & MG_GTD_RSP_ACCEPT;
    if (second.gen != first.gen || second.cls != mg::kTime || second.key != uint32_t(moved) ||
        reply_accept == round.accept)
      throw Fail(format("%s: second request g=%u class=%u key=%u answered with %s, expected g=%u TIME key=%" PRIu64,
                        name.c_str(), second.gen, second.cls, second.key, reply_accept ? "accept" : "stale-reject",
                        first.gen, moved));
    env.info(format("%s: second request %" PRIu64 " cycles after the first reply", name.c_str(),
                    traffic.requests[h][1].first - reply_at));

    env.run(300);
    env.drain_errlog();
    if (traffic.count(h) != 2) throw Fail(format("%s: %zu requests for h", name.c_str(), traffic.count(h)));
    env.check_counters();
    env.set_time_rate(rate);
  }
  detach(env);
  env.final_checks();
}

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

}  // namespace tb
