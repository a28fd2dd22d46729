// Accepts against refiled orders, a request held across a rebuild and the rebuild of a full closed bucket
#include <algorithm>
#include <cinttypes>
#include <map>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// helpers

void start(Env& env, uint64_t ns_per_cycle) {
  env.set_time_rate(ns_per_cycle);
  env.init();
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

void run_until(Env& env, uint64_t cycle) {
  if (cycle < env.cycle()) throw Fail(format("cycle %" PRIu64 " already passed at %" PRIu64, cycle, env.cycle()));
  env.run(cycle - env.cycle());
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

// From an idle queue with a gap of two, event k of a burst has its last
// beat 2 * (k + 1) cycles after the burst is queued.
uint64_t send_burst(Env& env, const std::vector<Event>& events) {
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  for (const Event& e : events) env.send(e);
  return now;
}

void wait_answered(Env& env, uint64_t limit = 40000) {
  env.wait_until([&] { return env.outstanding() == 0 && env.book.replies_pending() == 0; }, limit,
                 "the book to answer every request");
}

void expect_sequence(const std::vector<unsigned>& seen, const std::vector<unsigned>& expected, const std::string& what) {
  if (seen == expected) return;
  size_t at = 0;
  while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
  throw Fail(format("%s: request %zu of %zu is h=%d, expected h=%d", what.c_str(), at, expected.size(),
                    at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
}

// Requests and replies by handle
struct Traffic {
  std::map<unsigned, std::vector<std::pair<uint64_t, mg::Request>>> requests;
  std::map<unsigned, std::vector<std::pair<uint64_t, uint32_t>>> replies;
  std::vector<std::pair<uint64_t, mg::Request>> all;

  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) {
      requests[q.handle].push_back({cycle, q});
      all.push_back({cycle, q});
    };
    env.on_reply = [this](uint64_t cycle, uint32_t data) { replies[(data >> 8) & 0xFFFF].push_back({cycle, data}); };
  }
  size_t count(unsigned handle) const {
    auto it = requests.find(handle);
    return it == requests.end() ? 0 : it->second.size();
  }
};

void detach(Env& env) {
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.on_event = nullptr;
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

// Fault helpers

// Two flipped bits are detected by SECDED but cannot be corrected
void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

// The event is the only one in flight, so the model can reject it with
// RECOVERING as the event that met the error
uint64_t strike_known(Env& env, unsigned victim, const Event& event) {
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  int64_t hit = int64_t(env.model.events_seen() - 1);
  uint64_t end = env.cycle() + 4000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail("STATUS.FAULT not set within 4000 cycles of a double-bit error");
    env.run(8);
  }
  uint64_t seen = env.cycle();
  uint32_t cause = env.read(MG_GTD_FAULT_INFO);
  if ((cause & 0xFF) != 1 || ((cause >> 8) & 3) != 0)
    throw Fail(format("FAULT_INFO = 0x%x after a double-bit error under ev#%" PRId64 ", expected cause 1 source 0", cause,
                      hit));
  env.model.enter_fault(seen, hit);
  uint64_t cur = env.read_cur_tick();
  env.info(format("FAULT seen at cycle %" PRIu64 ", cur %" PRIu64, seen, cur));
  return seen;
}

uint64_t request_rebuild(Env& env) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t at = env.apb_access_cycle();
  env.model.rebuild_request(at);
  return at;
}

// STATUS is read back to back, so REBUILD_READY is seen within two cycles
uint64_t wait_rebuild_ready(Env& env, uint64_t limit) {
  uint64_t end = env.cycle() + limit;
  uint32_t status;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (!(status & MG_GTD_STATUS_FAULT)) throw Fail(format("STATUS = 0x%x during clearing, FAULT is low", status));
    if (env.cycle() >= end) throw Fail(format("STATUS.REBUILD_READY not set within %" PRIu64 " cycles of REBUILD_REQ", limit));
  }
  uint64_t ready = env.apb_access_cycle();
  if (status & (MG_GTD_STATUS_CLEARING | MG_GTD_STATUS_SNAPSHOT))
    throw Fail(format("STATUS = 0x%x with REBUILD_READY, expected neither CLEARING nor SNAPSHOT", status));
  env.model.rebuild_ready(ready);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_REBUILD_READY)) throw Fail(format("IRQ_STATUS = 0x%x without REBUILD_READY", irq));
  return ready;
}

void send_snapshot(Env& env) {
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  env.send(Event::raw(mg::kSnapBegin));
  for (const auto& order : env.book.snapshot()) env.send(env.book.snapshot_record(order.first, order.second));
  env.send(Event::raw(mg::kSnapEnd));
}

// The first cycle STATUS shows FAULT and SNAPSHOT low, read back to back
uint64_t wait_recovered(Env& env, uint64_t limit = 400000) {
  env.wait_events_sent(limit);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT))
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
  return env.apb_access_cycle();
}

// Accept with the window full while the refiled order comes due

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
  wait_answered(env);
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

}  // namespace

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

namespace {

// AMEND, CANCEL or FILL of an order whose request the book then accepts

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

}  // namespace

void test_accept_amend_behind(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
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
      sync_cur(env);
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
    wait_answered(env);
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

// A request offered at a fault is taken during REBUILD_READY
void test_rebuild_tvalid_held(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  Traffic traffic;
  traffic.attach(env);
  uint64_t tick = safe_tick(env) + 20;
  std::vector<unsigned> due, later;
  for (unsigned h = 200; h < 206; ++h) {
    insert_time(env, h, tick);
    due.push_back(h);
  }
  std::vector<std::pair<uint64_t, unsigned>> ticks;
  for (unsigned h = 220; h < 228; ++h) {
    uint64_t t = tick + 1 + env.rng() % 40;
    insert_time(env, h, t);
    ticks.push_back({t, h});
  }
  std::stable_sort(ticks.begin(), ticks.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  for (const auto& t : ticks) later.push_back(t.second);
  const unsigned victim = 300;
  insert_time(env, victim, tick + 5000);
  env.wait_events_sent();
  env.run(100);

  env.set_grant(Grant::kOff);
  run_to_tick(env, tick);
  env.wait_until([&] { return env.request_waiting(); }, 4000, "a request offered without a grant");
  uint64_t offered = env.waiting_data();
  uint64_t offered_at = env.cycle();
  mg::Request held = mg::Request::decode(offered);
  if (held.handle != due[0]) throw Fail(format("h=%u offered first, expected h=%u", held.handle, due[0]));

  uint64_t fault = strike_known(env, victim, env.book.cancel(victim, false, env.cycle()));
  uint64_t requested = request_rebuild(env);
  uint64_t ready = wait_rebuild_ready(env, 150000);
  if (!env.request_waiting() || env.waiting_data() != offered)
    throw Fail(format("the request offered at cycle %" PRIu64 " is not on the port at REBUILD_READY (cycle %" PRIu64 ")",
                      offered_at, ready));
  if (!traffic.all.empty()) throw Fail("a request was taken before the grant");

  // A request after the handshake and ahead of SNAP_END's last beat is new
  uint64_t snap_end = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (!r.event.framing && r.event.opcode() == mg::kSnapEnd) snap_end = cycle;
  };
  env.run(env.rng() % 200);
  env.set_grant(Grant::kAlways);
  env.wait_until([&] { return !traffic.all.empty(); }, 4, "the handshake of the offered request");
  uint64_t taken = traffic.all[0].first;
  const mg::Request& q = traffic.all[0].second;
  if (traffic.all.size() != 1 || q.tag != held.tag || q.handle != held.handle || q.gen != held.gen || q.key != held.key ||
      q.cls != held.cls || q.overdue != held.overdue)
    throw Fail(format("the handshake at cycle %" PRIu64 " carried h=%u g=%u key=%u, the request offered at the fault was "
                      "h=%u g=%u key=%u",
                      taken, q.handle, q.gen, q.key, held.handle, held.gen, held.key));
  wait_answered(env);
  send_snapshot(env);
  uint64_t recovered = wait_recovered(env);
  for (const auto& entry : traffic.all)
    if (entry.first > taken && (!snap_end || entry.first <= snap_end))
      throw Fail(format("h=%u requested at cycle %" PRIu64 ", after the fault and ahead of SNAP_END", entry.second.handle,
                        entry.first));
  env.info(format("offered at cycle %" PRIu64 ", FAULT seen at %" PRIu64 ", REBUILD_REQ %" PRIu64 ", REBUILD_READY %" PRIu64
                  ", taken at %" PRIu64 ", SNAP_END %" PRIu64 ", out of FAULT by %" PRIu64,
                  offered_at, fault, requested, ready, taken, snap_end, recovered));

  // The rest of the due list, then the later ticks
  run_to_tick(env, ticks.back().first + 2);
  wait_answered(env);
  env.run(400);
  std::vector<unsigned> seen, expected(due.begin(), due.end());
  expected.insert(expected.end(), later.begin(), later.end());
  for (const auto& entry : traffic.all) seen.push_back(entry.second.handle);
  expect_sequence(seen, expected, "requests across the rebuild");
  detach(env);
  env.final_checks();
}

// Rebuild with a full bucket closed in FAULT, then its drain
void test_perf_rebuild_close(Env& env) {
  start(env, 0);
  env.set_event_gap(2, 2);
  const unsigned bucket = 3;
  for (unsigned h = 0; h < 65536; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  env.run(200);

  BookOrder day;
  day.cls = mg::kDay;
  day.session = bucket;
  const unsigned victim = 4321;
  strike_known(env, victim, env.book.amend(victim, day));
  env.drain_errlog();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.run(100);
  if (env.model.record(env.model.events_seen() - 1).possible != mg::kEffect)
    throw Fail("the model does not apply the CLOSE in FAULT");
  if (env.read(MG_GTD_BUCKETS) & (1u << bucket)) throw Fail(format("bucket %u still open after its CLOSE in FAULT", bucket));
  env.drain_errlog();

  env.set_grant(Grant::kHalf);
  env.book.timing = {8, 56, false};
  uint64_t snap_end = 0, first = 0, last = 0;
  std::vector<unsigned> seen;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (!r.event.framing && r.event.opcode() == mg::kSnapEnd) snap_end = cycle;
  };
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (!first) first = cycle;
    last = cycle;
    seen.push_back(q.handle);
  };

  std::vector<unsigned> expected;
  for (const auto& entry : env.book.snapshot()) expected.push_back(entry.first);
  uint64_t requested = request_rebuild(env);
  uint64_t ready = wait_rebuild_ready(env, 150000);
  send_snapshot(env);
  uint64_t recovered = wait_recovered(env);
  env.wait_until([&] { return seen.size() >= expected.size(); }, 400000,
                 format("%zu requests of the CLOSE deferred by the rebuild", expected.size()));
  env.metric("rebuild_close_snap_end", double(recovered - requested), 300000);
  env.metric("rebuild_close_drain_65536", double(last - snap_end), 140000);
  env.info(format("REBUILD_READY %" PRIu64 " cycles after REBUILD_REQ, SNAP_END's last beat %" PRIu64
                  ", out of FAULT by %" PRIu64,
                  ready - requested, snap_end - requested, recovered - requested));
  env.info(format("first deferred request %" PRIu64 " and last %" PRIu64 " cycles after REBUILD_REQ", first - requested,
                  last - requested));
  expect_sequence(seen, expected, "requests of the deferred CLOSE");
  detach(env);
  env.final_checks();
}

}  // namespace tb
