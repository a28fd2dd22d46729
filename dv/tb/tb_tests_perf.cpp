// Performance targets

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// TIME inserts, cancels and fills 30 to 3,000 ticks ahead at the full event
// rate. The measured orders sit at or above handle_count, out of reach of
// random cancels.
TrafficMix first_request_mix(unsigned handle_count, size_t resting_target) {
  TrafficMix mix = order_mix();
  mix.amend = 0;
  mix.close = mix.roll = 0;
  mix.time = 100;
  mix.day = mix.gtd = 0;
  mix.ahead_min = 30;
  mix.ahead_max = 3000;
  mix.handle_count = handle_count;
  mix.resting_target = resting_target;
  return mix;
}

// 10^6 ns in 600,000 cycles, as 2, 2 and 1 ns per cycle in turn
class RealTime {
 public:
  explicit RealTime(Env& env) : env_(env) {}
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
      env_.set_time_rate(phase_ == 2 ? 1 : 2);
      phase_ = (phase_ + 1) % 3;
      env_.step();
    }
  }

 private:
  Env& env_;
  unsigned phase_ = 0;
};

// The window runs from the cycle that accepts the first beat of the first
// event starting in the run to the cycle that accepts the last beat of the last
// event ending in it, both included. Cycles in which the book offers nothing
// (TVALID low) are its own gaps and are left out of the figure, so a block that
// never stalls gives exactly 2.
struct EventWindow {
  uint64_t first_beat = 0, last_beat = 0, events = 0, idle = 0, stalls = 0;
  uint64_t cycles() const { return last_beat - first_beat + 1; }
  double cycles_per_event() const { return double(cycles() - idle) / double(events); }
};

EventWindow measure_events(Env& env, uint64_t cycles) {
  EventWindow window;
  bool started = false, open = false;
  uint64_t idle = 0;
  env.on_evt_cycle = [&](uint64_t cycle, bool valid, bool ready, bool last) {
    if (valid && !ready) ++window.stalls;
    if (!valid && started) ++idle;
    if (!valid || !ready) return;

    if (!last) {
      if (!started) window.first_beat = cycle;
      started = open = true;
    } else if (open) {
      open = false;
      ++window.events;
      window.last_beat = cycle;
      window.idle = idle;
    }
  };
  env.run(cycles);
  env.on_evt_cycle = nullptr;
  if (!window.events) throw Fail(format("no whole event accepted in %" PRIu64 " cycles", cycles));
  return window;
}

// Full-rate traffic at 0, 25, 50 and 100 % amends after a fill. With the
// scrubber on, each phase is twice as long so that several rounds finish.
void event_rate_phases(Env& env, bool scrub) {
  const double limit = 2.0;
  start(env, 10000);
  if (scrub) {
    env.write(MG_GTD_SCRUB_INTERVAL, 0);
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
    expect_reg(env, MG_GTD_SCRUB_INTERVAL, 0, "SCRUB_INTERVAL after a write of 0");
  }
  env.set_event_gap(2, 2);
  env.book.timing = {2, 20, true};
  TrafficMix fill = order_mix();
  fill.insert = 100;
  fill.cancel = fill.fill = fill.amend = fill.close = fill.roll = fill.stale = 0;
  fill.time = 80;
  fill.day = 15;
  fill.gtd = 5;
  fill.ahead_max = 2000;
  fill.resting_target = 6000;
  env.mix = fill;
  env.traffic(true);
  env.run(12000);
  uint32_t lists_start = scrub ? env.read(MG_GTD_CNT_SCRUB_LISTS) : 0;
  for (unsigned share : {0u, 25u, 50u, 100u}) {
    TrafficMix mix = fill;
    mix.amend = share;
    mix.insert = (100 - share) / 2;
    mix.cancel = (100 - share) / 4;
    mix.fill = (100 - share) - mix.insert - mix.cancel;
    mix.close = share < 100 ? 1 : 0;
    mix.roll = share < 100 ? 2 : 0;
    mix.resting_target = 6000;
    env.mix = mix;
    uint64_t cur_before = env.read_cur_tick();
    uint64_t requests_before = env.requests_sent;
    uint32_t lists_before = scrub ? env.read(MG_GTD_CNT_SCRUB_LISTS) : 0;
    EventWindow window = measure_events(env, scrub ? 48000 : 24000);
    uint64_t cur_after = env.read_cur_tick();
    env.metric(format(scrub ? "event_cycles_scrub_amend%u" : "event_cycles_amend%u", share),
               window.cycles_per_event(), limit);
    env.info(format("amend %u%%: %" PRIu64 " events from the first beat at cycle %" PRIu64
                    " to the last beat at cycle %" PRIu64 ", (%" PRIu64 " cycles - %" PRIu64
                    " idle) / events = %.4f, limit %.2f, %" PRIu64
                    " cycles with s_evt_tvalid high and s_evt_tready low in the run",
                    share, window.events, window.first_beat, window.last_beat, window.cycles(), window.idle,
                    window.cycles_per_event(), limit, window.stalls));
    if (scrub)
      env.info(format("amend %u%%: %u scrub lists", share, env.read(MG_GTD_CNT_SCRUB_LISTS) - lists_before));
    else
      env.info(format("amend %u%%: %" PRIu64 " requests, %" PRIu64 " ticks processed", share,
                      env.requests_sent - requests_before, cur_after - cur_before));
    if (window.stalls)
      throw Fail(format("s_evt_tready low in %" PRIu64 " cycles with s_evt_tvalid high at %u %% amends",
                        window.stalls, share));
    env.drain_errlog();
  }
  env.traffic(false);
  if (scrub) {
    uint32_t lists = env.read(MG_GTD_CNT_SCRUB_LISTS) - lists_start;
    env.info(format("%u scrub lists in all, %.1f rounds", lists, lists / 512.0));
    if (!lists) throw Fail("CNT_SCRUB_LISTS did not rise with SCRUB_EN set and SCRUB_INTERVAL 0");
  }
  env.final_checks();
}

}  // namespace

void test_perf_event_rate(Env& env) { event_rate_phases(env, false); }

void test_perf_event_rate_scrub(Env& env) { event_rate_phases(env, true); }

void test_perf_first_request(Env& env) {
  start(env, 2500);
  std::map<uint64_t, uint64_t> first;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (q.cls == mg::kTime && !first.count(q.key)) first[q.key] = cycle;
  };
  auto measure = [&](const char* name, bool busy) {
    uint64_t base = safe_tick(env) + 20;
    std::vector<uint64_t> ticks;
    for (uint64_t t = base; ticks.size() < 12; t += 3)
      if (t % 256) ticks.push_back(t);
    unsigned handle = busy ? 60000 : 50000;
    for (uint64_t t : ticks) insert_time(env, handle++, t);
    if (busy) {
      env.mix = first_request_mix(40000, 4000);
      env.set_event_gap(2, 2);
      env.traffic(true);
    }
    run_to_tick(env, ticks.back() + 2);
    env.traffic(false);
    uint64_t worst = 0;
    for (uint64_t t : ticks) {
      auto it = first.find(uint32_t(t));
      if (it == first.end()) throw Fail(format("no request for tick %" PRIu64, t));
      uint64_t edge = env.model.timeline().crossing(t);
      worst = std::max(worst, it->second - edge);
    }
    env.metric(name, double(worst), 40);
  };
  measure("first_request_idle", false);
  measure("first_request_traffic", true);
  env.final_checks();
}

void test_perf_drain(Env& env) {
  start(env, 0);
  env.set_event_gap(2, 2);
  for (unsigned h = 0; h < 65536; ++h) {
    env.send(env.book.insert_day(h, 0, env.cycle()));
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  env.run(200);
  env.set_grant(Grant::kHalf);
  env.book.timing = {8, 56, false};
  uint64_t close_at = 0, last = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kClose) close_at = cycle;
  };
  env.on_request = [&](uint64_t cycle, const mg::Request&, uint32_t) { last = cycle; };
  env.send(Event::close(0));
  env.wait_events_sent();
  env.wait_until([&] { return env.requests_sent == 65536; }, 400000, "65,536 requests of the CLOSE");
  env.metric("close_drain_65536", double(last - close_at), 140000);
  env.final_checks();
}

// Full-size rebuild target
void test_rebuild(Env& env) {
  start(env, 5000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 4, false};
  uint64_t strike = safe_tick(env) + 800;
  for (unsigned h = 0; h < 65536; ++h) {
    uint64_t tick = h % 16 ? strike + 4000 + env.rng() % 60000 : strike + 20 + (h / 16) % 640;
    insert_time(env, h, tick);
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  run_to_tick(env, strike);

  const unsigned victim = 1;
  strike_order(env, victim, env.book.amend(victim, far_time(env, strike + 70000)), kReadCause | kReadCur | kReadIrq);
  env.drain_errlog();
  uint64_t requested = request_rebuild(env, Clearing::kStrict);
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  uint64_t end_tick = 0, deferred = 0, last = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kSnapEnd) end_tick = env.model.timeline().max_tick_by(cycle);
  };
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (end_tick && q.key <= end_tick) {
      ++deferred;
      last = cycle;
    }
  };
  auto orders = env.book.snapshot();
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  uint64_t expected = 0;
  for (const auto& entry : orders) expected += mg::tick_of_expiry(entry.second.expiry) <= end_tick;
  env.wait_until([&] { return deferred == expected; }, 200000, format("%" PRIu64 " deferred requests", expected));
  env.metric("rebuild_cycles", double(last - requested), 300000);
  env.info(format("%zu snapshot records, %" PRIu64 " deferred requests, %" PRIu64 " overdue", orders.size(), expected,
                  env.model.overdue_sent()));
  env.final_checks();
}

void test_perf_first_request_pages(Env& env) {
  const Layout& l = layout();
  const uint64_t page = uint64_t(1) << l.page_shift, super = uint64_t(1) << l.super_shift,
                 hyper = uint64_t(1) << l.hyper_shift;
  struct Boundary {
    const char* name;
    uint64_t tick;
    uint64_t lead;
    bool busy;
  };
  // Each boundary in a page, superpage or hyperpage away from any higher one
  const Boundary boundaries[] = {
      {"first_request_page_idle", 5 * hyper + 3 * super + 10 * page, 3 * page, false},
      {"first_request_page_traffic", 5 * hyper + 3 * super + 20 * page, 3 * page, true},
      {"first_request_period1_idle", 5 * hyper + 9 * super, 3 * page, false},
      {"first_request_period1_traffic", 5 * hyper + 13 * super, 3 * page, true},
      {"first_request_period2_idle", 6 * hyper, 3 * super, false},
      {"first_request_period2_traffic", 7 * hyper, 3 * super, true},
  };
  const unsigned orders = 4000, at_boundary = 8, before = 1000, first_handle = 60000;
  // 150,000 cycles at the real rate before the boundary edge
  const uint64_t margin_ns = 250000;

  start_at(env, boundaries[0].tick - boundaries[0].lead + 5, 0);
  env.book.timing = {2, 2, false};
  RealTime real(env);
  for (const auto& b : boundaries) {
    step_to(env, b.tick - b.lead + 5);
    // The cascade of the new page waits for the drain of the last tick before it
    unsigned handle = first_handle;
    for (unsigned k = 0; k < orders; ++k) {
      uint64_t tick = k < at_boundary ? b.tick : b.tick + 1 + env.rng() % (page - 1);
      insert_time_paced(env, handle++, tick);
    }
    for (unsigned k = 0; k < before; ++k) insert_time_paced(env, handle++, b.tick - 1);
    env.wait_events_sent();
    env.run(200);
    env.drain_errlog();
    env.info(format("%s: orders of tick %" PRIu64 " filed in list %u", b.name, b.tick, list_of(env, first_handle)));

    uint64_t first = 0;
    env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (!first && q.cls == mg::kTime && q.key == uint32_t(b.tick)) first = cycle;
    };
    if (b.busy) {
      // The book's resting count takes in the measured orders
      env.mix = first_request_mix(first_handle, 4000 + orders + before);
      env.set_event_gap(2, 2);
      env.traffic(true);
    }
    uint64_t events = env.model.events_seen(), from = env.jump_time(b.tick * kNsPerTick - margin_ns);
    uint64_t edge = mg::kNever, end = env.cycle() + 400000;
    while (edge == mg::kNever || env.cycle() < edge + 400) {
      if (env.cycle() >= end) throw Fail(format("time did not reach tick %" PRIu64, b.tick));
      real.run(100);
      edge = env.model.timeline().crossing(b.tick);
    }
    env.traffic(false);
    env.on_request = nullptr;
    events = env.model.events_seen() - events;
    env.info(format("%s: %" PRIu64 " events in the %" PRIu64 " cycles from the step to the edge", b.name, events,
                    edge - from));
    if (b.busy && events * 2 < (edge - from) * 9 / 10) throw Fail("the book traffic fell below the full event rate");
    if (!first) throw Fail(format("no request for tick %" PRIu64 " within 400 cycles of its edge", b.tick));
    env.metric(b.name, double(first - edge), 40);
    env.set_time_rate(0);
    env.wait_events_sent();
    env.drain_errlog();
  }
  step_to(env, boundaries[5].tick + page + 2);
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
  strike_known(env, victim, env.book.amend(victim, day), kFrontEnd);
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
  uint64_t requested = request_rebuild(env, Clearing::kUnchecked);
  uint64_t ready = wait_rebuild_ready(env, 150000, Clearing::kReady, 0);
  send_snapshot(env, Snapshot::kAfterReplies);
  uint64_t recovered = wait_recovered(env, 400000, 0);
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
