// INSERT ahead of its accept, AMEND near cur and REBUILD_REQ out of place

#include <algorithm>
#include <cinttypes>
#include <map>
#include <numeric>
#include <string>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Empties the error log through the model and returns the code of each
// entry by event index
std::map<uint64_t, unsigned> drain_codes(Env& env) {
  std::map<uint64_t, unsigned> codes;
  for (const LogEntry& entry : env.drain_errlog()) codes[entry.index] = entry.code;
  return codes;
}

unsigned code_of(const std::map<uint64_t, unsigned>& codes, uint64_t index) {
  auto it = codes.find(index);
  return it == codes.end() ? 0 : it->second;
}

// Runs of values step apart, so 0, 1, 2, 5, 7, 8 reads "0 to 2, 5, 7 to 8"
std::string spans(std::vector<int> values, int step = 1) {
  std::sort(values.begin(), values.end());
  std::string text;
  for (size_t i = 0; i < values.size();) {
    size_t j = i;
    while (j + 1 < values.size() && values[j + 1] == values[j] + step) ++j;
    if (!text.empty()) text += ", ";
    text += std::to_string(values[i]);
    if (j > i) text += " to " + std::to_string(values[j]);
    i = j + 1;
  }
  return text.empty() ? "none" : text;
}

const uint32_t kRebuildBits =
    MG_GTD_STATUS_FAULT | MG_GTD_STATUS_CLEARING | MG_GTD_STATUS_REBUILD_READY | MG_GTD_STATUS_SNAPSHOT;

// A REBUILD_REQ that must change nothing. STATUS is read for 200 cycles
// after it and must keep the given rebuild bits, and out of FAULT also
// INIT_DONE and ENABLED.
void ignored_request(Env& env, uint32_t status, const char* when) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t at = env.apb_access_cycle();
  if (env.model.rebuild_request(at)) throw Fail(format("the model starts a rebuild on REBUILD_REQ %s", when));
  uint32_t mask = kRebuildBits | (status & MG_GTD_STATUS_FAULT ? 0 : MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_ENABLED);
  for (int polls = 0; polls < 8; ++polls) {
    uint32_t seen = env.read(MG_GTD_STATUS) & mask;
    if (seen != status)
      throw Fail(format("STATUS = 0x%x %" PRIu64 " cycles after REBUILD_REQ %s at cycle %" PRIu64 ", expected 0x%x",
                        seen, env.cycle() - at, when, at, status));
    env.run(22);
  }
  uint32_t ctrl = env.read(MG_GTD_CTRL);
  if (ctrl != MG_GTD_CTRL_ENABLE) throw Fail(format("CTRL reads 0x%x after REBUILD_REQ %s", ctrl, when));
}

uint64_t strike(Env& env, unsigned victim) {
  uint64_t seen = strike_order(env, victim, env.book.cancel(victim, false, env.cycle()), kReadCause | kReadCur);
  env.drain_errlog();
  return seen;
}

}  // namespace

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

// AMENDs to a tick just ahead of cur, with the last beat from 120 cycles
// before that tick's edge to 120 cycles after it. The order moved rests on a
// TIME tick 12 ticks later, in an open DAY bucket, or either by turns (seed
// modulo 3), and every fourth round a stale AMEND follows it to the same tick.
void test_amend_near_cur(Env& env) {
  start(env, 5000);
  Traffic traffic;
  traffic.attach(env);
  const unsigned bucket = 5;
  unsigned kind = unsigned(env.options.seed % 3);
  std::vector<int> moved, elapsed, stale_elapsed;
  unsigned handle = 5000 + unsigned(env.rng() % 1000);
  unsigned round = 0;
  for (int offset = -120 + int(env.options.seed % 4); offset <= 120; offset += 4, ++round) {
    unsigned h = handle++;
    uint64_t tick = safe_tick(env) + 2;
    bool day = kind == 1 || (kind == 2 && round % 2);
    if (day)
      env.send(env.book.insert_day(h, bucket, env.cycle()));
    else
      insert_time(env, h, tick + 12);
    env.wait_events_sent();

    uint64_t edge;
    while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
    uint64_t at = uint64_t(int64_t(edge) + offset - 2);
    if (at <= env.cycle()) throw Fail(format("AMEND %d cycles from the edge of tick %" PRIu64 " cannot be placed", offset, tick));
    env.run(at - env.cycle());
    unsigned gen = env.book.find(h)->gen;
    env.send(env.book.amend(h, far_time(env, tick)));
    bool stale = round % 4 == 0;
    if (stale) env.send(Event::time_order(mg::kAmend, h, (gen + 1) & 0xFF, expiry_in(env, tick)));
    env.wait_events_sent();
    uint64_t last = env.model.events_seen() - 1;
    uint64_t index = stale ? last - 1 : last;
    try {
      env.run(300);
      std::map<uint64_t, unsigned> codes = drain_codes(env);
      unsigned code = code_of(codes, index);
      unsigned stale_code = stale ? code_of(codes, last) : 0;
      size_t at_tick = 0;
      for (const auto& q : traffic.requests[h])
        if (q.second.gen == gen && q.second.cls == mg::kTime && q.second.key == uint32_t(tick)) ++at_tick;
      if (at_tick == 1 && code == 0)
        moved.push_back(offset);
      else if (at_tick == 0 && code == mg::kErrElapsed)
        elapsed.push_back(offset);
      else
        throw Fail(format("h=%u: %zu requests for tick %" PRIu64 " with log code %u", h, at_tick, tick, code));
      if (stale_code == mg::kErrElapsed) stale_elapsed.push_back(offset);
    } catch (const mg::Mismatch& e) {
      throw mg::Mismatch(format("AMEND h=%u to tick %" PRIu64 ", last beat %d cycles from its edge at cycle %" PRIu64
                                ": %s",
                                h, tick, offset, edge, e.what()));
    }
  }
  env.info(format("filed at offsets %s", spans(moved, 4).c_str()));
  env.info(format("ELAPSED at offsets %s", spans(elapsed, 4).c_str()));
  env.info(format("stale AMEND ELAPSED at offsets %s", spans(stale_elapsed, 16).c_str()));

  // The DAY orders that were not moved are requested by the CLOSE
  env.run(3000);
  env.send(Event::close(bucket));
  env.run(2000);
  detach(env);
  env.final_checks();
}

// REBUILD_REQ while the block is enabled and out of FAULT, with orders
// resting and, on even seeds, a tick being drained. Then a rebuild without
// it for the reference time, and one with REBUILD_REQ written again while
// clearing, at REBUILD_READY and in the snapshot.
void test_rebuild_req_outside_fault(Env& env) {
  start(env, 20000);
  bool odd = env.options.seed % 2;
  Traffic traffic;
  traffic.attach(env);
  const unsigned bucket = 2;

  // Orders of one tick, a few later ticks, a bucket and far ticks
  uint64_t base = safe_tick(env) + 10;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, base);
  for (unsigned h = 40; h < 60; ++h) insert_time(env, h, base + 5 + h % 7);
  for (unsigned h = 60; h < 70; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  uint64_t far = safe_tick(env) + 20000;
  for (unsigned h = 70; h < 90; ++h) insert_time(env, h, far + h);
  env.wait_events_sent();

  if (odd) {
    env.run(100);
  } else {
    env.set_grant(Grant::kHalf);
    uint64_t sent = env.requests_sent;
    env.wait_until([&] { return env.requests_sent >= sent + 10; }, 20000, "the drain of the first tick");
  }
  ignored_request(env, MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_ENABLED, odd ? "on an idle block" : "during a drain");
  for (unsigned h = 90; h < 100; ++h) insert_time(env, h, safe_tick(env) + 4);
  run_to_tick(env, base + 20);
  env.set_grant(Grant::kAlways);
  env.send(Event::close(bucket));
  env.wait_until([&] { return env.requests_sent >= 80; }, 20000, "the requests after REBUILD_REQ");
  for (unsigned h = 0; h < 70; ++h)
    if (traffic.count(h) != 1) throw Fail(format("h=%u requested %zu times after REBUILD_REQ", h, traffic.count(h)));
  for (unsigned h = 90; h < 100; ++h)
    if (traffic.count(h) != 1) throw Fail(format("h=%u inserted after REBUILD_REQ requested %zu times", h, traffic.count(h)));
  env.drain_errlog();

  // Reference rebuild
  env.set_time_rate(2000);
  strike(env, 70);
  uint64_t asked = request_rebuild(env, Clearing::kStrict);
  uint64_t plain = wait_rebuild_ready(env, 120000, Clearing::kStrict, 8) - asked;
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.info(format("REBUILD_READY %" PRIu64 " cycles after REBUILD_REQ", plain));

  // The same with REBUILD_REQ again in every step
  strike(env, 71);
  asked = request_rebuild(env, Clearing::kStrict);
  uint64_t into = plain / (odd ? 2 : 4);
  if (asked + into > env.cycle()) env.run(asked + into - env.cycle());
  ignored_request(env, MG_GTD_STATUS_FAULT | MG_GTD_STATUS_CLEARING, 
                  "while clearing");
  uint64_t again = wait_rebuild_ready(env, 120000, Clearing::kStrict, 8) - asked;
  env.info(format("REBUILD_READY %" PRIu64 " cycles after REBUILD_REQ, written again %" PRIu64 " cycles in", again, into));
  if (again > plain + 64)
    throw Fail(format("REBUILD_READY %" PRIu64 " cycles after REBUILD_REQ with a second one while clearing, %" PRIu64
                      " without",
                      again, plain));
  if (!odd) env.run(100);
  ignored_request(env, MG_GTD_STATUS_FAULT | MG_GTD_STATUS_REBUILD_READY,
                  "at REBUILD_READY");
  size_t records = env.book.resting();
  size_t pause = odd ? 0 : records / 2;
  send_snapshot(env, Snapshot::kAfterReplies, [&](size_t i) {
    if (i != pause) return;
    env.wait_events_sent();
    env.run(80);
    ignored_request(env, MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT,
                    "in the snapshot");
  });
  wait_recovered(env, 400000, 8);
  ignored_request(env, MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_ENABLED, "after SNAP_END");

  // Every far order came back from the snapshots
  step_to(env, far + 100);
  for (unsigned h = 72; h < 90; ++h)
    if (traffic.count(h) != 1) throw Fail(format("far h=%u requested %zu times after the rebuilds", h, traffic.count(h)));
  detach(env);
  env.final_checks();
}

}  // namespace tb
