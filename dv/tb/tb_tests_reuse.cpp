// Handle reuse around accepts, stale-rejects and refiled orders

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <numeric>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Reuse behind an accepted refiled order

// The book accepts the first request and reuses its handle with an INSERT
// whose last beat comes lag cycles after the accept's handshake, or as soon
// as it can be sent
Event accept_and_reuse(Env& env, Watch& watch, const mg::Request& first, unsigned lag) {
  unsigned h = first.handle;
  env.book.remove(h, env.cycle());
  env.inject_reply(reply_word(first, true), 0);
  env.wait_until([&] { return !watch.replies.empty(); }, 100, format("the accept of h=%u", h));
  uint64_t accepted = watch.replies[0].first;
  if (accepted + lag > env.cycle() + 2) env.run(accepted + lag - env.cycle() - 2);
  Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 30), env.cycle());
  env.send(reuse);
  env.wait_events_sent();
  return reuse;
}

// The reuse must take effect, and the new order must be requested once.
void expect_reuse_filed(Env& env, Watch& watch, const Event& reuse, size_t before, const char* what) {
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kEffect) throw Fail(format("%s: model does not file the INSERT that reuses h=%u", what, reuse.handle()));
  env.drain_errlog();
  run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
  env.run(400);
  env.drain_errlog();
  size_t seen = 0;
  for (size_t k = before; k < watch.requests.size(); ++k)
    if (watch.requests[k].second.gen == reuse.gen()) ++seen;
  if (seen != 1)
    throw Fail(format("%s: h=%u g=%u requested %zu times, expected once", what, reuse.handle(), reuse.gen(), seen));
}

// Refiled orders

struct Refiled {
  mg::Request first;
  uint64_t tick;
};

// h is requested two ticks ahead with the book holding its reply. While the
// request waits on the port without a grant, an AMEND refiles h ahead ticks
// on. Returns the request once the grant has let it through, and the new tick.
Refiled refile_waiting(Env& env, Watch& watch, unsigned h, uint64_t ahead) {
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.wait_until([&] { return env.request_waiting(); }, 20000, format("the first request of h=%u", h));
  uint64_t tick = safe_tick(env) + ahead;
  env.send(env.book.amend(h, far_time(env, tick)));
  env.wait_events_sent();
  env.run(20);
  env.set_grant(Grant::kAlways);
  env.wait_until([&] { return watch.requests.size() == 1; }, 2000, format("the first request of h=%u", h));
  return {watch.requests[0].second, tick};
}

// The reused order's request must be the second of h, for its own tick, and
// nothing of h may follow it
void expect_reused(Env& env, Watch& watch, const std::string& name, const Event& reuse, uint64_t tick,
                   uint64_t limit) {
  unsigned h = reuse.handle();
  env.wait_until([&] { return watch.requests.size() >= 2; }, limit,
                 format("%s: the request for the reused h=%u g=%u", name.c_str(), h, reuse.gen()));
  env.run(100);
  const mg::Request& second = watch.requests[1].second;
  if (watch.requests.size() != 2 || second.gen != reuse.gen() || second.key != uint32_t(tick))
    throw Fail(format("%s: %zu requests for h=%u, the second g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(),
                      watch.requests.size(), h, second.gen, second.key, reuse.gen(), tick));
}

// Reuse around the second request of a refiled order

// The second request of an amended order is stale-rejected by the book after
// its accept of the first, and the book may reuse the handle from that accept
// on. The stale-reject comes offset cycles after the last beat of an INSERT
// that reuses the handle, behind fifteen events that it waits for.
void repop_reuse_rounds(Env& env, Watch& watch, const std::vector<unsigned>& fillers, unsigned& h,
                        const std::vector<int>& offsets) {
  for (int offset : offsets) {
    ++h;
    Refiled refiled = refile_waiting(env, watch, h, 3);
    mg::Request first = refiled.first;
    uint64_t moved = refiled.tick;
    // The refiled order comes due and waits behind the first request
    env.book.hold(h);
    run_to_tick(env, moved + 1);
    env.run(200);
    if (watch.requests.size() != 1) throw Fail(format("h=%u: second request sent before the first reply", h));
    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 0);
    env.wait_until([&] { return watch.requests.size() == 2; }, 2000, format("the second request of h=%u", h));
    mg::Request second = watch.requests[1].second;
    if (second.gen != first.gen || second.key != uint32_t(moved))
      throw Fail(format("h=%u: second request g=%u key=%u, expected g=%u key=%" PRIu64, h, second.gen, second.key,
                        first.gen, moved));

    uint64_t reuse_tick = safe_tick(env) + 40;
    Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), env.cycle());
    uint64_t last = queue_behind(env, fillers, {reuse});
    uint64_t reply_at = uint64_t(int64_t(last) + offset);
    env.inject_reply(reply_word(second, false), reply_at - env.cycle());
    const mg::EventRecord& r = last_record(env, last, "reuse INSERT");
    if (r.possible != mg::kEffect)
      throw Fail(format("h=%u: the model does not file the INSERT that reuses the handle", h));
    env.run(200);
    if (watch.replies.size() != 2 || watch.replies[1].first != reply_at)
      throw Fail(format("h=%u: stale-reject not taken at cycle %" PRIu64, h, reply_at));
    env.drain_errlog();
    run_to_tick(env, reuse_tick + 2);
    env.run(300);
    if (watch.requests.size() != 3 || watch.requests[2].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u inserted %d cycles from the stale-reject was not requested", h, reuse.gen(),
                        -offset));
    env.drain_errlog();
  }
}

// Reuse after a held stale-reject

// The reply comes offset cycles after the settling event's last beat, and
// the INSERT an even number of cycles after that event. A negative gap puts
// the INSERT right behind the settling event and the reply after both.
unsigned reply_offset(const ReuseCase& c) {
  if (c.gap < 0) return unsigned(2 - c.gap);
  return unsigned(c.gap % 2 + (c.gap == 0 ? 2 : 0)) + 2 * c.later;
}

std::string case_name(const ReuseCase& c) {
  return format("%s%s, stale-reject %u cycles after its last beat, INSERT %d cycles after the stale-reject",
                c.opcode == mg::kAmend ? "AMEND and CANCEL" : mg::opcode_name(c.opcode),
                c.busy ? " behind 15 AMENDs" : "", reply_offset(c), c.gap);
}

// Accept with the window full while the refiled order comes due

void run_until(Env& env, uint64_t cycle) {
  if (cycle < env.cycle()) throw Fail(format("cycle %" PRIu64 " already passed at %" PRIu64, cycle, env.cycle()));
  env.run(cycle - env.cycle());
}

struct WrapTally {
  unsigned rounds = 0, second = 0;
};

// h and 31 fillers of tick t0 fill the window and the book holds all 32
// requests. An AMEND moves h to t1 while its request is out. ahead orders
// of t1 are filed before the AMEND and so sit ahead of the refiled copy,
// and trailing orders of t1 and t1 + 1 behind it. The accept for h lands
// offset cycles from the edge of t1 and the INSERT of h with the next
// generation gap cycles after the accept.
void wrap_round(Env& env, Traffic& traffic, unsigned& handle, unsigned ahead, int offset, unsigned gap, WrapTally& tally) {
  const unsigned window = unsigned(env.model.params().window);
  unsigned h = handle++;
  for (unsigned g = 0; g < 6; ++g) env.book.next_gen(h);
  std::string name = format("h=%u, %u ahead of the refiled copy, accept %+d cycles from its tick edge, INSERT %u later", h,
                            ahead, offset, gap);

  uint64_t t0 = safe_tick(env) + 3;
  std::vector<unsigned> fillers;
  env.book.hold(h);
  insert_time(env, h, t0);
  for (unsigned k = 1; k < window; ++k) {
    unsigned f = handle++;
    env.book.hold(f);
    insert_time(env, f, t0);
    fillers.push_back(f);
  }
  uint64_t t1 = t0 + 16;
  for (unsigned k = 0; k < ahead; ++k) insert_time(env, handle++, t1);
  env.wait_events_sent();
  env.wait_until([&] { return env.outstanding() == window; }, 40000, name + ": a full window");
  if (traffic.count(h) != 1) throw Fail(name + ": no request for h in the full window");
  mg::Request first = traffic.requests[h][0].second;
  for (unsigned f : fillers)
    if (traffic.count(f) != 1 || traffic.requests[f][0].first < traffic.requests[h][0].first)
      throw Fail(format("%s: h is not the oldest request of the window (h=%u)", name.c_str(), f));

  env.send(env.book.amend(h, far_time(env, t1)));
  env.wait_events_sent();
  env.run(100);
  for (unsigned k = 0; k < 4; ++k) insert_time(env, handle++, t1);
  for (unsigned k = 0; k < 2; ++k) insert_time(env, handle++, t1 + 1);
  env.wait_events_sent();

  uint64_t edge;
  while ((edge = env.model.timeline().crossing(t1)) == mg::kNever) env.run(20);
  uint64_t accept_at = uint64_t(int64_t(edge) + offset);
  if (accept_at <= env.cycle() + 2) throw Fail(name + ": the accept cannot be placed");
  env.inject_reply(reply_word(first, true), accept_at - env.cycle());
  env.book.remove(h, env.cycle());

  uint64_t reuse_tick = t1 + 10;
  run_until(env, accept_at + gap - 2);
  Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), env.cycle());
  env.send(reuse);
  env.wait_events_sent();
  uint64_t reuse_index = env.model.events_seen() - 1;
  const auto& replies = traffic.replies[h];
  if (replies.empty() || replies[0].first != accept_at || env.model.record(reuse_index).cycle != accept_at + gap)
    throw Fail(format("%s: accept at cycle %" PRId64 " and INSERT at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), replies.empty() ? int64_t(-1) : int64_t(replies[0].first),
                      env.model.record(reuse_index).cycle, accept_at, accept_at + gap));
  if (env.model.record(reuse_index).possible != mg::kEffect)
    throw Fail(name + ": the model does not file the INSERT of the reused handle");

  // The book answers the fillers, one reply a cycle
  env.run(200);
  unsigned delay = 1;
  for (unsigned f : fillers) {
    env.book.remove(f, env.cycle());
    env.inject_reply(reply_word(traffic.requests[f][0].second, true), delay++);
  }
  run_to_tick(env, reuse_tick + 1);
  wait_answered(env, Port::kIgnored, 40000);
  env.run(200);
  env.drain_errlog();

  // R, perhaps the second request of the refiled copy, then the new order
  const auto& seen = traffic.requests[h];
  const mg::Request& last = seen.back().second;
  if (seen.size() < 2 || seen.size() > 3 || last.gen != reuse.gen() || last.key != uint32_t(reuse_tick))
    throw Fail(format("%s: %zu requests for h, the last g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(), seen.size(),
                      last.gen, last.key, reuse.gen(), reuse_tick));
  if (seen.size() == 3) {
    const mg::Request& second = seen[1].second;
    const auto& answer = traffic.replies[h];
    if (second.gen != first.gen || second.key != uint32_t(t1) || answer.size() < 2 || (answer[1].second & MG_GTD_RSP_ACCEPT))
      throw Fail(format("%s: second request g=%u key=%u is not the refiled copy answered with stale-reject", name.c_str(),
                        second.gen, second.key));
    env.info(format("%s: accept at cycle %" PRIu64 ", INSERT g=%u at %" PRIu64 ", the refiled copy g=%u sent again at %" PRIu64,
                    name.c_str(), accept_at, reuse.gen(), accept_at + gap, second.gen, seen[1].first));
    ++tally.second;
  }
  ++tally.rounds;
}

// Reuse during a drain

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
  expect_reused(env, watch, name, reuse, reuse_tick, 40000);

  // The bucket opens again for the next CLOSE round
  if (r.kind == Drain::kClose) {
    wait_answered(env, Port::kEmpty, 40000);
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
  TrafficMix mix = order_mix();
  mix.close = 2;
  mix.roll = 3;
  mix.time = 60;
  mix.day = 30;
  mix.gtd = 10;
  mix.close_ahead = 30;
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
  mg::Request first = held_request(env, watch, h, 60000);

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

// Reuse ahead of the UNLINK of a refiled order

enum class Then { kNothing, kCancel, kAmend };

const char* then_name(Then then) {
  switch (then) {
    case Then::kCancel: return "CANCEL";
    case Then::kAmend: return "AMEND";
    default: return "nothing";
  }
}

}  // namespace

// Reuse case of handle_reuse_after_stale and random_release

// The book holds the request of h, executes the settling event and answers
// stale-reject while that event's operation is still to issue. Events go
// back to back from an idle queue, so the k-th one has its last beat 2k
// cycles after they are queued. Spacers amend far fillers, or without them
// cancel the spare handle, which is never live. Only a test without other
// traffic can ask for the placement to be exact.
void reuse_case(Env& env, Watch& watch, unsigned h, const ReuseCase& c, const std::vector<unsigned>& fillers,
                 unsigned spare, bool exact) {
  std::string name = case_name(c);
  mg::Request first = held_request(env, watch, h, 40000);

  auto spacer = [&](size_t k) {
    if (fillers.empty()) return Event::remove(mg::kCancel, spare, 0);
    return env.book.amend(fillers[k % fillers.size()], far_time(env, safe_tick(env) + 4000 + env.rng() % 2000));
  };
  std::vector<Event> events;
  if (c.busy)
    for (size_t k = 0; k < 15; ++k) events.push_back(spacer(k));
  if (c.opcode == mg::kAmend) {
    events.push_back(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
    events.push_back(env.book.cancel(h, false, env.cycle()));
  } else {
    events.push_back(env.book.cancel(h, c.opcode == mg::kFill, env.cycle()));
  }
  size_t settle = events.size();
  unsigned offset = reply_offset(c);
  unsigned spacers = c.gap < 0 ? 0 : (unsigned(c.gap) + offset) / 2 - 1;
  for (unsigned k = 0; k < spacers; ++k) events.push_back(spacer(15 + k));
  Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 4), env.cycle());
  events.push_back(reuse);

  uint32_t stale_before = env.read(MG_GTD_CNT_STALE);
  uint32_t rejected_before = env.read(MG_GTD_CNT_REJECTED);
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  uint64_t first_index = env.model.events_seen();
  for (const Event& e : events) env.send(e);
  uint64_t reply_at = now + 2 * settle + offset;
  env.inject_reply(reply_word(first, false), reply_at - env.cycle());
  env.wait_events_sent();
  uint64_t reuse_index = first_index + events.size() - 1;
  const mg::EventRecord record = env.model.record(reuse_index);
  env.wait_until([&] { return !watch.replies.empty(); }, 2000, format("%s: the stale-reject for h=%u", name.c_str(), h));
  uint64_t reply_cycle = watch.replies[0].first;
  uint64_t insert_at = uint64_t(int64_t(reply_at) + c.gap);
  if (exact && (reply_cycle != reply_at || record.cycle != insert_at))
    throw Fail(format("%s: stale-reject at cycle %" PRIu64 " and INSERT at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), reply_cycle, record.cycle, reply_at, insert_at));
  if (record.possible != mg::kEffect)
    throw Fail(format("%s: the model does not file the INSERT of h=%u", name.c_str(), h));

  // A HANDLE_LIVE for the INSERT shows up at the head of the error log
  env.run(150);
  if (env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F) {
    uint32_t info = env.read(MG_GTD_ERRLOG_INFO);
    uint32_t index = env.read(MG_GTD_ERRLOG_INDEX);
    if (index == reuse_index)
      throw Fail(format("%s: INSERT h=%u g=%u with its last beat at cycle %" PRIu64 ", %" PRId64
                        " cycles after the stale-reject of g=%u (cycle %" PRIu64 "), was rejected with code %u %s",
                        name.c_str(), h, reuse.gen(), record.cycle, int64_t(record.cycle) - int64_t(reply_cycle),
                        first.gen, reply_cycle, MG_GTD_ERRLOG_CODE(info), mg::error_name(MG_GTD_ERRLOG_CODE(info))));
  }
  env.drain_errlog();
  if (exact) {
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE);
    uint32_t rejected_after = env.read(MG_GTD_CNT_REJECTED);
    uint32_t expect_stale = fillers.empty() ? spacers + (c.busy ? 15 : 0) : 0;
    if (stale_after - stale_before != expect_stale || rejected_after != rejected_before)
      throw Fail(format("%s: %u stale and %u rejected events, expected %u and 0", name.c_str(), stale_after - stale_before,
                        rejected_after - rejected_before, expect_stale));
  }

  // The new order expires at its own tick and nothing else of h is requested
  uint64_t tick = mg::tick_of_expiry(reuse.expiry());
  run_to_tick(env, tick + 1);
  expect_reused(env, watch, name, reuse, tick, 20000);
}

void test_reuse_after_accept(Env& env) {
  start(env, 20000);
  const unsigned latency = 300;
  env.book.timing = {latency, latency, false};
  uint64_t reply_cycle = 0, last_beat = 0;
  env.on_reply = [&](uint64_t cycle, uint32_t) { reply_cycle = cycle; };
  env.on_event = [&](uint64_t cycle, const mg::EventRecord&) { last_beat = cycle; };
  unsigned handle = 9000;
  for (int lag : {0, 0, 1, 2, 3, 5, 8, 20, 100}) {
    unsigned h = handle++;
    uint64_t request_cycle = 0;
    env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (q.handle == h) request_cycle = cycle;
    };
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_events_sent();
    env.wait_until([&] { return request_cycle != 0; }, 20000, "the first request");
    // Beat 1 is taken two cycles after the event is queued
    uint64_t target = request_cycle + latency + uint64_t(lag);
    if (target < env.cycle() + 2) throw Fail("reuse insert cannot be placed");
    env.run(target - env.cycle() - 2);
    uint64_t tick = safe_tick(env) + 1;
    env.send(env.book.insert_time(h, expiry_in(env, tick), env.cycle()));
    env.wait_events_sent();
    if (last_beat < reply_cycle || reply_cycle < request_cycle + latency)
      throw Fail(format("h=%u: reuse beat at %" PRIu64 " ahead of the accept at %" PRIu64, h, last_beat, reply_cycle));
    const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
    if (r.possible != mg::kEffect) throw Fail(format("h=%u: model does not file the reuse insert", h));
    run_to_tick(env, tick + 2);
    env.run(latency + 100);
    env.drain_errlog();
  }
  env.on_request = nullptr;
  env.book.timing = {2, 2, false};
  env.final_checks();
}

// Counterexample: the book amends an order whose request is on its way,
// accepts the request and reuses the handle at once. The relinked order
// waits for the emitter's UNLINK, and the INSERT must not meet it.
void test_model_reuse_before_unlink(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned handle = 3000;
  for (unsigned lag : {0u, 1u, 2u, 4u, 8u}) {
    unsigned h = handle++;
    mg::Request first = held_request(env, watch, h, 20000);

    // AMEND to a far tick, applied while the request is out
    env.send(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
    env.wait_events_sent();
    env.run(150);
    if (!watch.replies.empty()) throw Fail(format("h=%u answered before the test's accept", h));

    Event reuse = accept_and_reuse(env, watch, first, lag);
    size_t before = watch.requests.size();
    expect_reuse_filed(env, watch, reuse, before, format("lag %u", lag).c_str());
  }

  // Again while a forward step drains 80 one-order lists, which keeps the
  // drain sequencer busy and the UNLINK waiting
  unsigned h = handle++;
  mg::Request first = held_request(env, watch, h, 20000);
  env.send(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
  uint64_t base = safe_tick(env) + 20;
  for (unsigned k = 0; k < 80; ++k) insert_time(env, 3300 + k, base + k);
  env.wait_events_sent();
  env.run(150);
  uint64_t sent = env.requests_sent;
  uint64_t at = env.jump_time((base + 90) * kNsPerTick + 1);
  env.wait_until([&] { return env.cycle() >= at && env.requests_sent >= sent + 5; }, 20000,
                 "the drains after the step");
  Event reuse = accept_and_reuse(env, watch, first, 0);
  expect_reuse_filed(env, watch, reuse, watch.requests.size(), "busy drain");

  detach(env);
  env.final_checks();
}

// Counterexample: an AMEND moves an order whose request is out to a tick
// that falls due before the accept. The relinked order is popped again and
// its second request waits for the first tag. The book accepts the first
// request and reuses the handle at once, so the second request is
// stale-rejected behind the reuse's INSERT.
void test_model_reuse_in_repop(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned handle = 3100;
  for (unsigned lag : {0u, 3u, 20u}) {
    unsigned h = handle++;
    mg::Request first = held_request(env, watch, h, 20000);

    // The new tick comes due while the first request is unanswered
    uint64_t moved = safe_tick(env) + 1;
    env.send(env.book.amend(h, far_time(env, moved)));
    env.wait_events_sent();
    run_to_tick(env, moved + 1);
    env.run(200);
    env.read_cur_tick();
    if (!watch.replies.empty() || watch.requests.size() != 1)
      throw Fail(format("h=%u: %zu requests and %zu replies before the accept", h, watch.requests.size(),
                        watch.replies.size()));

    Event reuse = accept_and_reuse(env, watch, first, lag);
    expect_reuse_filed(env, watch, reuse, 0, format("lag %u", lag).c_str());

    // The second request of the old order leaves and is stale-rejected
    unsigned old = 0;
    for (const auto& q : watch.requests)
      if (q.second.gen == first.gen) ++old;
    if (old != 2) throw Fail(format("h=%u g=%u: %u requests, the relinked order must be requested again", h, first.gen, old));
  }
  detach(env);
  env.final_checks();
}

// An INSERT that reuses the handle of an order whose request is
// stale-rejected, with its last beat after the reply. The stale-reject is
// held while the events ahead of it take effect, and the INSERT still finds
// the handle free.
void test_stale_reuse(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100, 15);
  unsigned h = 300;
  repop_reuse_rounds(env, watch, fillers, h, {-1, -2, -3, -6, -20});

  // The block rejects an AMEND that the book executed, and the book answers
  // the request stale. A CANCEL after the reply is stale and an INSERT
  // behind it files the handle again, although the reply is still held.
  for (int gap : {1, 3, 8}) {
    ++h;
    mg::Request sent = held_request(env, watch, h, 20000);
    uint64_t cur = env.model.cur_lo();
    BookOrder elapsed;
    elapsed.cls = mg::kTime;
    elapsed.expiry = (cur - 10) * kNsPerTick;
    Event amend = env.book.amend(h, elapsed);
    Event cancel = env.book.cancel(h, false, env.cycle());
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 40), env.cycle());
    // The reply comes gap cycles before the CANCEL's last beat
    uint64_t last = queue_behind(env, fillers, {amend, cancel, reuse});
    uint64_t cancel_last = last - 2;
    env.inject_reply(reply_word(sent, false), cancel_last - uint64_t(gap) - env.cycle());
    const mg::EventRecord& r = last_record(env, last, "reuse INSERT");
    const mg::EventRecord& a = env.model.record(r.index - 2);
    const mg::EventRecord& c = env.model.record(r.index - 1);
    if (a.possible != mg::kRejected || a.code != mg::kErrElapsed)
      throw Fail(format("h=%u: the model does not reject the AMEND to an elapsed tick", h));
    if (c.possible != mg::kStale) throw Fail(format("h=%u: the model does not take the CANCEL as stale", h));
    if (r.possible != mg::kEffect) throw Fail(format("h=%u: the model does not file the reuse INSERT", h));
    env.run(200);
    env.drain_errlog();
    env.check_counters();
    run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
    env.run(300);
    if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u filed behind a stale CANCEL was not requested", h, reuse.gen()));
    env.drain_errlog();
  }
  detach(env);
  env.final_checks();
}

// The opposite order: the INSERT's last beat comes after the accept of the
// first request and with or before the stale-reject of the second. The model
// takes the handle as free from the accept on, so the block must file the
// INSERT although it still holds the second request of the old order.
void test_repop_reuse_early(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100, 15);
  unsigned h = 400;
  repop_reuse_rounds(env, watch, fillers, h, {0, 1, 4, 40});
  detach(env);
  env.final_checks();
}

// The book accepts an amended order's first request while the refiled copy
// is still linked under a far tick and a due list waits behind a withheld
// grant, and reuses the handle right after the accept. The model files the
// INSERT. The UNLINK of the refiled copy is normally granted before the
// INSERT reaches P5, so this does not force the INSERT ahead of it.
void test_reuse_refiled_linked(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  unsigned h = 500;
  mg::Request first = refile_waiting(env, watch, h, 5000).first;

  // A due list longer than the prefetch queue behind the withheld grant
  env.set_grant(Grant::kOff);
  uint64_t due = safe_tick(env) + 2;
  for (unsigned f = 600; f < 640; ++f) insert_time(env, f, due);
  env.wait_events_sent();
  run_to_tick(env, due + 1);
  env.run(200);

  env.book.remove(h, env.cycle());
  env.inject_reply(reply_word(first, true), 0);
  uint64_t reuse_tick = safe_tick(env) + 40;
  Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), env.cycle() + 1);
  env.run(1);
  env.send(reuse);
  env.wait_events_sent();
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kEffect) throw Fail(format("h=%u: the model does not file the INSERT that reuses the handle", h));
  env.run(200);
  env.drain_errlog();
  env.set_grant(Grant::kAlways);
  run_to_tick(env, reuse_tick + 2);
  env.run(300);
  if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
    throw Fail(format("h=%u g=%u inserted right after the accept was not requested", h, reuse.gen()));
  env.drain_errlog();
  detach(env);
  env.final_checks();
}

void test_handle_reuse_after_stale(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100, 16);

  unsigned handle = 1000, cases = 0;
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend})
    for (bool busy : {false, true})
      for (unsigned later = 0; later < 3; ++later)
        for (int gap = later ? 0 : -6; gap <= 16; ++gap) {
          reuse_case(env, watch, handle++, {opcode, busy, gap, later}, fillers, 0, true);
          ++cases;
        }
  detach(env);
  env.info(format("%u reuse cases", cases));
  env.final_checks();
}

void test_accept_refiled_wrap(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 6, true};
  Traffic traffic;
  traffic.attach(env);
  WrapTally tally;
  unsigned handle = 400;
  std::vector<int> offsets = {-80, -40};
  for (int offset = -20; offset <= 40; offset += 2) offsets.push_back(offset);
  unsigned round = 0;
  for (unsigned ahead = 0; ahead < 3; ++ahead)
    for (int offset : offsets) {
      wrap_round(env, traffic, handle, ahead, offset, 2 + round % 8, tally);
      ++round;
    }
  detach(env);
  env.final_checks();
  env.info(format("%u rounds, the refiled copy was requested again in %u", tally.rounds, tally.second));
}

void test_reuse_during_drain(Env& env) {
  start(env, 20000, 30);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 6, false};
  ReuseState s;
  s.watch.attach(env);
  s.far = far_fillers(env, 100, 16);

  unsigned handle = 2000, rounds = 0;
  const Drain kinds[] = {Drain::kTick, Drain::kClose, Drain::kShort, Drain::kBurst};
  const unsigned lengths[] = {300, 200, 60, 120};
  for (unsigned k = 0; k < 4; ++k)
    for (unsigned delay : {1u, 2u, 4u, 8u, 16u}) {
      reuse_round(env, s, handle++, {kinds[k], delay, lengths[k]});
      ++rounds;
    }
  detach(env);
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
    detach(env);
    run_mix(env, 1500 + env.rng() % 3000);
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
  detach(env);

  reach_close_ticks(env);
  env.final_checks();
  env.info(format("%u accepts (%u placed exactly) and %u stale-rejects before reuse, %u refiled to a due tick, %" PRIu64
                  " requests, %" PRIu64 " events",
                  tally.accepts, tally.exact, tally.stale, tally.repops, env.requests_sent, env.model.events_seen()));
}

// The book accepts the first request of an amended order while its refiled
// copy is linked under a far tick, and reuses the handle lead cycles later.
// A due list of 64 orders is drained while 32 AMENDs arrive at the full
// event rate, so the front end loses slots to the POPs and its queue climbs
// past the urgent level. From there it takes every slot, and 16 more AMENDs
// behind the INSERT keep it there, so the UNLINK of the refiled copy waits
// until the INSERT has taken effect. A TICK grant would leave its next slot
// to the background, and time runs slowly enough that no tick edge falls
// inside the stream. The model files the INSERT, and a CANCEL or AMEND of
// the new order right behind it applies to the new order.
void test_reuse_ahead_of_unlink(Env& env) {
  start(env, 1000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);

  const unsigned ahead = 32, behind = 16;
  std::vector<unsigned> fillers;
  for (unsigned f = 2000; f < 2000 + ahead + behind; ++f) {
    insert_time(env, f, safe_tick(env) + 4000 + env.rng() % 1000);
    fillers.push_back(f);
  }
  env.wait_events_sent();

  unsigned h = 6000, drained = 10000;
  for (Then then : {Then::kNothing, Then::kCancel, Then::kAmend}) {
    for (unsigned lead : {0u, 6u, 16u}) {
      ++h;
      mg::Request first = refile_waiting(env, watch, h, 3000).first;

      // The drain starts at the edge of its tick, and the k-th event of the
      // stream has its last beat at begin + 2k
      uint64_t due = safe_tick(env) + 2;
      for (unsigned k = 0; k < 64; ++k) insert_time(env, drained++, due);
      env.wait_events_sent();
      run_to_tick(env, due);
      env.run(40);
      uint64_t begin = env.cycle();
      uint64_t reuse_last = begin + 2 * (ahead + 1);
      uint64_t accepted = reuse_last - lead;
      for (unsigned k = 0; k < ahead; ++k)
        env.send(env.book.amend(fillers[k], far_time(env, safe_tick(env) + 4000 + env.rng() % 1000)));
      env.book.remove(h, accepted);
      uint64_t reuse_tick = safe_tick(env) + 20;
      Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), accepted);
      env.send(reuse);
      uint64_t moved_tick = reuse_tick + 10;
      if (then == Then::kCancel) env.send(env.book.cancel(h, false, reuse_last));
      if (then == Then::kAmend) env.send(env.book.amend(h, far_time(env, moved_tick)));
      for (unsigned k = ahead; k < ahead + behind; ++k)
        env.send(env.book.amend(fillers[k], far_time(env, safe_tick(env) + 4000 + env.rng() % 1000)));
      env.inject_reply(reply_word(first, true), accepted - env.cycle());
      env.wait_events_sent();

      const char* what = then_name(then);
      if (watch.replies.size() != 1 || watch.replies[0].first != accepted)
        throw Fail(format("h=%u: accept not taken at cycle %" PRIu64, h, accepted));
      size_t reuse_index = env.model.events_seen() - behind - (then == Then::kNothing ? 1 : 2);
      const mg::EventRecord& r = env.model.record(reuse_index);
      if (r.cycle != reuse_last)
        throw Fail(format("h=%u: INSERT's last beat at cycle %" PRIu64 ", the test placed it at %" PRIu64, h, r.cycle,
                          reuse_last));
      if (r.possible != mg::kEffect)
        throw Fail(format("h=%u lead %u: the model does not file the INSERT that reuses the handle", h, lead));
      if (then != Then::kNothing && env.model.record(reuse_index + 1).possible != mg::kEffect)
        throw Fail(format("h=%u lead %u: the model does not apply the %s of the new order", h, lead, what));
      env.run(300);
      env.drain_errlog();
      env.check_counters();

      run_to_tick(env, (then == Then::kAmend ? moved_tick : reuse_tick) + 2);
      env.run(300);
      size_t expected = then == Then::kCancel ? 0 : 1;
      if (watch.count(reuse.gen()) != expected)
        throw Fail(format("h=%u g=%u lead %u, then %s: requested %zu times, expected %zu", h, reuse.gen(), lead, what,
                          watch.count(reuse.gen()), expected));
      if (expected && watch.requests.back().second.key != uint32_t(then == Then::kAmend ? moved_tick : reuse_tick))
        throw Fail(format("h=%u g=%u: request key %u", h, reuse.gen(), watch.requests.back().second.key));
      if (watch.count(first.gen) != 1)
        throw Fail(format("h=%u g=%u: the accepted order was requested %zu times", h, first.gen, watch.count(first.gen)));
      env.drain_errlog();
    }
  }
  detach(env);
  env.final_checks();
}

// A misuse stream. The book reuses a handle with an INSERT before it accepts
// the request of the order on that handle, which its contract forbids, and
// the accept comes 0 to 80 cycles after the INSERT's last beat. Odd seeds
// send the INSERT from an idle queue and even ones behind 15 AMENDs.
void test_insert_before_accept(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  bool busy = env.options.seed % 2 == 0;
  std::vector<unsigned> fillers;
  if (busy) fillers = far_fillers(env, 100, 15);

  std::vector<int> gaps(81);
  std::iota(gaps.begin(), gaps.end(), 0);
  std::shuffle(gaps.begin(), gaps.end(), env.rng);
  std::vector<int> filed, refused;
  unsigned handle = 2000 + unsigned(env.rng() % 1000);
  for (int gap : gaps) {
    unsigned h = handle++;
    mg::Request first = held_request(env, watch, h, 20000);
    env.book.remove(h, env.cycle());
    uint64_t tick = safe_tick(env) + 8;
    Event reuse = env.book.insert_time(h, expiry_in(env, tick), env.cycle());
    uint64_t last = 0;
    try {
      last = queue_behind(env, fillers, {reuse});
      env.inject_reply(reply_word(first, true), last + uint64_t(gap) - env.cycle());
      uint64_t index = last_record(env, last, "INSERT").index;
      env.run(uint64_t(gap) + 20);
      if (watch.replies.size() != 1 || watch.replies[0].first != last + uint64_t(gap))
        throw Fail(format("h=%u: accept not taken at cycle %" PRIu64, h, last + uint64_t(gap)));

      run_to_tick(env, tick + 2);
      env.run(300);
      unsigned code = code_of(drain_codes(env), index);
      size_t requested = watch.count(reuse.gen());
      if (requested == 1 && code == 0) {
        filed.push_back(gap);
      } else if (requested == 0 && code == mg::kErrHandleLive) {
        refused.push_back(gap);
        env.book.remove(h, env.cycle());
      } else {
        throw Fail(format("h=%u g=%u requested %zu times with log code %u", h, reuse.gen(), requested, code));
      }
    } catch (const mg::Mismatch& e) {
      throw mg::Mismatch(format("INSERT h=%u g=%u last beat at cycle %" PRIu64 ", accept of g=%u %d cycles later: %s",
                                h, reuse.gen(), last, first.gen, gap, e.what()));
    }
  }
  env.info(format("%s, filed with the accept %s cycles after the INSERT", busy ? "behind 15 AMENDs" : "idle queue",
                  spans(filed).c_str()));
  env.info(format("%s, HANDLE_LIVE with the accept %s cycles after the INSERT",
                  busy ? "behind 15 AMENDs" : "idle queue", spans(refused).c_str()));
  detach(env);
  env.final_checks();
}

}  // namespace tb
