// Overdue lists under a sparse grant, and handle reuse after the accept of a refiled order
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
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

// helpers

void start(Env& env, uint64_t ns_per_cycle, unsigned date = 0) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  if (date) env.write_date(date);
  env.enable();
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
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

void wait_answered(Env& env, uint64_t limit = 40000) {
  env.wait_until([&] { return env.outstanding() == 0 && env.book.replies_pending() == 0 && !env.request_waiting(); },
                 limit, "the book to answer every request");
}

struct RequestLog {
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
  }
};

// Requests and replies of one handle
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

// Empties the error log through the model. An entry for the given event
// index is returned instead of being handed to the model, which would only
// report a mismatch without the case around it.
bool log_holds(Env& env, uint64_t index, unsigned& code) {
  for (int entries = 0; entries < 64; ++entries) {
    if (!(env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F)) return false;
    uint32_t info = env.read(MG_GTD_ERRLOG_INFO);
    uint32_t order = env.read(MG_GTD_ERRLOG_ORDER);
    uint32_t logged = env.read(MG_GTD_ERRLOG_INDEX);
    if (logged == uint32_t(index)) {
      code = MG_GTD_ERRLOG_CODE(info);
      return true;
    }
    env.model.on_log_entry(logged, MG_GTD_ERRLOG_CODE(info), info, order);
    env.write(MG_GTD_ERRLOG_POP, 1);
  }
  throw Fail("error log does not empty");
}

// Rebuild steps

uint64_t wait_fault(Env& env, int64_t hit) {
  uint64_t end = env.cycle() + 4000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail("STATUS.FAULT not set within 4000 cycles of a double-bit error");
    env.run(8);
  }
  uint64_t seen = env.cycle();
  uint32_t cause = env.read(MG_GTD_FAULT_INFO);
  if ((cause & 0xFF) != 1) throw Fail(format("FAULT_INFO = 0x%x, expected cause 1", cause));
  env.model.enter_fault(seen, hit);
  uint64_t cur = env.read_cur_tick();
  env.info(format("FAULT seen at cycle %" PRIu64 ", cur %" PRIu64, seen, cur));
  return seen;
}

// A double-bit error in the victim's info word, met by the event. Nothing
// else is sent until the FAULT is seen, so the model knows the event.
uint64_t strike(Env& env, unsigned victim, const Event& event) {
  env.wait_events_sent();
  env.run(100);
  env.poke(Ram::kInfo, victim, env.peek(Ram::kInfo, victim) ^ 0x5);
  env.faults_injected = true;
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env, int64_t(env.model.events_seen() - 1));
}

void request_rebuild(Env& env) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  env.model.rebuild_request(env.apb_access_cycle());
}

void wait_rebuild_ready(Env& env) {
  uint64_t end = env.cycle() + 150000;
  uint32_t status;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (!(status & MG_GTD_STATUS_FAULT)) throw Fail(format("STATUS = 0x%x during clearing, FAULT is low", status));
    if (env.cycle() >= end) throw Fail("STATUS.REBUILD_READY not set within 150000 cycles of REBUILD_REQ");
    env.run(8);
  }
  env.model.rebuild_ready(env.cycle());
}

void wait_recovered(Env& env) {
  env.wait_events_sent(400000);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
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
  sync_cur(env);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  const unsigned victim = 1000;
  for (unsigned h = victim; h < victim + 8; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);

  // DAY records dated before their bucket's reopening, whose old list has drained
  std::set<unsigned> lost;
  if (c.overdue_day) {
    for (unsigned h = 900; h < 904; ++h) env.send(env.book.insert_day(h, old_bucket, env.cycle()));
    env.send(Event::close(old_bucket));
    env.wait_events_sent();
    wait_answered(env);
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
  wait_answered(env);
  unsigned ordinary = handle;

  strike(env, victim, env.book.cancel(victim, false, env.cycle()));
  if (!c.running) {
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.run(100);
  }
  env.drain_errlog();
  request_rebuild(env);
  wait_rebuild_ready(env);

  // Snapshot with the grant withheld, so the prefetch queue is full at SNAP_END
  std::vector<unsigned> expected;
  for (const auto& entry : env.book.snapshot())
    if (lost.count(entry.first)) expected.push_back(entry.first);
  env.set_grant(Grant::kOff);
  size_t before = log.seen.size();
  wait_answered(env);
  env.send(Event::raw(mg::kSnapBegin));
  for (const auto& entry : env.book.snapshot()) env.send(env.book.snapshot_record(entry.first, entry.second));
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env);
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

// Handle reuse after the accept of a refiled order

enum class Drain { kTick, kClose, kBurst, kShort };

const char* drain_name(Drain kind) {
  switch (kind) {
    case Drain::kTick: return "a long list of one tick";
    case Drain::kClose: return "a CLOSE list";
    case Drain::kBurst: return "a long list of one tick, inside a stream of 72 AMENDs with the grant open";
    default: return "one-order lists of consecutive ticks, right after a grant";
  }
}

struct ReuseRound {
  Drain kind;
  unsigned delay;
  unsigned length;
};

struct ReuseState {
  Watch watch;
  unsigned filler = 10000;
  unsigned bucket = 0;
  std::vector<unsigned> far;
  unsigned failures = 0;
};

// Order h is requested and the book holds the reply. An AMEND refiles h
// under a far tick, a long list starts draining under a grant of one cycle
// in 40, and the book accepts the first request. The INSERT that reuses h
// has its last beat delay cycles after the accept. One-order lists are
// checked out right after each grant, and there the accept follows a grant
// by two cycles. For the AMEND stream the grant is opened, so the drain
// contends with the stream and the skid queue rises above 8. From then on
// the front end takes every slot and the UNLINK of the refiled order waits
// behind the INSERT.
void reuse_round(Env& env, ReuseState& s, unsigned h, const ReuseRound& r) {
  std::string name = format("h=%u, INSERT %u cycles after the accept, during %s", h, r.delay, drain_name(r.kind));
  Watch& watch = s.watch;
  watch.follow(h);
  env.book.hold(h);
  env.set_grant(Grant::kAlways);
  uint64_t first_tick = safe_tick(env) + 2;
  insert_time(env, h, first_tick);
  uint64_t list_tick = first_tick + 30;
  for (unsigned k = 0; k < r.length; ++k) {
    if (r.kind == Drain::kClose) env.send(env.book.insert_day(s.filler++, s.bucket, env.cycle()));
    else insert_time(env, s.filler++, r.kind == Drain::kShort ? list_tick + k : list_tick);
  }
  env.wait_until([&] { return !watch.requests.empty(); }, 40000, format("%s: the first request", name.c_str()));
  mg::Request first = watch.requests[0].second;

  // Refile while the request is out
  env.send(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
  env.wait_events_sent();
  env.run(100);
  uint64_t amend_index = env.model.events_seen() - 1;

  // The long list drains under the slow grant
  uint64_t sent = env.requests_sent;
  env.set_grant(Grant::kRandom, 1.0 / 40);
  ReplyTiming timing = env.book.timing;
  if (r.kind == Drain::kClose) {
    env.send(Event::close(s.bucket));
  } else if (r.kind == Drain::kShort) {
    uint64_t at = env.jump_time((list_tick + r.length + 2) * kNsPerTick + 1);
    env.run(at - env.cycle());
  } else {
    run_to_tick(env, list_tick + 1);
  }
  env.wait_until([&] { return env.requests_sent >= sent + 6; }, 20000, format("%s: the drain", name.c_str()));
  env.wait_events_sent();
  env.run(8);
  env.wait_until([&] { return env.book.replies_pending() == 0; }, 2000, format("%s: a free reply slot", name.c_str()));
  if (r.kind == Drain::kShort) {
    // Later replies, so the accept is the first one due
    env.book.timing = {8, 8, true};
    uint64_t granted = env.requests_sent;
    env.wait_until([&] { return env.requests_sent > granted; }, 4000, format("%s: a grant", name.c_str()));
  }
  if (!watch.replies.empty()) throw Fail(format("%s: h=%u answered before the test's accept", name.c_str(), h));

  // Accept, then the INSERT. Events from an idle queue have their last beats
  // 2, 4, 6 ... cycles after they are queued.
  uint64_t now = env.cycle();
  env.book.remove(h, now);
  uint64_t reuse_tick = safe_tick(env) + 40;
  Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), now);
  uint64_t accept_at, index;
  if (r.kind == Drain::kBurst) {
    const unsigned ahead = 48, behind = 24;
    std::vector<Event> events;
    auto amend_far = [&](unsigned k) {
      return env.book.amend(s.far[k % s.far.size()], far_time(env, safe_tick(env) + 4000 + env.rng() % 2000));
    };
    for (unsigned k = 0; k < ahead; ++k) events.push_back(amend_far(k));
    events.push_back(reuse);
    for (unsigned k = 0; k < behind; ++k) events.push_back(amend_far(ahead + k));
    index = env.model.events_seen() + ahead;
    accept_at = now + 2 * (ahead + 1) - r.delay;
    env.inject_reply(reply_word(first, true), accept_at - now);
    env.set_grant(Grant::kAlways);
    for (const Event& e : events) env.send(e);
  } else {
    index = env.model.events_seen();
    accept_at = now + 1;
    env.inject_reply(reply_word(first, true), 1);
    env.run(r.delay - 1);
    env.send(reuse);
  }
  env.wait_until([&] { return env.cycle() > accept_at; }, 200, format("%s: the accept", name.c_str()));
  uint64_t drained = env.requests_sent - sent;
  env.wait_events_sent();
  const mg::EventRecord record = env.model.record(index);
  if (watch.replies.size() != 1 || watch.replies[0].first != accept_at || record.cycle != accept_at + r.delay ||
      record.event.beat0 != reuse.beat0)
    throw Fail(format("%s: accept at cycle %" PRIu64 " and INSERT at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), watch.replies.empty() ? 0 : watch.replies[0].first, record.cycle, accept_at,
                      accept_at + r.delay));
  if (record.possible != mg::kEffect)
    throw Fail(format("%s: the model does not file the INSERT of h=%u g=%u", name.c_str(), h, reuse.gen()));

  env.book.timing = timing;

  // A HANDLE_LIVE or any other entry for the INSERT fails the round
  env.run(150);
  unsigned code = 0;
  if (log_holds(env, index, code))
    throw Fail(format("%s: ev#%" PRIu64 " INSERT h=%u g=%u T=%" PRIu64 " (last beat at cycle %" PRIu64
                      ") was rejected with %s. The first request h=%u g=%u key=%u left at cycle %" PRIu64
                      ", ev#%" PRIu64 " AMEND refiled it under a far tick, the accept was taken at cycle %" PRIu64
                      " after %" PRIu64 " requests of the drain. The model files the INSERT.",
                      name.c_str(), index, h, reuse.gen(), reuse_tick, record.cycle, mg::error_name(code), h,
                      first.gen, first.key, watch.requests[0].first, amend_index, accept_at, drained));

  // The new order expires at its own tick, and the refiled one never
  env.set_grant(Grant::kHalf);
  run_to_tick(env, reuse_tick + 2);
  env.wait_until([&] { return watch.requests.size() >= 2; }, 40000,
                 format("%s: the request for h=%u g=%u", name.c_str(), h, reuse.gen()));
  env.run(100);
  const mg::Request& second = watch.requests[1].second;
  if (watch.requests.size() != 2 || second.gen != reuse.gen() || second.key != uint32_t(reuse_tick))
    throw Fail(format("%s: %zu requests for h=%u, the second g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(),
                      watch.requests.size(), h, second.gen, second.key, reuse.gen(), reuse_tick));

  // The bucket opens again for the next CLOSE round
  if (r.kind == Drain::kClose) {
    wait_answered(env);
    env.run(200);
    env.send(Event::roll((env.model.date() + 1) & 0xFFFF, s.bucket));
    env.wait_events_sent();
    env.run(100);
    s.bucket = (s.bucket + 1) % 8;
  }
  env.drain_errlog();
}

// Random races of refiled orders

TrafficMix race_mix() {
  TrafficMix mix;
  mix.insert = 40;
  mix.cancel = 15;
  mix.fill = 10;
  mix.amend = 20;
  mix.close = 2;
  mix.roll = 3;
  mix.stale = 2;
  mix.time = 60;
  mix.day = 30;
  mix.gtd = 10;
  mix.close_ahead = 30;
  mix.ahead_min = 2;
  mix.ahead_max = 300;
  mix.resting_target = 600;
  return mix;
}

struct RaceTally {
  unsigned accepts = 0, stale = 0, repops = 0, exact = 0;
};

// Order h is requested with the reply held, and an AMEND refiles it under a
// far tick or one that comes due again at once. The book then either accepts
// and reuses h, or answers stale-reject, cancels h and reuses it. The INSERT
// must be filed in both.
void race_case(Env& env, Watch& watch, RaceTally& tally) {
  int picked = env.book.take_handle(env.cycle(), env.mix.handle_count);
  if (picked < 0) return;
  unsigned h = unsigned(picked);
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return !watch.requests.empty(); }, 60000, format("the request of h=%u", h));
  mg::Request first = watch.requests[0].second;

  bool repop = env.rng() % 5 < 2;
  uint64_t moved = repop ? safe_tick(env) + 1 + env.rng() % 3 : safe_tick(env) + 2000 + env.rng() % 2000;
  env.send(env.book.amend(h, far_time(env, moved)));
  env.wait_events_sent();
  env.run(env.rng() % 60);
  if (repop) run_to_tick(env, moved + 1);
  tally.repops += repop;

  bool accept = env.rng() % 3 != 0;
  unsigned delay = std::vector<unsigned>{1, 2, 3, 4, 8, 16}[env.rng() % 6];
  uint64_t index;
  Event reuse;
  if (accept) {
    // Exact placement needs the reply channel to itself, otherwise the INSERT waits for the accept
    for (int wait = 0; wait < 400 && env.book.replies_pending(); ++wait) env.step();
    bool exact = env.book.replies_pending() == 0;
    env.book.remove(h, env.cycle());
    reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 4 + env.rng() % 60), env.cycle());
    env.inject_reply(reply_word(first, true), 1);
    if (exact) {
      env.run(delay - 1);
    } else {
      env.wait_until([&] { return !watch.replies.empty(); }, 4000, format("the accept of h=%u", h));
      env.run(delay);
    }
    index = env.model.events_seen();
    env.send(reuse);
    tally.exact += exact;
    ++tally.accepts;
  } else {
    index = env.model.events_seen() + 1;
    env.send(env.book.cancel(h, env.rng() % 2, env.cycle()));
    env.inject_reply(reply_word(first, false), 1 + env.rng() % 8);
    env.run(env.rng() % 8);
    reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 4 + env.rng() % 60), env.cycle());
    env.send(reuse);
    ++tally.stale;
  }
  env.wait_events_sent();
  const mg::EventRecord record = env.model.record(index);
  if (record.event.beat0 != reuse.beat0) throw Fail(format("h=%u: ev#%" PRIu64 " is not the reuse INSERT", h, index));
  if (record.possible != mg::kEffect)
    throw Fail(format("h=%u: the model does not file the INSERT g=%u after the %s", h, reuse.gen(),
                      accept ? "accept" : "stale-reject and CANCEL"));
  env.run(150);
  unsigned code = 0;
  if (log_holds(env, index, code)) {
    uint64_t reply = watch.replies.empty() ? 0 : watch.replies[0].first;
    throw Fail(format("h=%u: ev#%" PRIu64 " INSERT g=%u with its last beat at cycle %" PRIu64
                      " was rejected with %s. The first request g=%u left at cycle %" PRIu64
                      ", an AMEND refiled it under tick %" PRIu64 "%s, and the book answered %s at cycle %" PRIu64
                      ". The model files the INSERT.",
                      h, index, reuse.gen(), record.cycle, mg::error_name(code), first.gen, watch.requests[0].first,
                      moved, repop ? ", which came due again" : "",
                      accept ? "accept" : "stale-reject, with a CANCEL", reply));
  }
}

}  // namespace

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

void test_reuse_during_drain(Env& env) {
  start(env, 20000, 30);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 6, false};
  ReuseState s;
  s.watch.attach(env);
  for (unsigned h = 100; h < 116; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    s.far.push_back(h);
  }
  env.wait_events_sent();

  unsigned handle = 2000, rounds = 0;
  const Drain kinds[] = {Drain::kTick, Drain::kClose, Drain::kShort, Drain::kBurst};
  const unsigned lengths[] = {300, 200, 60, 120};
  for (unsigned k = 0; k < 4; ++k)
    for (unsigned delay : {1u, 2u, 4u, 8u, 16u}) {
      reuse_round(env, s, handle++, {kinds[k], delay, lengths[k]});
      ++rounds;
    }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
  env.info(format("%u rounds, %" PRIu64 " requests", rounds, env.requests_sent));
}

void test_reuse_race_random(Env& env) {
  start(env, 4000 + env.rng() % 4000, 30);
  env.mix = race_mix();
  env.book.timing = {1, 40, true};
  env.set_event_gap(2, 6);
  Watch watch;
  RaceTally tally;
  const double grants[] = {0.05, 0.2, 0.5, 1.0};
  for (unsigned round = 0; round < 30; ++round) {
    env.set_grant(Grant::kRandom, grants[env.rng() % 4]);
    env.on_request = nullptr;
    env.on_reply = nullptr;
    env.traffic(true);
    for (uint64_t done = 0, length = 1500 + env.rng() % 3000; done < length; done += 500) {
      env.run(500);
      env.drain_errlog();
    }
    env.traffic(false);
    env.wait_events_sent();

    // A list due in a few ticks, so the race meets a drain. At most 200
    // events back to back take about three ticks at the slowest time rate.
    env.set_event_gap(2, 2);
    uint64_t tick = safe_tick(env) + 6;
    for (unsigned n = 20 + env.rng() % 180; n > 0; --n) {
      int h = env.book.take_handle(env.cycle(), env.mix.handle_count);
      if (h >= 0) insert_time(env, unsigned(h), tick);
    }
    env.wait_events_sent();
    env.set_event_gap(2, 6);
    watch.attach(env);
    race_case(env, watch, tally);
    env.drain_errlog();
  }
  env.on_request = nullptr;
  env.on_reply = nullptr;

  // Let every waiting CLOSE reach its close tick
  env.set_grant(Grant::kAlways);
  uint64_t last = env.model.last_close_tick();
  if (last >= env.now_tick()) {
    env.wait_events_sent();
    uint64_t at = env.jump_time((last + 1) * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
  }
  env.final_checks();
  env.info(format("%u accepts (%u placed exactly) and %u stale-rejects before reuse, %u refiled to a due tick, %" PRIu64
                  " requests, %" PRIu64 " events",
                  tally.accepts, tally.exact, tally.stale, tally.repops, env.requests_sent, env.model.events_seen()));
}

}  // namespace tb
