// Events and replies against the requests of their orders

#include <algorithm>
#include <cctype>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// From an idle queue with a gap of two, event k of a burst has its last
// beat 2 * (k + 1) cycles after the burst is queued.
uint64_t send_burst(Env& env, const std::vector<Event>& events) {
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  for (const Event& e : events) env.send(e);
  return now;
}

// Counter deltas over one round
struct Counts {
  uint32_t events = 0, rejected = 0, stale = 0;
  static Counts read(Env& env) {
    Counts c;
    c.events = env.read(MG_GTD_CNT_EVENTS);
    c.rejected = env.read(MG_GTD_CNT_REJECTED);
    c.stale = env.read(MG_GTD_CNT_STALE);
    return c;
  }
};

// What goes ahead of the event under test: nothing, 15 AMENDs of far
// fillers to ticks of their own, to one shared tick, or of one filler
enum class Burst { kIdle, kSpread, kSameTick, kSameOrder, kDrain };

const char* burst_name(Burst burst) {
  switch (burst) {
    case Burst::kIdle: return "";
    case Burst::kSpread: return " behind 15 AMENDs";
    case Burst::kSameTick: return " behind 15 AMENDs to one tick";
    case Burst::kSameOrder: return " behind 15 AMENDs of one order";
    default: return " behind 15 AMENDs during a drain";
  }
}

struct BehindTally {
  unsigned rounds = 0;
  std::map<std::string, std::vector<int>> stale_offsets;
  std::map<std::string, unsigned> skid_high;
};

// R is out for h, and A1 has refiled h. The book then executes A2 (or a
// CANCEL or FILL) and accepts R offset cycles after its last beat. The
// skid queue level is read back to back from the burst to the accept.
void behind_round(Env& env, Traffic& traffic, unsigned h, unsigned opcode, Burst burst, unsigned offset,
                  const std::vector<unsigned>& fillers, std::vector<std::pair<unsigned, uint64_t>>& watched,
                  BehindTally& tally) {
  std::string kind = format("%s%s", mg::opcode_name(opcode), burst_name(burst));
  std::string name = format("h=%u, %s, accept %u cycles after its last beat", h, kind.c_str(), offset);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return traffic.count(h) == 1; }, 40000, name + ": the request for h");
  mg::Request first = traffic.requests[h][0].second;

  uint64_t refiled = safe_tick(env) + 40;
  env.send(env.book.amend(h, far_time(env, refiled)));
  env.wait_events_sent();
  env.run(100);

  // A due list of 120 orders starts to drain as the burst goes out. The
  // inserts are queued at once and taken over 240 cycles, about five ticks.
  if (burst == Burst::kDrain) {
    uint64_t due = safe_tick(env) + 8;
    for (unsigned k = 0; k < 120; ++k) insert_time(env, 20000 + (h * 120 + k) % 40000, due);
    env.wait_events_sent();
    size_t before = traffic.all.size();
    env.wait_until([&] { return traffic.all.size() > before + 20; }, 4000, name + ": the drain");
  }
  std::vector<Event> events;
  uint64_t shared = safe_tick(env) + 8000 + env.rng() % 2000;
  for (unsigned k = 0; burst != Burst::kIdle && k < fillers.size(); ++k) {
    uint64_t tick = burst == Burst::kSameTick ? shared : safe_tick(env) + 8000 + env.rng() % 2000;
    unsigned filler = burst == Burst::kSameOrder ? fillers[h % fillers.size()] : fillers[k];
    events.push_back(env.book.amend(filler, far_time(env, tick)));
  }
  uint64_t moved = safe_tick(env) + 30;
  if (opcode == mg::kAmend)
    events.push_back(env.book.amend(h, far_time(env, moved)));
  else
    events.push_back(env.book.cancel(h, opcode == mg::kFill, env.cycle()));
  watched.push_back({h, std::max(refiled, moved)});

  env.wait_events_sent();
  env.run(8);
  Counts before = Counts::read(env);
  uint64_t now = send_burst(env, events);
  uint64_t last_beat = now + 2 * events.size();
  uint64_t accept_at = last_beat + offset;
  env.inject_reply(reply_word(first, true), accept_at - env.cycle());
  env.book.remove(h, env.cycle());
  unsigned skid = 0;
  while (env.cycle() <= accept_at + 2) skid = std::max(skid, unsigned(MG_GTD_LEVELS_SKID(env.read(MG_GTD_LEVELS))));
  tally.skid_high[kind] = std::max(tally.skid_high[kind], skid);
  env.wait_events_sent();
  uint64_t index = env.model.events_seen() - 1;
  env.wait_until([&] { return !traffic.replies[h].empty(); }, 2000, name + ": the accept");
  uint64_t reply_cycle = traffic.replies[h][0].first;
  const mg::EventRecord record = env.model.record(index);
  if (reply_cycle != accept_at || record.cycle != last_beat)
    throw Fail(format("%s: last beat at cycle %" PRIu64 " and accept at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), record.cycle, reply_cycle, last_beat, accept_at));
  env.run(150);
  env.drain_errlog();

  // Every event of the round but the one under test takes effect
  Counts after = Counts::read(env);
  uint32_t stale = after.stale - before.stale, effect = after.events - before.events;
  uint8_t possible = env.model.record(index).possible;
  bool ok = after.rejected == before.rejected && stale + effect == events.size() && stale <= 1 &&
            ((stale && (possible & mg::kStale)) || (!stale && (possible & mg::kEffect)));
  if (!ok)
    throw Fail(format("%s (ev#%" PRIu64 " at cycle %" PRIu64 "): CNT_STALE +%u, CNT_EVENTS +%u, CNT_REJECTED +%u, the model "
                      "expects the event %s of %zu",
                      name.c_str(), index, record.cycle, stale, effect, after.rejected - before.rejected,
                      possible == mg::kStale    ? "stale"
                      : possible == mg::kEffect ? "to take effect"
                                                : "stale or in effect",
                      events.size()));
  if (stale) tally.stale_offsets[kind].push_back(int(offset));
  ++tally.rounds;
}

struct FollowCase {
  unsigned opcode;
  bool busy;
  bool day;
  unsigned offset;
  unsigned later;
};

// The book amends h while it holds its request and answers stale-reject
// offset cycles after the AMEND's last beat. Then comes an event for h,
// 2 * later + 2 - offset % 2 cycles after the reply.
void follow_case(Env& env, Watch& watch, unsigned h, const FollowCase& c, const std::vector<unsigned>& fillers) {
  std::string name = format("AMEND to %s%s, stale-reject %u cycles after it, then %s", c.day ? "DAY" : "TIME",
                            c.busy ? " behind 15 AMENDs" : "", c.offset, mg::opcode_name(c.opcode));
  mg::Request first = held_request(env, watch, h, 40000);

  auto spacer = [&](size_t k) {
    return env.book.amend(fillers[k % fillers.size()], far_time(env, safe_tick(env) + 4000 + env.rng() % 2000));
  };
  std::vector<Event> events;
  if (c.busy)
    for (size_t k = 0; k < 15; ++k) events.push_back(spacer(k));
  BookOrder moved;
  uint64_t moved_tick = safe_tick(env) + 60;
  if (c.day) {
    moved.cls = mg::kDay;
    moved.session = 2;
  } else {
    moved = far_time(env, moved_tick);
  }
  events.push_back(env.book.amend(h, moved));
  size_t settle = events.size();
  unsigned spacers = c.offset / 2 + c.later;
  for (unsigned k = 0; k < spacers; ++k) events.push_back(spacer(15 + k));
  uint64_t follow_tick = safe_tick(env) + 80;
  Event follow = c.opcode == mg::kAmend ? env.book.amend(h, far_time(env, follow_tick))
                                        : env.book.cancel(h, c.opcode == mg::kFill, env.cycle());
  events.push_back(follow);

  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  uint64_t first_index = env.model.events_seen();
  for (const Event& e : events) env.send(e);
  uint64_t reply_at = now + 2 * settle + c.offset;
  env.inject_reply(reply_word(first, false), reply_at - env.cycle());
  env.wait_events_sent();
  env.wait_until([&] { return !watch.replies.empty(); }, 2000, format("%s: the stale-reject for h=%u", name.c_str(), h));
  uint64_t follow_index = first_index + events.size() - 1;
  const mg::EventRecord record = env.model.record(follow_index);
  uint64_t follow_at = now + 2 * events.size();
  if (watch.replies[0].first != reply_at || record.cycle != follow_at || record.cycle <= reply_at)
    throw Fail(format("%s: stale-reject at cycle %" PRIu64 " and %s at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), watch.replies[0].first, mg::opcode_name(c.opcode), record.cycle, reply_at,
                      follow_at));

  // The order the AMEND filed again is live, so the event takes effect
  if (record.possible != mg::kEffect)
    throw Fail(format("%s: the model does not apply %s", name.c_str(), record.event.text().c_str()));
  env.run(150);
  env.drain_errlog();
  if (!c.day || c.opcode == mg::kAmend) run_to_tick(env, (c.opcode == mg::kAmend ? follow_tick : moved_tick) + 2);
  size_t expect = c.opcode == mg::kAmend ? 2 : 1;
  env.wait_until([&] { return watch.requests.size() >= expect; }, 20000,
                 format("%s: the request for h=%u at its new tick", name.c_str(), h));
  env.run(100);
  if (watch.requests.size() != expect)
    throw Fail(format("%s: %zu requests for h=%u, expected %zu", name.c_str(), watch.requests.size(), h, expect));
  if (expect == 2 && (watch.requests[1].second.key != uint32_t(follow_tick) || watch.requests[1].second.gen != first.gen))
    throw Fail(format("%s: second request g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(),
                      watch.requests[1].second.gen, watch.requests[1].second.key, first.gen, follow_tick));
}

struct AmendAcceptTally {
  unsigned rounds = 0, inserted_first = 0, late = 0, elapsed = 0;
  unsigned stale[3] = {};
  unsigned met = 0, met_requested = 0, requested_again = 0, surely_stale = 0;
};

// The book inserts h, amends it twice (A1, then A2 g cycles later), accepts
// the first request of h o2 cycles after A2 and inserts h again o3 cycles
// after the accept. Time stands still but for planned steps. The step to the
// tick of h comes o1 cycles before A1, so the first request can be of the
// inserted entry or of A1's. A1 moves h one tick on, and a second step x
// cycles after A1 makes that tick due, so the refiled order can be taken off
// its list again before the accept. A2 moves h out of reach. The second
// step is kept 65 cycles or more behind A1, because the model takes no AMEND
// whose tick cur may reach before the AMEND issues.
void amend_accept_round(Env& env, Traffic& traffic, unsigned h, AmendAcceptTally& tally) {
  const uint64_t t0 = safe_tick(env), t1 = t0 + 1;
  const bool step_t1 = env.rng() % 5 != 0;
  const uint64_t t2 = t0 + 12 + env.rng() % 8, t3 = t0 + 3 + env.rng() % 6;
  const int o1 = -20 + int(env.rng() % 91);
  const uint64_t x = 65 + env.rng() % 200;
  const uint64_t g = step_t1 ? uint64_t(std::max<int64_t>(2, int64_t(x) - 40 + int64_t(env.rng() % 110)))
                             : 2 + env.rng() % 120;
  const uint64_t o2 = env.rng() % 3 ? env.rng() % 9 : env.rng() % 71;
  const uint64_t o3 = env.rng() % 2 ? env.rng() % 12 : env.rng() % 120;

  env.book.hold(h);
  insert_time(env, h, t0);
  env.wait_events_sent();
  env.run(80);
  Counts before = Counts::read(env);
  mg::CounterView view_before = env.model.counters();
  size_t requests_before = traffic.count(h);
  uint64_t first_index = env.model.events_seen();

  // Plan from the step to t0
  const uint64_t e0 = env.jump_time(t0 * kNsPerTick + 1);
  const uint64_t l1 = uint64_t(int64_t(e0) + o1), e1 = l1 + x, l2 = l1 + g, accept_at = l2 + o2;
  const uint64_t insert_at = std::max(accept_at + o3, l2 + 2);
  std::string name = format("h=%u, A1 %+d from the step to tick %" PRIu64 ", %s, A2 %" PRIu64
                            " behind A1, accept %" PRIu64 " behind A2, INSERT %" PRIu64 " behind the accept",
                            h, o1, t0,
                            step_t1 ? format("step to its tick %" PRIu64 " cycles behind A1", x).c_str()
                                    : "no step to its tick",
                            g, o2, insert_at - accept_at);
  Event a1 = env.book.amend(h, far_time(env, t1));
  Event a2, reuse;
  mg::Request first{};
  bool accepted = false, reused = false;
  for (uint64_t end = std::max(insert_at, step_t1 ? e1 : 0) + 1; env.cycle() < end; env.step()) {
    uint64_t now = env.cycle();
    if (step_t1 && now + Env::kLookahead == e1 && env.jump_time(t1 * kNsPerTick + 1) != e1)
      throw Fail(name + ": the step to A1's tick cannot be placed");
    if (now + 2 == l1) env.send(a1);
    if (now + 2 == l2) {
      a2 = env.book.amend(h, far_time(env, t2));
      env.send(a2);
    }
    if (now + 2 == accept_at && traffic.count(h) > requests_before) {
      first = traffic.requests[h][requests_before].second;
      env.book.remove(h, now);
      env.inject_reply(reply_word(first, true), 2);
      accepted = true;
    }
    if (now + 2 == insert_at && accepted) {
      reuse = env.book.insert_time(h, expiry_in(env, t3), now);
      env.send(reuse);
      reused = true;
    }
  }

  // No request by the accept's cycle: A1 took effect first and its tick
  // is not due yet, so time moves on to the next request of h
  if (!accepted) {
    ++tally.late;
    env.wait_events_sent();
    uint64_t at = env.jump_time(t2 * kNsPerTick + 1);
    env.run(at - env.cycle());
    env.wait_until([&] { return traffic.count(h) > requests_before; }, 20000, name + ": the first request of h");
    first = traffic.requests[h][requests_before].second;
    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 2);
    auto answered = [&] {
      return !traffic.replies[h].empty() && traffic.replies[h].back().second == reply_word(first, true);
    };
    env.wait_until(answered, 200, name + ": the accept");
    reuse = env.book.insert_time(h, expiry_in(env, t2 + 3), env.cycle());
    env.send(reuse);
    env.wait_events_sent();
  }

  // Both AMENDs and the INSERT where the test put them
  if (env.model.events_seen() - first_index != 3) throw Fail(name + ": the events of the round were not all taken");
  const uint64_t reuse_index = first_index + 2;
  const Event* sent[3] = {&a1, &a2, &reuse};
  const uint64_t placed[3] = {l1, l2, insert_at};
  for (unsigned k = 0; k < 3; ++k) {
    const mg::EventRecord& r = env.model.record(first_index + k);
    if (r.event.beat0 != sent[k]->beat0 || r.event.beat1 != sent[k]->beat1 || (reused && r.cycle != placed[k]))
      throw Fail(format("%s: %s taken at cycle %" PRIu64 ", the test placed %s at %" PRIu64, name.c_str(),
                        r.event.text().c_str(), r.cycle, sent[k]->text().c_str(), placed[k]));
  }
  const uint8_t reuse_possible = env.model.record(reuse_index).possible;
  const auto& replies = traffic.replies[h];
  auto accept_reply = std::find_if(replies.begin(), replies.end(),
                                   [&](const auto& r) { return r.second == reply_word(first, true); });
  if (accepted && (accept_reply == replies.end() || accept_reply->first != accept_at))
    throw Fail(format("%s: the accept was not taken at cycle %" PRIu64, name.c_str(), accept_at));

  // Every request of h comes out, the new order's at its own tick
  env.run(200);
  env.drain_errlog();
  uint64_t last_tick = std::max({t1, t2, mg::tick_of_expiry(reuse.expiry())});
  uint64_t at = env.jump_time((last_tick + 1) * kNsPerTick + 1);
  env.run(at - env.cycle());
  env.quiesce();
  const mg::EventRecord& insert = env.model.record(reuse_index);
  if (insert.logged && reuse_possible != mg::kRejected)
    throw Fail(format("%s: the INSERT g=%u (ev#%" PRIu64 ") was logged with %s, which the model does not demand",
                      name.c_str(), reuse.gen(), reuse_index, mg::error_name(insert.code)));

  size_t old_requests = 0, new_requests = 0;
  bool again = false;
  for (size_t k = requests_before; k < traffic.count(h); ++k) {
    const mg::Request& q = traffic.requests[h][k].second;
    if (q.gen == reuse.gen()) {
      ++new_requests;
      if (q.key != uint32_t(mg::tick_of_expiry(reuse.expiry())))
        throw Fail(format("%s: request for the new order with key %u, expected %" PRIu64, name.c_str(), q.key,
                          mg::tick_of_expiry(reuse.expiry())));
    } else if (q.gen == first.gen) {
      again = ++old_requests > 1;
    }
  }
  if (new_requests != 1 || old_requests < 1 || old_requests > 2)
    throw Fail(format("%s: %zu requests of g=%u and %zu of the new g=%u, expected 1 or 2 and 1", name.c_str(),
                      old_requests, first.gen, new_requests, reuse.gen()));

  // The round's counters against the model's ranges
  Counts after = Counts::read(env);
  mg::CounterView view = env.model.counters();
  auto within = [](uint64_t delta, const mg::Counter& now, const mg::Counter& earlier) {
    return delta >= now.lo - earlier.lo && delta <= now.hi - earlier.hi;
  };
  uint32_t events = after.events - before.events, rejected = after.rejected - before.rejected,
           stale = after.stale - before.stale;
  if (!within(events, view.events, view_before.events) || !within(rejected, view.rejected, view_before.rejected) ||
      !within(stale, view.stale, view_before.stale) || events + rejected + stale != 3)
    throw Fail(format("%s: CNT_EVENTS +%u CNT_REJECTED +%u CNT_STALE +%u, the model expects +%" PRIu64 "..%" PRIu64
                      ", +%" PRIu64 "..%" PRIu64 " and +%" PRIu64 "..%" PRIu64,
                      name.c_str(), events, rejected, stale, view.events.lo - view_before.events.lo,
                      view.events.hi - view_before.events.hi, view.rejected.lo - view_before.rejected.lo,
                      view.rejected.hi - view_before.rejected.hi, view.stale.lo - view_before.stale.lo,
                      view.stale.hi - view_before.stale.hi));
  env.check_counters();

  ++tally.rounds;
  tally.inserted_first += first.key == uint32_t(t0);
  tally.elapsed += rejected;
  tally.stale[std::min(stale, 2u)] += 1;
  tally.requested_again += again;
  tally.surely_stale += env.model.record(first_index + 1).possible == mg::kStale;
  if (stale == 1 && rejected == 0 && first.key == uint32_t(t0)) {
    ++tally.met;
    tally.met_requested += again;
  }
}

}  // namespace

void test_race_cancel(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 2, false};
  unsigned handle = 3000;
  struct Scenario {
    const char* name;
    int offset;
    unsigned opcode;
    bool hold_grant;
    unsigned release_after;
    unsigned latency;
  };
  std::vector<Scenario> scenarios;
  for (int offset = -160; offset <= 120; offset += 8) scenarios.push_back({"pop", offset, mg::kCancel, false, 0, 2});
  for (int offset = -100; offset <= 100; offset += 20) scenarios.push_back({"pop", offset, mg::kFill, false, 0, 30});
  for (int offset = -100; offset <= 100; offset += 20) scenarios.push_back({"pop", offset, mg::kAmend, false, 0, 2});
  for (unsigned release : {0u, 1u, 2u, 4u, 8u, 30u, 60u, 200u})
    for (unsigned opcode : {unsigned(mg::kCancel), unsigned(mg::kAmend)})
      scenarios.push_back({"waiting", 150, opcode, true, release, 100});
  for (unsigned latency : {1u, 3u, 10u, 60u, 150u}) scenarios.push_back({"sent", 150, mg::kCancel, true, 1, latency});

  // Counters are checked per scenario, because a range over the whole test
  // lets a wrong outcome hide behind an undecided one
  uint32_t events_before = env.read(MG_GTD_CNT_EVENTS), stale_before = env.read(MG_GTD_CNT_STALE);
  mg::CounterView view_before = env.model.counters();
  for (const auto& s : scenarios) {
    unsigned h = handle++;
    env.book.timing = {s.latency, s.latency, false};
    uint64_t tick = safe_tick(env) + 3;
    insert_time(env, h, tick);
    env.wait_events_sent();
    if (s.hold_grant) env.set_grant(Grant::kOff);
    uint64_t edge = env.model.timeline().crossing(tick);
    while (edge == mg::kNever) {
      env.run(50);
      edge = env.model.timeline().crossing(tick);
    }
    uint64_t at = uint64_t(int64_t(edge) + s.offset);
    if (at > env.cycle()) env.run(at - env.cycle());
    if (s.hold_grant) env.read_cur_tick();
    if (env.book.find(h)) {
      if (s.opcode == mg::kAmend) {
        BookOrder order;
        order.cls = mg::kTime;
        order.expiry = expiry_in(env, safe_tick(env) + 4);
        env.send(env.book.amend(h, order));
      } else {
        env.send(env.book.cancel(h, s.opcode == mg::kFill, env.cycle()));
      }
    } else {
      env.send(Event::remove(s.opcode == mg::kFill ? mg::kFill : mg::kCancel, h, 1));
    }
    env.wait_events_sent();
    if (s.hold_grant) {
      env.run(s.release_after);
      env.set_grant(Grant::kAlways);
    }
    env.run(1500);
    uint32_t events = env.read(MG_GTD_CNT_EVENTS), stale = env.read(MG_GTD_CNT_STALE);
    mg::CounterView view = env.model.counters();
    auto within = [](uint64_t delta, const mg::Counter& now, const mg::Counter& before) {
      return delta >= now.lo - before.lo && delta <= now.hi - before.hi;
    };
    if (!within(events - events_before, view.events, view_before.events) ||
        !within(stale - stale_before, view.stale, view_before.stale))
      throw Fail(format("%s %s at offset %d (h=%u): CNT_EVENTS +%u CNT_STALE +%u, model expects +%" PRIu64 "..%" PRIu64
                        " and +%" PRIu64 "..%" PRIu64,
                        s.name, mg::opcode_name(s.opcode), s.offset, h, events - events_before, stale - stale_before,
                        view.events.lo - view_before.events.lo, view.events.hi - view_before.events.hi,
                        view.stale.lo - view_before.stale.lo, view.stale.hi - view_before.stale.hi));
    events_before = env.read(MG_GTD_CNT_EVENTS);
    stale_before = env.read(MG_GTD_CNT_STALE);
    view_before = env.model.counters();
  }
  env.book.timing = {2, 2, false};
  env.final_checks();
  mg::CounterView view = env.model.counters();
  env.info(format("dropped %s stale %s", view.dropped.text().c_str(), view.stale.text().c_str()));
}

// The request for the first amended order is held with TVALID high while the
// book amends it to a tick that comes due before the accept.
void test_amend_repop(Env& env) {
  start(env, 20000);
  std::map<unsigned, std::vector<std::pair<uint64_t, uint32_t>>> requests;
  std::map<unsigned, std::vector<uint32_t>> replies;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) { requests[q.handle].push_back({cycle, q.key}); };
  env.on_reply = [&](uint64_t, uint32_t data) { replies[(data >> 8) & 0xFFFF].push_back(data); };
  struct Scenario {
    unsigned release_after;
    unsigned latency;
    uint64_t ahead;
    bool due;
  };
  const Scenario scenarios[] = {{0, 700, 0, true},   {2, 700, 0, true},   {10, 700, 1, true}, {40, 700, 0, true},
                                {100, 700, 0, true}, {0, 20, 40, false}, {30, 20, 60, false}};
  unsigned handle = 7000;
  for (const auto& s : scenarios) {
    unsigned h = handle++;
    uint64_t tick = safe_tick(env) + 2;
    insert_time(env, h, tick);
    env.wait_events_sent();
    env.set_grant(Grant::kOff);
    env.wait_until([&] { return env.request_waiting(); }, 4000, "the first request to wait for a grant");
    env.book.timing = {s.latency, s.latency, false};
    BookOrder order;
    order.cls = mg::kTime;
    uint64_t moved = safe_tick(env) + s.ahead;
    order.expiry = expiry_in(env, moved);
    env.send(env.book.amend(h, order));
    env.wait_events_sent();
    env.run(s.release_after);
    env.set_grant(Grant::kAlways);
    if (s.due) {
      // Let cur pass the new tick while the accept is still on its way
      run_to_tick(env, moved + 1);
      env.read_cur_tick();
      if (!replies[h].empty()) throw Fail(format("h=%u: the accept came before cur passed tick %" PRIu64, h, moved));
    }
    env.run(s.latency + 1500);
    const auto& seen = requests[h];
    unsigned expect = s.due ? 2 : 1;
    if (seen.size() != expect)
      throw Fail(format("h=%u: %zu requests after an AMEND of a committed request, expected %u", h, seen.size(), expect));
    if (s.due && (seen[1].second != uint32_t(moved) || replies[h].size() != 2 || (replies[h][1] & MG_GTD_RSP_ACCEPT)))
      throw Fail(format("h=%u: second request is not a stale-rejected request for tick %" PRIu64, h, moved));
  }
  env.book.timing = {2, 2, false};
  env.final_checks();
}

// An accept and a stale-reject taken in the cycle of a CANCEL of their order
void test_cover_reply_with_cancel(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  unsigned handle = 700;
  for (bool accept : {true, false, true, false}) {
    unsigned h = handle++;
    held_request(env, watch, h, 20000);
    env.wait_events_sent();
    env.run(16);

    // From an idle queue the last beat is taken two cycles after the send
    uint64_t last = env.cycle() + 2;
    env.inject_reply(reply_word(watch.requests[0].second, accept), 2);
    env.send(env.book.cancel(h, false, env.cycle()));
    env.wait_events_sent();
    uint64_t taken = env.model.record(env.model.events_seen() - 1).cycle;
    env.run(50);
    if (taken != last || watch.replies.size() != 1 || watch.replies[0].first != last)
      throw Fail(format("h=%u: CANCEL at cycle %" PRIu64 " and reply at %" PRId64 ", the test placed both at %" PRIu64, h,
                        taken, watch.replies.empty() ? int64_t(-1) : int64_t(watch.replies[0].first), last));
    env.run(400);
    env.drain_errlog();
    if (watch.requests.size() != 1) throw Fail(format("h=%u requested again after its CANCEL", h));
  }
  detach(env);
  env.final_checks();
}

void test_stale_overtake(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100, 15);

  struct Case {
    unsigned opcode;
    unsigned reply_after;
  };
  const Case cases[] = {{mg::kAmend, 1}, {mg::kAmend, 0}, {mg::kCancel, 1}, {mg::kCancel, 0},
                        {mg::kFill, 1},  {mg::kFill, 0},  {mg::kAmend, 3}};
  unsigned round = 0;
  for (const auto& c : cases) {
    unsigned h = round == 0 ? 5 : 200 + round;
    uint64_t tick = safe_tick(env) + 2;
    // Three requests ahead of the first give it tag 3
    if (round == 0)
      for (unsigned k = 1; k <= 3; ++k) insert_time(env, k, tick);
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, tick + (round == 0 ? 1 : 0));
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
    mg::Request first = watch.requests[0].second;
    if (round == 0 && (first.tag != 3 || first.gen != 1))
      throw Fail(format("first request is h=%u g=%u with tag %u, the test needs g=1 and tag 3", h, first.gen, first.tag));

    uint32_t stale_before = env.read(MG_GTD_CNT_STALE);
    uint64_t moved = 0;
    Event event;
    if (c.opcode == mg::kAmend) {
      moved = safe_tick(env) + 30;
      event = env.book.amend(h, far_time(env, moved));
    } else {
      event = env.book.cancel(h, c.opcode == mg::kFill, env.cycle());
    }
    uint64_t last = queue_behind(env, fillers, {event});
    env.inject_reply(reply_word(first, false), last + c.reply_after - env.cycle());
    last_record(env, last, mg::opcode_name(c.opcode));
    env.run(200);
    if (watch.replies.size() != 1 || watch.replies[0].first != last + c.reply_after)
      throw Fail(format("h=%u: stale-reject not taken at cycle %" PRIu64, h, last + c.reply_after));
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE);
    if (stale_after != stale_before)
      throw Fail(format("%s of h=%u ahead of its stale-reject %u cycles later was counted stale", mg::opcode_name(c.opcode),
                        h, c.reply_after));
    if (moved) {
      run_to_tick(env, moved + 2);
      env.run(400);
      if (watch.requests.size() != 2 || watch.requests[1].second.key != uint32_t(moved))
        throw Fail(format("h=%u: %zu requests, the AMEND ahead of the stale-reject must bring one for tick %" PRIu64,
                          h, watch.requests.size(), moved));
    } else {
      env.run(400);
      if (watch.requests.size() != 1) throw Fail(format("h=%u requested again after its %s", h, mg::opcode_name(c.opcode)));
    }
    env.drain_errlog();
    ++round;
  }

  // An accept no later than the last beat of an INSERT that reuses the handle
  for (unsigned lag : {0u, 1u, 6u}) {
    unsigned h = 5;
    mg::Request first = held_request(env, watch, h, 20000);
    env.book.remove(h, env.cycle());
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 40), env.cycle());
    uint64_t last = queue_behind(env, fillers, {reuse});
    env.inject_reply(reply_word(first, true), last - lag - env.cycle());
    last_record(env, last, "INSERT");
    const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
    if (r.possible != mg::kEffect) throw Fail(format("model does not file the INSERT of h=%u behind the accept", h));
    env.run(200);
    if (watch.replies.size() != 1 || watch.replies[0].first + lag != last)
      throw Fail(format("h=%u: accept not taken %u cycles before the reuse's last beat", h, lag));
    env.drain_errlog();
    run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
    env.run(200);
    if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u reused %u cycles after the accept was not requested", h, reuse.gen(), lag));
  }
  uint32_t high = env.read(MG_GTD_SKID_HIGH_WATER);
  env.info(format("skid queue high water %u", high));
  detach(env);
  env.final_checks();
}

// The request is committed with TVALID high and no grant when the order is
// cancelled, filled or amended. It stays on the port unchanged.
void test_withdrawn_request(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  struct Case {
    unsigned opcode;
    bool stale;
  };
  const Case cases[] = {{mg::kCancel, true}, {mg::kFill, true}, {mg::kAmend, false}, {mg::kAmend, true}};
  unsigned h = 400;
  for (const auto& c : cases) {
    ++h;
    watch.follow(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_events_sent();
    env.set_grant(Grant::kOff);
    env.wait_until([&] { return env.request_waiting(); }, 20000, "TVALID with the grant low");
    uint64_t held = env.waiting_data();
    if (mg::Request::decode(held).handle != h) throw Fail(format("waiting request is not for h=%u", h));
    uint32_t stale_before = env.read(MG_GTD_CNT_STALE), events_before = env.read(MG_GTD_CNT_EVENTS);
    uint64_t moved = 0;
    if (c.opcode == mg::kAmend) {
      moved = safe_tick(env) + (c.stale ? 8 : 60);
      if (c.stale) env.book.hold(h);
      env.send(env.book.amend(h, far_time(env, moved)));
    } else {
      env.send(env.book.cancel(h, c.opcode == mg::kFill, env.cycle()));
    }
    env.wait_events_sent();
    env.run(300);
    if (!env.request_waiting() || env.waiting_data() != held)
      throw Fail(format("%s of h=%u withdrew or changed the committed request", mg::opcode_name(c.opcode), h));
    env.set_grant(Grant::kAlways);
    env.wait_until([&] { return !watch.requests.empty(); }, 1000, "the handshake of the held request");
    const mg::Request& sent = watch.requests[0].second;
    if (sent.handle != h || sent.key != mg::Request::decode(held).key) throw Fail("the handshake carried other data");
    if (c.opcode == mg::kAmend && c.stale) env.inject_reply(reply_word(sent, false), 5);
    env.run(200);
    if (watch.replies.empty()) throw Fail(format("no reply for h=%u", h));
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE), events_after = env.read(MG_GTD_CNT_EVENTS);
    if (stale_after != stale_before || events_after != events_before + 1)
      throw Fail(format("%s of h=%u counted %u events and %u stale", mg::opcode_name(c.opcode), h,
                        events_after - events_before, stale_after - stale_before));
    if (moved) run_to_tick(env, moved + 2);
    env.run(300);
    size_t expect = c.opcode == mg::kAmend && c.stale ? 2 : 1;
    if (watch.requests.size() != expect)
      throw Fail(format("%s of h=%u: %zu requests, expected %zu", mg::opcode_name(c.opcode), h, watch.requests.size(),
                        expect));
  }
  detach(env);
  env.final_checks();
}

void test_amend_then_stale_cancel(Env& env) {
  start_exact(env);
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100, 16);

  unsigned handle = 1000, cases = 0;
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend})
    for (bool busy : {false, true})
      for (unsigned offset : {0u, 1u, 2u, 3u, 5u, 8u})
        for (unsigned later = 0; later < 2; ++later) {
          follow_case(env, watch, handle++, {opcode, busy, cases % 2 == 1, offset, later}, fillers);
          ++cases;
        }

  // DAY orders the events removed must not come out at the CLOSE
  detach(env);
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(2000);
  env.final_checks();
  env.info(format("%u cases", cases));
}

void test_accept_amend_behind(Env& env) {
  start_exact(env);
  Traffic traffic;
  traffic.attach(env);
  std::vector<unsigned> fillers;
  for (unsigned h = 100; h < 115; ++h) {
    insert_time(env, h, safe_tick(env) + 8000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();

  BehindTally tally;
  std::vector<std::pair<unsigned, uint64_t>> watched;
  unsigned handle = 1000;
  for (unsigned opcode : {mg::kAmend, mg::kCancel, mg::kFill})
    for (Burst burst : {Burst::kIdle, Burst::kSpread, Burst::kSameTick, Burst::kSameOrder, Burst::kDrain})
      for (unsigned offset = 0; offset <= 40; ++offset)
        behind_round(env, traffic, handle++, opcode, burst, offset, fillers, watched, tally);

  // No expiry of A1 or A2 may be requested
  uint64_t last_tick = 0;
  for (const auto& w : watched) last_tick = std::max(last_tick, w.second);
  run_to_tick(env, last_tick + 2);
  env.run(500);
  for (const auto& w : watched)
    if (traffic.count(w.first) != 1) {
      const mg::Request& q = traffic.requests[w.first].back().second;
      throw Fail(format("h=%u: %zu requests, the last g=%u key=%u at cycle %" PRIu64 ", expected only the accepted one",
                        w.first, traffic.count(w.first), q.gen, q.key, traffic.requests[w.first].back().first));
    }
  detach(env);
  env.final_checks();
  for (const auto& entry : tally.stale_offsets) {
    std::string list;
    for (int offset : entry.second) list += format(" %d", offset);
    env.info(format("%s counted stale with the accept at offsets%s, skid queue up to %u", entry.first.c_str(),
                    list.c_str(), tally.skid_high[entry.first]));
  }
  env.info(format("%u rounds", tally.rounds));
}

// The refiled copy is taken off its list while R is out, then R is accepted
void test_accept_refiled_second(Env& env) {
  start(env, 20000);
  env.book.timing = {2, 6, false};
  Traffic traffic;
  traffic.attach(env);
  unsigned handle = 3000, rounds = 0;
  for (uint64_t delay : {0u, 40u, 200u, 1000u, 4000u})
    for (unsigned later = 0; later < 2; ++later) {
      unsigned h = handle++;
      std::string name = format("h=%u, accept %" PRIu64 " cycles after cur passed the refiled tick", h, delay);
      env.book.hold(h);
      insert_time(env, h, safe_tick(env) + 2);
      env.wait_until([&] { return traffic.count(h) == 1; }, 40000, name + ": the request for h");
      mg::Request first = traffic.requests[h][0].second;

      uint64_t moved = safe_tick(env) + 2 + later * 20;
      env.send(env.book.amend(h, far_time(env, moved)));
      env.wait_events_sent();
      run_to_tick(env, moved + 1);
      env.run(delay);
      sync_cur(env, 32);
      if (traffic.count(h) != 1) throw Fail(name + ": the refiled copy was requested before R was answered");

      env.book.remove(h, env.cycle());
      env.inject_reply(reply_word(first, true), 1);
      env.wait_until([&] { return traffic.count(h) == 2 && traffic.replies[h].size() == 2; }, 4000,
                     name + ": the second request and its reply");
      const mg::Request& second = traffic.requests[h][1].second;
      if (second.gen != first.gen || second.key != uint32_t(moved) || (traffic.replies[h][1].second & MG_GTD_RSP_ACCEPT))
        throw Fail(format("%s: second request g=%u key=%u, expected g=%u key=%" PRIu64 " answered with stale-reject",
                          name.c_str(), second.gen, second.key, first.gen, moved));
      env.run(300);
      env.drain_errlog();
      if (traffic.count(h) != 2) throw Fail(format("%s: %zu requests for h", name.c_str(), traffic.count(h)));
      ++rounds;
    }

  // The same through a CLOSE list. Whether the block took the copy off the
  // list before the accept is not visible, so the second request may or may
  // not leave, and when it does the book answers stale-reject.
  unsigned day_rounds = 0, day_second = 0;
  for (uint64_t delay : {40u, 400u, 2000u}) {
    unsigned h = handle++;
    unsigned bucket = 1 + day_rounds % 7;
    std::string name = format("h=%u, accept %" PRIu64 " cycles after the CLOSE of bucket %u", h, delay, bucket);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return traffic.count(h) == 1; }, 40000, name + ": the request for h");
    mg::Request first = traffic.requests[h][0].second;

    BookOrder day;
    day.cls = mg::kDay;
    day.session = bucket;
    env.send(env.book.amend(h, day));
    env.send(Event::close(bucket));
    env.wait_events_sent();
    env.run(delay);
    if (traffic.count(h) != 1) throw Fail(name + ": the refiled copy was requested before R was answered");

    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 1);
    env.run(2000);
    wait_answered(env, Port::kIgnored, 40000);
    env.drain_errlog();
    if (traffic.count(h) == 2) {
      const mg::Request& second = traffic.requests[h][1].second;
      if (second.cls != mg::kDay || (second.key & 7) != bucket || traffic.replies[h].size() != 2 ||
          (traffic.replies[h][1].second & MG_GTD_RSP_ACCEPT))
        throw Fail(format("%s: second request class=%u key=%u is not the refiled copy answered with stale-reject",
                          name.c_str(), second.cls, second.key));
      ++day_second;
    } else if (traffic.count(h) != 1) {
      throw Fail(format("%s: %zu requests for h", name.c_str(), traffic.count(h)));
    }
    env.send(Event::roll((env.model.date() + 1) & 0xFFFF, bucket));
    env.wait_events_sent();
    env.run(200);
    ++day_rounds;
  }
  detach(env);
  env.final_checks();
  env.info(format("%u rounds through the wheel, %u through a CLOSE list of which %u sent the copy again", rounds,
                  day_rounds, day_second));
}

// A CANCEL meets a double-bit error in its info word, and an AMEND follows
// its last beat by gap cycles. Over the gaps, one AMEND has its UNLINK half
// granted in the cycle of the CANCEL's fault result, so the hold rises with
// the pair lock set. Time runs slowly, so no TICK takes a slot between them.
// Every round ends with a rebuild from the book's snapshot, which must reach
// SNAP_END.
void test_pair_fault_hold(Env& env) {
  start(env, 100);
  env.book.timing = {2, 4, false};
  uint64_t far = safe_tick(env) + 2000;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, far + env.rng() % 500);
  env.wait_events_sent();
  env.run(200);

  uint32_t met = 0;
  for (unsigned gap = 2; gap <= 12; ++gap) {
    unsigned victim = gap, amended = 20 + gap;
    uint32_t before = pair_holds(env);
    corrupt(env, Ram::kInfo, victim);
    int64_t hit = int64_t(env.model.events_seen());
    env.set_event_gap(gap, gap);
    env.send(env.book.cancel(victim, false, env.cycle()));
    env.send(env.book.amend(amended, far_time(env, far + 600 + env.rng() % 500)));
    env.wait_events_sent();
    env.set_event_gap(2, 2);
    if (env.model.record(size_t(hit)).event.opcode() != mg::kCancel)
      throw Fail(format("gap %u: ev#%" PRId64 " is not the CANCEL of h=%u", gap, hit, victim));
    wait_fault(env, 4000, kReadNothing, kAnySource, hit);
    env.run(100);
    uint32_t holds = pair_holds(env) - before;
    met += holds;
    env.info(format("gap %u: the pair lock met the fault hold in %u cycles", gap, holds));
    rebuild(env, Clearing::kUnchecked);
    env.drain_errlog();
    env.check_counters();
  }
  if (!met) throw Fail("no AMEND had its UNLINK half granted in the cycle of the fault result");
  env.final_checks();
}


// The same hold behind the first half of a reusing INSERT. The book accepts
// the first requests of a batch of orders that AMENDs refiled, the last
// accept in the cycle of the last beat of an INSERT that reuses the handle
// with the highest tag. On its own, the emitter's UNLINK of the refiled
// order is granted three cycles after the accept, well ahead of an INSERT
// that needs about ten cycles from its last beat to the op register. The
// emitter takes the UNLINKs lowest tag first and at most one every two
// cycles, so with twelve ahead of it the INSERT still finds the refiled
// order waiting and is issued as an UNLINK and LINK pair. A CANCEL that
// meets a double-bit error goes gap cycles ahead of the INSERT.
void test_pair_fault_hold_insert(Env& env) {
  start(env, 100);
  env.book.timing = {2, 4, false};
  uint64_t far = safe_tick(env) + 2000;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, far + env.rng() % 500);
  env.wait_events_sent();
  env.run(200);
  Traffic traffic;
  traffic.attach(env);

  const unsigned ahead = 12;
  uint32_t met = 0;
  for (unsigned gap = 2; gap <= 12; ++gap) {
    unsigned victim = gap;
    std::string name = format("gap %u", gap);

    // The first requests are out when the AMENDs refile them
    std::vector<unsigned> batch;
    for (unsigned k = 0; k <= ahead; ++k) batch.push_back(1000 + 32 * gap + k);
    uint64_t tick = safe_tick(env) + 2;
    for (unsigned h : batch) {
      env.book.hold(h);
      insert_time(env, h, tick);
    }
    env.wait_events_sent();
    uint64_t at = env.jump_time(tick * kNsPerTick + 1);
    env.run(at - env.cycle());
    auto all_requested = [&] {
      return std::all_of(batch.begin(), batch.end(), [&](unsigned h) { return traffic.count(h) == 1; });
    };
    env.wait_until(all_requested, 4000, name + ": the first requests of the batch");
    for (unsigned h : batch) env.send(env.book.amend(h, far_time(env, far + 600 + env.rng() % 500)));
    env.wait_events_sent();
    env.run(100);
    std::sort(batch.begin(), batch.end(), [&](unsigned a, unsigned b) {
      return traffic.requests[a][0].second.tag < traffic.requests[b][0].second.tag;
    });
    unsigned reused = batch.back();

    // Accepts, the CANCEL and the INSERT
    uint32_t before = pair_holds(env);
    corrupt(env, Ram::kInfo, victim);
    uint64_t now = env.cycle();
    uint64_t queued = now + (gap < ahead ? ahead - gap : 0);
    uint64_t reuse_last = queued + 2 + gap;
    for (unsigned k = 0; k <= ahead; ++k) {
      uint64_t accepted = reuse_last - ahead + k;
      env.book.remove(batch[k], accepted);
      env.inject_reply(reply_word(traffic.requests[batch[k]][0].second, true), accepted - now);
    }
    env.run(queued - now);
    int64_t hit = int64_t(env.model.events_seen());
    env.set_event_gap(gap, gap);
    env.send(env.book.cancel(victim, false, env.cycle()));
    env.send(env.book.insert_time(reused, expiry_in(env, far + 600 + env.rng() % 500), reuse_last));
    env.wait_events_sent();
    env.set_event_gap(2, 2);
    const mg::EventRecord& cancel = env.model.record(size_t(hit));
    const mg::EventRecord& insert = env.model.record(size_t(hit) + 1);
    if (cancel.event.opcode() != mg::kCancel || insert.event.opcode() != mg::kInsert || insert.cycle != reuse_last)
      throw Fail(format("%s: ev#%" PRId64 " and the next are not the CANCEL of h=%u and the INSERT at cycle %" PRIu64,
                        name.c_str(), hit, victim, reuse_last));
    const auto& replies = traffic.replies[reused];
    if (replies.size() != 1 || replies[0].first != reuse_last)
      throw Fail(format("%s: the accept of h=%u was not taken at cycle %" PRIu64, name.c_str(), reused, reuse_last));
    wait_fault(env, 4000, kReadNothing, kAnySource, hit);
    env.run(100);
    uint32_t holds = pair_holds(env) - before;
    met += holds;
    env.info(format("%s: the pair lock met the fault hold in %u cycles", name.c_str(), holds));
    rebuild(env, Clearing::kUnchecked);
    env.drain_errlog();
    env.check_counters();
  }
  detach(env);
  if (!met) throw Fail("no reusing INSERT had its UNLINK half granted in the cycle of the fault result");
  env.final_checks();
}

// The book holds the replies of 32 blockers, so the request of the next due
// order has its tag outstanding and waits uncommitted. A CANCEL, FILL or
// AMEND of that order has its last beat placed to the cycle, around the
// handshake of the last blocker, which the test holds on the port with the
// grant low while the order waits right behind it, around the edge of the
// order's own tick with the window already full, or around a late CLOSE
// whose list the order heads. The window is released no sooner than 76
// cycles after the kill, beyond the 72 cycles in which its request may still
// rise, so the killed order must never be requested. Control rounds send a
// stale event for the waiting order's handle or kill the order behind it,
// and the waiting order must then be requested.
void test_kill_waiting_request(Env& env) {
  start_exact(env);
  Traffic traffic;
  traffic.attach(env);
  const unsigned window = unsigned(env.model.params().window);
  const unsigned rounds_per_kind = 60, controls_per_kind = 8;

  // The grant drops in the cycle of the second-last blocker's handshake, so
  // the last one waits on the port
  bool hold_last = false;
  auto follow = env.on_request;
  env.on_request = [&, follow](uint64_t cycle, const mg::Request& q, uint32_t filing) {
    follow(cycle, q, filing);
    if (hold_last && env.outstanding() == window - 1) {
      env.set_grant(Grant::kOff);
      hold_last = false;
    }
  };

  enum Target : unsigned { kWaiting, kStaleGen, kNeighbour };
  const char* target_names[] = {"", " with a stale generation", " of the order behind"};
  std::vector<std::pair<unsigned, unsigned>> kinds;
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend}) {
    kinds.insert(kinds.end(), rounds_per_kind, {opcode, kWaiting});
    kinds.insert(kinds.end(), controls_per_kind, {opcode, kStaleGen});
    kinds.insert(kinds.end(), controls_per_kind, {opcode, kNeighbour});
  }
  std::shuffle(kinds.begin(), kinds.end(), env.rng);

  std::set<unsigned> used;
  auto fresh = [&] {
    for (;;) {
      unsigned h = unsigned(env.rng() & 0xFFFF);
      if (used.insert(h).second) return h;
    }
  };

  // Half the kills at a tick edge or a CLOSE fall in a narrow range around
  // the cycle in which the order is taken off its list
  struct Place {
    const char* name;
    int earliest, latest, near_low, near_high;
  };
  const Place places[] = {{"behind the last blocker", -24, 40, -24, 40},
                          {"at its tick edge", -64, 96, 0, 20},
                          {"at the head of a CLOSE list", -16, 96, 6, 26}};
  const unsigned place_count = 3;
  struct Tally {
    unsigned kills = 0, dropped = 0;
    std::vector<int> hits, misses;
  };
  std::map<std::pair<unsigned, unsigned>, Tally> tally;
  std::map<unsigned, unsigned> controls;
  unsigned round = 0;
  for (const auto& kind : kinds) {
    unsigned opcode = kind.first, target = kind.second;
    unsigned place = env.rng() % place_count;
    const Place& p = places[place];
    bool near = env.rng() % 2 == 0;
    int low = near ? p.near_low : p.earliest, high = near ? p.near_high : p.latest;
    int offset = low + int(env.rng() % unsigned(high - low + 1));
    // Events from an idle queue are two cycles apart at the least
    if (place == 2 && offset > -2 && offset < 2) offset = 2;
    unsigned bucket = env.rng() % 8;
    bool next_tick = place == 0 && env.rng() % 3 == 0;
    wait_answered(env, Port::kEmpty, 40000);
    uint32_t dropped_before = env.read(MG_GTD_CNT_DROPPED);
    hold_last = place == 0;

    // The waiting order and the orders behind it, TIME orders of one tick
    // or DAY orders of one bucket (tick 0). The model raises its bound on
    // CNT_DROPPED once a later request passes the killed order, so every
    // round has one in a later tick.
    unsigned victim = 0, victim_gen = 0, neighbour = 0;
    uint64_t victim_tick = 0;
    std::vector<std::pair<unsigned, uint64_t>> behind;
    auto waiting_order = [&](uint64_t tick) {
      auto add = [&](unsigned h) {
        env.send(tick ? env.book.insert_time(h, expiry_in(env, tick), env.cycle())
                      : env.book.insert_day(h, bucket, env.cycle()));
      };
      victim = fresh();
      victim_tick = tick;
      add(victim);
      victim_gen = env.book.find(victim)->gen;
      if (target == kNeighbour) {
        neighbour = fresh();
        add(neighbour);
      }
      for (unsigned k = unsigned(env.rng() % 4); k > 0; --k) {
        unsigned h = fresh();
        add(h);
        behind.push_back({h, tick});
      }
      uint64_t next = tick ? tick + 1 : safe_tick(env) + 6;
      for (unsigned k = 1 + unsigned(env.rng() % 3); k > 0; --k) {
        unsigned h = fresh();
        uint64_t later = next + env.rng() % 3;
        insert_time(env, h, later);
        behind.push_back({h, later});
      }
    };

    // Blockers
    uint64_t tick = safe_tick(env) + 2;
    std::vector<unsigned> blockers;
    for (unsigned k = 0; k < window; ++k) {
      unsigned h = fresh();
      env.book.hold(h);
      insert_time(env, h, tick);
      blockers.push_back(h);
    }
    if (place == 0) waiting_order(tick + (next_tick ? 1 : 0));
    env.wait_events_sent();
    const char* anchors[] = {"last blocker's handshake", "edge of its tick", "CLOSE"};
    std::string name = format("round %u, %s%s %d cycles from the %s", round, mg::opcode_name(opcode),
                              target_names[target], offset, anchors[place]);

    // The anchor of the offset is the grant of the last blocker, the tick
    // edge or the last beat of the CLOSE
    unsigned last = blockers.back();
    uint64_t anchor = 0;
    if (place == 0) {
      env.wait_until([&] { return env.request_waiting() && env.outstanding() == window - 1; }, 20000,
                     name + ": the last blocker on the port");
      if (mg::Request::decode(env.waiting_data()).handle != last)
        throw Fail(format("%s: h=%u waits on the port, expected the last blocker h=%u", name.c_str(),
                          mg::Request::decode(env.waiting_data()).handle, last));
      if (next_tick) run_to_tick(env, victim_tick + 1);
      env.run(env.rng() % 16);
      anchor = env.cycle() + 32;
    } else if (place == 1) {
      env.wait_until([&] { return env.outstanding() == window; }, 20000, name + ": the window to fill");
      waiting_order(safe_tick(env) + 1);
      env.wait_events_sent();
      for (anchor = env.model.timeline().crossing(victim_tick); anchor == mg::kNever;
           anchor = env.model.timeline().crossing(victim_tick))
        env.run(16);
    } else {
      env.wait_until([&] { return env.outstanding() == window; }, 20000, name + ": the window to fill");
      waiting_order(0);
      env.wait_events_sent();
      env.run(8);
      anchor = env.cycle() + 24;
    }
    name = place == 2 ? format("%s, h=%u g=%u of bucket %u", name.c_str(), victim, victim_gen, bucket)
                      : format("%s, h=%u g=%u of tick %" PRIu64, name.c_str(), victim, victim_gen, victim_tick);
    uint64_t kill_at = uint64_t(int64_t(anchor) + offset);
    if (kill_at < env.cycle() + 2)
      throw Fail(format("%s: the kill cannot be placed at cycle %" PRIu64 " from cycle %" PRIu64, name.c_str(), kill_at,
                        env.cycle()));

    // Grant or CLOSE, and the kill, each placed to the cycle
    uint64_t moved = 0;
    bool sent = false, granted = place == 1;
    while (!sent || !granted) {
      if (!granted && place == 2 && env.cycle() + 2 == anchor) {
        env.send(Event::close(bucket));
        granted = true;
      }
      if (!sent && env.cycle() + 2 == kill_at) {
        unsigned h = target == kNeighbour ? neighbour : victim;
        if (opcode == mg::kAmend) moved = safe_tick(env) + 2 + env.rng() % 8;
        if (target == kStaleGen) {
          unsigned gen = victim_gen % 255 + 1;
          env.send(opcode == mg::kAmend ? Event::time_order(mg::kAmend, h, gen, expiry_in(env, moved))
                                        : Event::remove(opcode, h, gen));
        } else if (opcode == mg::kAmend) {
          env.send(env.book.amend(h, far_time(env, moved)));
        } else {
          env.send(env.book.cancel(h, opcode == mg::kFill, env.cycle()));
        }
        sent = true;
      }
      if (!granted && place == 0 && env.cycle() + 1 == anchor) {
        env.set_grant(Grant::kAlways);
        granted = true;
      }
      env.step();
    }
    env.wait_events_sent();
    uint64_t newest = env.model.events_seen() - 1;
    const mg::EventRecord record = env.model.record(place == 2 && offset < 0 ? newest - 1 : newest);
    if (record.cycle != kill_at || record.event.opcode() != opcode)
      throw Fail(format("%s: %s taken at cycle %" PRIu64 ", the test placed the %s at %" PRIu64, name.c_str(),
                        record.event.text().c_str(), record.cycle, mg::opcode_name(opcode), kill_at));
    if (place == 2) {
      const mg::EventRecord& close = env.model.record(offset < 0 ? newest : newest - 1);
      if (close.cycle != anchor || close.event.opcode() != mg::kClose)
        throw Fail(format("%s: %s taken at cycle %" PRIu64 ", the test placed the CLOSE at %" PRIu64, name.c_str(),
                          close.event.text().c_str(), close.cycle, anchor));
    }
    if (place == 0) {
      env.wait_until([&] { return traffic.count(last) == 1; }, 100, name + ": the last blocker's handshake");
      if (traffic.requests[last][0].first != anchor)
        throw Fail(format("%s: the last blocker was taken at cycle %" PRIu64 ", the test granted it at %" PRIu64,
                          name.c_str(), traffic.requests[last][0].first, anchor));
    }
    if (record.possible != (target == kStaleGen ? mg::kStale : mg::kEffect))
      throw Fail(format("%s: the model does not count %s as %s", name.c_str(), record.event.text().c_str(),
                        target == kStaleGen ? "stale" : "taking effect"));

    // The window is still full when LEVELS is read
    uint64_t release_at = kill_at + 76 + env.rng() % 48;
    if (release_at > env.cycle() + 4) env.run(release_at - env.cycle() - 4);
    uint32_t levels = env.read(MG_GTD_LEVELS);
    mg::Counter lists = env.model.due_lists(env.apb_access_cycle(), nullptr);
    if (env.request_waiting() || MG_GTD_LEVELS_WINDOW(levels) != window || env.outstanding() != window ||
        !lists.contains(MG_GTD_LEVELS_DUE(levels)))
      throw Fail(format("%s: LEVELS window %u and due lists %u before the release, expected %u and %s, %s",
                        name.c_str(), MG_GTD_LEVELS_WINDOW(levels), MG_GTD_LEVELS_DUE(levels), window,
                        lists.text().c_str(),
                        env.request_waiting() ? "with a request on the port" : "no request on the port"));

    // Release the window in random order
    std::vector<unsigned> order = blockers;
    std::shuffle(order.begin(), order.end(), env.rng);
    for (size_t k = 0; k < order.size(); ++k) {
      env.book.remove(order[k], env.cycle());
      env.inject_reply(reply_word(traffic.requests[order[k]][0].second, true), 1 + k);
    }

    // Every order behind is requested once, and an amended one once at its
    // new tick. The waiting order is requested at its own tick unless it was
    // killed.
    if (target != kWaiting) behind.insert(behind.begin(), {victim, victim_tick});
    unsigned killed = target == kWaiting ? victim : target == kNeighbour ? neighbour : 0;
    uint64_t last_tick = std::max(victim_tick, moved);
    for (const auto& b : behind) last_tick = std::max(last_tick, b.second);
    run_to_tick(env, last_tick + 1);
    if (place == 2) env.send(Event::roll((env.model.date() + 1) & 0xFFFF, bucket));
    auto done = [&] {
      for (const auto& b : behind)
        if (traffic.count(b.first) == 0) return false;
      return !killed || opcode != mg::kAmend || traffic.count(killed) > 0;
    };
    env.wait_until(done, 20000, name + ": the requests behind the waiting order");
    wait_answered(env, Port::kEmpty, 20000);
    env.run(100);
    for (const auto& b : behind)
      if (traffic.count(b.first) != 1)
        throw Fail(format("%s: %zu requests for h=%u of %s %" PRIu64, name.c_str(), traffic.count(b.first), b.first,
                          b.second ? "tick" : "bucket", b.second ? b.second : uint64_t(bucket)));
    if (target != kWaiting) {
      const mg::Request& q = traffic.requests[victim][0].second;
      uint32_t key = place == 2 ? bucket : uint32_t(victim_tick);
      if (q.gen != victim_gen || q.key != key)
        throw Fail(format("%s: request for the waiting order g=%u key=%u, expected g=%u key=%u", name.c_str(), q.gen,
                          q.key, victim_gen, key));
    }
    size_t expect = opcode == mg::kAmend ? 1 : 0;
    if (killed && traffic.count(killed) != expect) {
      const auto& seen = traffic.requests[killed].back();
      throw Fail(format("%s: %zu requests for h=%u, the last g=%u key=%u at cycle %" PRIu64 ", expected %zu",
                        name.c_str(), traffic.count(killed), killed, seen.second.gen, seen.second.key, seen.first,
                        expect));
    }
    if (killed && expect) {
      const mg::Request& q = traffic.requests[killed][0].second;
      if (q.key != uint32_t(moved))
        throw Fail(format("%s: request for h=%u g=%u key=%u, expected key %" PRIu64 " from the AMEND", name.c_str(),
                          killed, q.gen, q.key, moved));
    }
    env.check_counters();
    uint32_t pool = env.read(MG_GTD_POOL);
    mg::Counter free_lists = env.model.pool(env.apb_access_cycle());
    if (!free_lists.contains(pool))
      throw Fail(format("%s: POOL = %u, model expects %s", name.c_str(), pool, free_lists.text().c_str()));

    // CNT_DROPPED shows whether the block had taken the order off its list
    uint32_t dropped = env.read(MG_GTD_CNT_DROPPED) - dropped_before;
    if (dropped > (target == kStaleGen ? 0u : 1u))
      throw Fail(format("%s: CNT_DROPPED rose by %u", name.c_str(), dropped));
    ++round;
    if (target != kWaiting) {
      ++controls[target];
      continue;
    }
    Tally& t = tally[{opcode, place}];
    ++t.kills;
    t.dropped += dropped;
    (dropped ? t.hits : t.misses).push_back(offset);
  }

  detach(env);
  env.final_checks();
  auto span = [](const std::vector<int>& offsets) {
    if (offsets.empty()) return std::string("0");
    auto range = std::minmax_element(offsets.begin(), offsets.end());
    return format("%zu (offsets %d to %d)", offsets.size(), *range.first, *range.second);
  };
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend}) {
    unsigned kills = 0, dropped = 0;
    for (unsigned place = 0; place < place_count; ++place) {
      const Tally& t = tally[{opcode, place}];
      kills += t.kills;
      dropped += t.dropped;
      env.info(format("%s %s: %u kills, %s dropped a waiting request and %s found none", mg::opcode_name(opcode),
                      places[place].name, t.kills, span(t.hits).c_str(), span(t.misses).c_str()));
    }
    std::string kind = mg::opcode_name(opcode);
    std::transform(kind.begin(), kind.end(), kind.begin(), [](char c) { return char(std::tolower(c)); });
    env.metric(format("kill_waiting_%s_dropped", kind.c_str()), double(dropped), double(kills));
    if (!dropped) throw Fail(format("no %s met a waiting request, CNT_DROPPED never rose", mg::opcode_name(opcode)));
  }
  env.info(format("control rounds: %u with a stale generation and %u killing the order behind, the waiting order "
                  "requested in each",
                  controls[kStaleGen], controls[kNeighbour]));
}

void test_amend_accept_amend_reuse(Env& env) {
  start(env, 0);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  sync_cur(env, 32);
  Traffic traffic;
  traffic.attach(env);
  AmendAcceptTally tally;
  const unsigned rounds = 120;
  for (unsigned k = 0; k < rounds; ++k) amend_accept_round(env, traffic, 2000 + k, tally);
  detach(env);
  env.final_checks();
  env.info(format("%u rounds, %u with the first request of the inserted entry, %u accepted late, %u with an AMEND "
                  "rejected",
                  tally.rounds, tally.inserted_first, tally.late, tally.elapsed));
  env.info(format("CNT_STALE +0 in %u rounds, +1 in %u and +2 in %u, the old order requested again in %u, the "
                  "model demanding A2 stale in %u",
                  tally.stale[0], tally.stale[1], tally.stale[2], tally.requested_again, tally.surely_stale));
  env.info(format("A2 stale behind the accept of the inserted entry with A1 in effect in %u rounds, the refiled order "
                  "requested again in %u of them",
                  tally.met, tally.met_requested));
  env.metric("amend_accept_second_stale", double(tally.met), double(tally.rounds));
  if (!tally.met_requested)
    throw Fail("no round had A2 stale behind the accept while the refiled order was requested again");
}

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

}  // namespace tb
