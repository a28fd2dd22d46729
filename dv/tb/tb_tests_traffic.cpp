// Random book traffic, the dual instance and replicas on skewed time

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

TrafficMix session_mix() {
  TrafficMix mix = order_mix();
  mix.time = 30;
  mix.day = 40;
  mix.gtd = 30;
  mix.close = 4;
  mix.roll = 6;
  return mix;
}

void mix_common(Env& env, Grant grant, ReplyTiming timing, uint64_t cycles, TrafficMix mix, bool withhold = false) {
  start(env, 4000 + env.rng() % 6000);
  env.mix = mix;
  env.book.timing = timing;
  env.set_grant(grant, 0.3);
  env.set_event_gap(2, 6);
  run_mix(env, cycles, [&](uint64_t chunk) {
    if (withhold) env.set_grant(chunk % 12 >= 8 ? Grant::kOff : Grant::kRandom, 0.5);
  });
  reach_close_ticks(env);
  env.final_checks();
  env.info(format("requests %" PRIu64 " accepts %" PRIu64 " stale-rejects %" PRIu64 " events %" PRIu64,
                  env.requests_sent, env.accepts, env.stale_rejects, env.model.events_seen()));
}

void expect_same_streams(Env& env, const char* what) {
  const auto& a = env.dut_requests();
  const auto& b = env.twin_requests();
  size_t n = std::min(a.size(), b.size());
  for (size_t i = 0; i < n; ++i)
    if (a[i] != b[i])
      throw Fail(format("%s: request %zu differs between the replicas, %016" PRIx64 " and %016" PRIx64, what, i, a[i], b[i]));
  if (a.size() != b.size()) throw Fail(format("%s: %zu and %zu requests from the replicas", what, a.size(), b.size()));
}

TrafficMix release_mix() {
  TrafficMix mix = order_mix();
  mix.close = 3;
  mix.roll = 5;
  mix.stale = 3;
  mix.bad = 1;
  mix.time = 45;
  mix.day = 35;
  mix.gtd = 20;
  mix.close_ahead = 30;
  return mix;
}

// As freeze_time, with the grant withheld. cur stops at the last tick of a
// level 0 page while a due list of that page waits, so a single slot is
// granted whenever a request is offered until cur has caught up.
uint64_t freeze_time_withheld(Env& env) {
  uint64_t rate = env.time_rate();
  env.set_time_rate(0);
  env.settle_time();
  for (int polls = 0; env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP; ++polls) {
    if (polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
    env.run(32);
    if (!env.request_waiting()) continue;
    env.set_grant(Grant::kAlways);
    env.step();
    env.set_grant(Grant::kOff);
  }
  env.read_cur_tick();
  return rate;
}

// Closes far ahead until more than eight wait. Time stands still, so the
// number of waiting closes is exact.
unsigned ninth_burst(Env& env, unsigned& crowded) {
  uint64_t rate = freeze_time(env);
  env.run(2000);
  wait_answered(env, Port::kIgnored, 40000);
  uint64_t cur = env.model.cur_lo();
  uint64_t waiting = env.model.waiting_closes();
  unsigned count = unsigned(9 - std::min<uint64_t>(waiting, 8) + env.rng() % 3), sent = 0;
  for (unsigned k = 0; k < count; ++k) {
    std::vector<unsigned> open, closed;
    for (unsigned b = 0; b < 8; ++b) (env.model.bucket_open(b) ? open : closed).push_back(b);
    if (open.empty()) {
      env.send(Event::roll((env.model.date() + 1) & 0xFFFF, closed[env.rng() % closed.size()]));
      env.wait_events_sent();
      if (env.model.record(env.model.events_seen() - 1).possible != mg::kEffect) break;
      open.assign({0, 1, 2, 3, 4, 5, 6, 7});
    }
    unsigned bucket = open[env.rng() % open.size()];
    for (unsigned n = env.rng() % 3; n > 0; --n) {
      int h = env.book.take_handle(env.cycle(), env.mix.handle_count);
      if (h >= 0) env.send(env.book.insert_day(unsigned(h), bucket, env.cycle()));
    }
    uint64_t tick = cur + 150 + env.rng() % 300;
    crowded += env.model.waiting_closes() >= 8;
    env.send(Event::close(bucket, (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick));
    env.wait_events_sent();
    ++sent;
  }
  env.info(format("burst of %u closes with %" PRIu64 " waiting before it", sent, waiting));
  env.set_time_rate(rate);
  return sent;
}

// Due lists pile up behind a withheld grant. LEVELS is then read with time
// standing still, and again after each single grant.
unsigned levels_steps(Env& env, std::vector<std::string>& misses) {
  env.set_grant(Grant::kOff);
  env.run(1500);
  uint64_t rate = freeze_time_withheld(env);
  wait_answered(env, Port::kIgnored, 40000);
  env.run(200);
  unsigned reads = 0;
  for (unsigned step = 0; step < 16; ++step) {
    wait_answered(env, Port::kIgnored, 40000);
    env.run(60);
    uint32_t levels = env.read(MG_GTD_LEVELS);
    uint64_t at = env.apb_access_cycle();
    bool held = env.request_waiting();
    mg::Request port = mg::Request::decode(env.waiting_data());
    mg::Counter expect = env.model.due_lists(at, held ? &port : nullptr);
    uint32_t due = MG_GTD_LEVELS_DUE(levels);
    // A wrong count changes nothing else, so the test goes on and reports it at the end
    if (!expect.contains(due)) {
      std::string port_text = held ? format("h=%u g=%u on the port", port.handle, port.gen) : "no request on the port";
      misses.push_back(format("cycle %" PRIu64 ": LEVELS due lists %u, model expects %s (%s)", at, due,
                              expect.text().c_str(), port_text.c_str()));
      env.info(misses.back());
    }
    ++reads;
    if (!held) break;
    env.set_grant(Grant::kAlways);
    env.step();
    env.set_grant(Grant::kOff);
    env.step();
  }
  env.set_grant(Grant::kRandom, 0.5);
  env.set_time_rate(rate);
  return reads;
}

// A fault under a far order and a rebuild, with CLOSE and ROLL back to back
// while the pool keeps a list for the overdue records
void stream_rebuild(Env& env) {
  uint64_t rate = env.time_rate();
  env.quiesce();
  env.set_time_rate(rate);
  int victim = -1;
  uint64_t now = env.now_tick();
  for (const auto& entry : env.book.snapshot())
    if (entry.second.cls == mg::kTime && mg::tick_of_expiry(entry.second.expiry) > now + 2000 &&
        env.model.handle_live(entry.first) && !env.model.handle_uncertain(entry.first)) {
      victim = int(entry.first);
      break;
    }
  if (victim < 0) {
    victim = env.book.take_handle(env.cycle(), env.mix.handle_count);
    if (victim < 0) throw Fail("no handle free for the rebuild victim");
    insert_time(env, unsigned(victim), safe_tick(env) + 5000);
    env.wait_events_sent();
    env.run(200);
  }

  SessionStream stream;
  stream.next = [&](Event& e) {
    std::vector<unsigned> open, closed;
    for (unsigned b = 0; b < 8; ++b) (env.model.bucket_open(b) ? open : closed).push_back(b);
    if (stream.sent >= 16) return false;
    if (!open.empty() && (closed.empty() || env.rng() % 2)) {
      e = Event::close(open[env.rng() % open.size()]);
      return true;
    }
    if (env.model.expected_pool() < closed.size() + 2) return false;
    e = Event::roll((env.model.date() + 1) & 0xFFFF, closed[env.rng() % closed.size()]);
    return true;
  };
  env.on_event = [&](uint64_t, const mg::EventRecord& r) { stream.taken(env, r); };
  strike_order(env, unsigned(victim), env.book.cancel(unsigned(victim), false, env.cycle()), kReadCause | kReadCur);
  env.drain_errlog();
  env.set_event_gap(2, 2);
  stream.begin(env);
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
  stream.on = false;
  env.wait_events_sent();
  env.run(100);
  env.on_event = nullptr;
  env.drain_errlog();
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.set_event_gap(2, 6);
  env.set_grant(Grant::kRandom, 0.5);
  env.info(format("rebuild with %" PRIu64 " CLOSE and ROLL events, DATE %u", stream.sent, env.model.date()));
}

}  // namespace

void test_mix_basic(Env& env) { mix_common(env, Grant::kAlways, {4, 4, false}, 120000, order_mix()); }

void test_mix_half(Env& env) { mix_common(env, Grant::kHalf, {1, 56, false}, 120000, order_mix()); }

void test_mix_random(Env& env) { mix_common(env, Grant::kRandom, {1, 200, true}, 120000, order_mix()); }

void test_mix_withhold(Env& env) { mix_common(env, Grant::kRandom, {2, 40, true}, 120000, order_mix(), true); }

void test_mix_sessions(Env& env) { mix_common(env, Grant::kHalf, {1, 30, true}, 120000, session_mix()); }

// Half the CLOSE events close up to 300 ticks ahead and wait for that tick
void test_mix_close_ticks(Env& env) {
  TrafficMix mix = session_mix();
  mix.close_ahead = 50;
  mix_common(env, Grant::kRandom, {1, 40, true}, 120000, mix);
}

void test_mix_errors(Env& env) {
  TrafficMix mix = order_mix();
  mix.bad = 3;
  mix.stale = 6;
  mix_common(env, Grant::kRandom, {1, 60, true}, 100000, mix);
}

void test_reset_traffic(Env& env) {
  start(env, 5000);
  env.mix = order_mix();
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.6);
  env.traffic(true);
  env.run(30000 + env.rng() % 5000);
  env.reset_dut(3);
  env.run(2000);
  env.traffic(false);
  env.reset_dut(5);
  env.wait_ready();
  env.enable();
  run_mix(env, 30000);
  env.final_checks();
}

void test_dual(Env& env) {
  TrafficMix mix = order_mix();
  mix.bad = 2;
  mix_common(env, Grant::kRandom, {1, 50, true}, 60000, mix);
}

void test_dual_close_ticks(Env& env) {
  TrafficMix mix = session_mix();
  mix.bad = 2;
  mix.close_ahead = 50;
  mix_common(env, Grant::kRandom, {1, 50, true}, 60000, mix);
}

// Two replicas whose time_ns differs by less than the margin for a CLOSE
// against its close tick. TIME order X is due at tick T and the CLOSE of
// DAY order D closes inside tick T, sent near the edge of T.
void test_close_replicas(Env& env) {
  const unsigned bucket = 2;
  start(env, 5000, 30);
  env.book.timing = {150, 150, false};
  RequestLog log;
  log.attach(env);
  struct Skew {
    int64_t ns, cycles;
  };
  const Skew skews[] = {{300, 0}, {-300, 0}, {0, 3}, {0, -3}};
  const int offsets[] = {-40, -6, -1, 0, 1, 6, 40};
  unsigned handle = 0;
  for (const auto& skew : skews) {
    env.set_twin_skew(skew.ns, skew.cycles);
    for (int offset : offsets) {
      uint64_t tick = safe_tick(env) + 6;
      unsigned x = handle++, d = handle++;
      size_t first = log.seen.size();
      insert_time(env, x, tick);
      env.send(env.book.insert_day(d, bucket, env.cycle()));
      env.wait_events_sent();
      uint64_t edge;
      while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
      // The last beat is taken two cycles after the send
      uint64_t at = uint64_t(int64_t(edge) + offset - 2);
      if (at < env.cycle()) throw Fail("CLOSE cannot be placed at the tick edge");
      env.run(at - env.cycle());
      env.send(Event::close(bucket, (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick));
      env.wait_events_sent();
      run_to_tick(env, tick + 2);
      env.run(600);
      std::vector<unsigned> seen;
      for (size_t i = first; i < log.seen.size(); ++i) seen.push_back(log.seen[i].second.handle);
      expect_sequence(seen, {x, d}, format("CLOSE %d cycles from the tick edge", offset).c_str());
      expect_same_streams(env, format("CLOSE %d cycles from the tick edge, skew %" PRId64 " ns %" PRId64 " cycles",
                                      offset, skew.ns, skew.cycles).c_str());
      env.send(Event::roll(env.model.date() + 1, bucket));
      env.wait_events_sent();
    }
  }

  // Catch-up: cur at B, time steps to B+1000, and the CLOSE closes at B+950
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env, 32);
  uint64_t base = env.model.cur_lo();
  std::vector<std::pair<uint64_t, unsigned>> timed;
  for (uint64_t t = base + 1; t <= base + 1000; ++t) {
    insert_time(env, handle, t);
    timed.push_back({t, handle++});
    if (env.events_queued() > 64) env.run(64);
  }
  std::vector<unsigned> day;
  for (unsigned k = 0; k < 5; ++k) {
    env.send(env.book.insert_day(handle, bucket, env.cycle()));
    day.push_back(handle++);
  }
  env.wait_events_sent();
  env.run(200);
  size_t first = log.seen.size();
  uint64_t at = env.jump_time((base + 1000) * kNsPerTick + 1);
  env.run(at - env.cycle());
  env.send(Event::close(bucket, (base + 949) * kNsPerTick + 1));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= first + timed.size() + day.size(); }, 400000, "the catch-up requests");
  env.run(600);
  std::vector<unsigned> expected = close_order(timed, base + 950, day);
  std::vector<unsigned> seen;
  for (size_t i = first; i < log.seen.size(); ++i) seen.push_back(log.seen[i].second.handle);
  expect_sequence(seen, expected, "CLOSE with T_c 950 ticks ahead during catch-up");
  expect_same_streams(env, "catch-up");
  env.final_checks();
  expect_same_streams(env, "the end of the test");
}

void test_random_release(Env& env) {
  start(env, 4000 + env.rng() % 4000, 30);
  env.mix = release_mix();
  env.book.timing = {1, 60, true};
  env.set_grant(Grant::kRandom, 0.5);
  env.set_event_gap(2, 6);
  int spare = env.book.take_handle(env.cycle(), env.mix.handle_count);
  if (spare < 0) throw Fail("no spare handle");
  Watch watch;
  unsigned reuses = 0, closes = 0, crowded = 0, reads = 0;
  std::vector<std::string> misses;
  for (unsigned segment = 0; segment < 16; ++segment) {
    run_mix(env, 5000 + env.rng() % 5000);
    env.wait_events_sent();
    switch (segment % 4) {
      case 0: {
        wait_answered(env, Port::kIgnored, 40000);
        int h = env.book.take_handle(env.cycle(), env.mix.handle_count);
        if (h < 0) break;
        const unsigned opcodes[] = {mg::kCancel, mg::kFill, mg::kAmend};
        ReuseCase c{opcodes[env.rng() % 3], false, int(env.rng() % 23) - 6, unsigned(env.rng() % 3)};
        watch.attach(env);
        reuse_case(env, watch, unsigned(h), c, {}, unsigned(spare), false);
        detach(env);
        ++reuses;
        break;
      }
      case 1:
        closes += ninth_burst(env, crowded);
        break;
      case 2:
        reads += levels_steps(env, misses);
        break;
      default:
        if (segment == 7) stream_rebuild(env);
        else reads += levels_steps(env, misses);
        break;
    }
    env.drain_errlog();
  }

  reach_close_ticks(env);
  env.final_checks();
  env.info(format("%u reuse cases, %u closes in bursts of which %u found eight waiting, %u LEVELS reads, %" PRIu64
                  " requests, %" PRIu64 " events",
                  reuses, closes, crowded, reads, env.requests_sent, env.model.events_seen()));
  if (!crowded) throw Fail("no CLOSE of the bursts found eight closes waiting");
  if (!misses.empty())
    throw Fail(format("%zu of %u LEVELS reads differ from the model, the first at %s", misses.size(), reads,
                      misses[0].c_str()));
}

}  // namespace tb
