// Directed tests for cover points that the other tests leave open

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <functional>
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

void start_at(Env& env, uint64_t tick, uint64_t ns_per_cycle, unsigned date = 0) {
  env.jump_time(tick * kNsPerTick + 1);
  start(env, 0, date);
  env.set_time_rate(ns_per_cycle);
}

void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
}

void sync_cur(Env& env) {
  for (int polls = 0; env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP; ++polls) {
    if (polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
    env.run(32);
  }
  env.read_cur_tick();
}

// Requests of one handle, and the cycles of its replies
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

// Faults and the rebuild

// Two flipped bits are detected by SECDED but cannot be corrected
void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

// The source field is checked too, because the stimulus decides which unit
// reads the word first.
void wait_fault(Env& env, unsigned source, uint64_t limit = 4000) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of a double-bit error", limit));
    env.run(8);
  }
  env.model.enter_fault(env.cycle());
  uint32_t info = env.read(MG_GTD_FAULT_INFO);
  if ((info & 0xFF) != 1 || ((info >> 8) & 3) != source)
    throw Fail(format("FAULT_INFO = 0x%x, expected cause 1 from source %u", info, source));
}

void request_rebuild(Env& env) {
  env.drain_errlog();
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  env.model.rebuild_request(env.apb_access_cycle());
}

void wait_rebuild_ready(Env& env, uint64_t limit = 120000) {
  uint64_t end = env.cycle() + limit;
  uint32_t status;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.REBUILD_READY not set within %" PRIu64 " cycles", limit));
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

// live is called after each record to interleave other events
void send_snapshot(Env& env, const std::function<void(size_t)>& live = nullptr) {
  env.send(Event::raw(mg::kSnapBegin));
  auto orders = env.book.snapshot();
  for (size_t i = 0; i < orders.size(); ++i) {
    env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
    if (live) live(i);
  }
  env.send(Event::raw(mg::kSnapEnd));
}

}  // namespace

// Time steps inside one page, forward by more than a tick and backward
void test_cover_page_steps(Env& env) {
  start_at(env, 40 * 256 + 20, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  if ((cur + 100) >> 8 != cur >> 8) throw Fail(format("cur %" PRIu64 " too close to the end of its page", cur));
  for (unsigned h = 0; h < 24; ++h) insert_time(env, h, cur + 2 + 3 * h);
  env.wait_events_sent();
  env.run(100);

  env.jump_time((cur + 30) * kNsPerTick + 1);
  env.settle_time();
  env.jump_time((cur + 21) * kNsPerTick + 1);
  env.settle_time();
  for (uint64_t tick = cur + 24; tick <= cur + 80; tick += 4) {
    env.jump_time(tick * kNsPerTick + 1);
    env.run(40);
  }
  env.settle_time();
  env.final_checks();
}

// Every tag outstanding, with the replies far behind the requests
void test_cover_window_full(Env& env) {
  start(env, 5000);
  const unsigned window = unsigned(env.model.params().window);
  env.book.timing = {800, 800, false};
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < window + 16; ++h) insert_time(env, 500 + h, tick);
  env.wait_events_sent();
  run_to_tick(env, tick);

  env.wait_until([&] { return env.outstanding() == window; }, 20000, format("%u outstanding requests", window));
  env.run(300);
  if (env.requests_sent != window)
    throw Fail(format("%" PRIu64 " requests sent with %u replies outstanding", env.requests_sent, window));
  env.wait_until([&] { return env.requests_sent == window + 16; }, 20000, "the requests behind the full window");
  env.run(2000);
  env.final_checks();
}

// An accept and a stale-reject taken in the cycle of a CANCEL of their order
void test_cover_reply_with_cancel(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned handle = 700;
  for (bool accept : {true, false, true, false}) {
    unsigned h = handle++;
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request for h=%u", h));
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
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// A double-bit error in an order of a due list, met by the emitter's POP
void test_cover_fault_emitter(Env& env) {
  start_at(env, 12 * 256 + 8, 5000);
  env.book.timing = {2, 2, false};
  sync_cur(env);
  uint64_t tick = env.model.cur_lo() + 60;
  if (tick >> 8 != 12) throw Fail(format("tick %" PRIu64 " of the due list left page 12", tick));
  for (unsigned h = 800; h < 806; ++h) insert_time(env, h, tick);
  for (unsigned h = 900; h < 920; ++h) insert_time(env, h, tick + 3000 + env.rng() % 1000);
  env.wait_events_sent();
  env.run(100);

  corrupt(env, Ram::kInfo, 803);
  run_to_tick(env, tick);
  wait_fault(env, 2, 8 * 200 * 4);
  request_rebuild(env);
  wait_rebuild_ready(env);
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  send_snapshot(env);
  wait_recovered(env);
  run_to_tick(env, tick + 20);
  env.run(500);
  env.final_checks();
}

// SNAP_BEGIN while a request is outstanding, with CLOSE and ROLL of empty
// buckets in REBUILD_READY and during the snapshot
void test_cover_snap_abandons(Env& env) {
  const unsigned today = 20;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  Watch watch;
  watch.attach(env);
  for (unsigned h = 1000; h < 1040; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
  const unsigned held = 1100;
  watch.follow(held);
  env.book.hold(held);
  insert_time(env, held, safe_tick(env) + 3);
  env.wait_until([&] { return !watch.requests.empty(); }, 20000, "the held request");
  mg::Request request = watch.requests[0].second;

  const unsigned victim = 1010;
  corrupt(env, Ram::kInfo, victim);
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env, 0);
  request_rebuild(env);
  wait_rebuild_ready(env);
  if (env.outstanding() != 1) throw Fail(format("%u requests outstanding at REBUILD_READY, expected 1", env.outstanding()));

  env.send(Event::close(5));
  env.send(Event::roll(today + 1, 5));
  env.wait_events_sent();
  env.run(50);

  env.wait_until([&] { return !env.book.replies_pending(); }, 20000, "the replies ahead of the snapshot");
  send_snapshot(env, [&](size_t i) {
    if (i == 0) {
      env.send(Event::close(6));
      env.send(Event::roll(today + 2, 6));
    }
  });
  env.wait_until([&] { return env.model.snapshot(); }, 20000, "SNAP_BEGIN");
  // SNAP_BEGIN takes effect up to the longest event latency after its last
  // beat, and only then is the tag abandoned.
  env.inject_reply(reply_word(request, true), 100);
  wait_recovered(env);
  env.run(3000);
  env.drain_errlog();
  if (env.read(MG_GTD_CNT_PROTOCOL)) throw Fail("the reply to an abandoned tag was counted as a protocol error");
  if (watch.requests.size() != 2) throw Fail(format("%zu requests for the abandoned order, expected 2", watch.requests.size()));
  if (!watch.requests[1].second.overdue) throw Fail("the abandoned order came back without the overdue bit");
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// A double-bit error met by a SNAP_ORDER. The reference model has no notion
// of a snapshot cut short, so the test stops at the new FAULT and starts over
// from reset.
void test_cover_fault_snapshot(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 2, false};
  for (unsigned h = 1200; h < 1220; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
  env.wait_events_sent();
  const unsigned first = 1205;
  corrupt(env, Ram::kInfo, first);
  env.send(env.book.cancel(first, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env, 0);
  request_rebuild(env);
  wait_rebuild_ready(env);
  uint32_t uncorrectable = env.read(MG_GTD_CNT_UNCORRECTABLE);

  // The clear pass wrote a free word here, which the record's LINK reads
  auto orders = env.book.snapshot();
  unsigned victim = orders[0].first;
  corrupt(env, Ram::kInfo, victim);
  env.send(Event::raw(mg::kSnapBegin));
  env.send(env.book.snapshot_record(victim, orders[0].second));
  env.wait_events_sent();
  env.run(200);
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_FAULT))
    throw Fail(format("STATUS = 0x%x after a double-bit error in the snapshot, expected FAULT", status));
  if (env.read(MG_GTD_CNT_UNCORRECTABLE) != uncorrectable + 1) throw Fail("the double-bit error was not counted");

  // A second rebuild starts from this FAULT
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t end = env.cycle() + 120000;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (env.cycle() >= end) throw Fail("STATUS.REBUILD_READY not set after the second REBUILD_REQ");
    env.run(8);
  }

  env.reset_dut();
  env.faults_injected = false;
  env.wait_ready();
  env.enable();
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < 8; ++h) insert_time(env, h, tick + h);
  run_to_tick(env, tick + 12);
  env.run(200);
  env.final_checks();
}

// A forward step of the whole horizon, followed only into its catch-up. The
// full catch-up is the horizon_empty test, which takes far longer than the
// coverage run can give it, so we start over from reset.
void test_cover_horizon_step(Env& env) {
  start_at(env, 5000000, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  uint64_t target = cur + env.model.params().horizon() + 5;
  uint64_t at = env.jump_time(target * kNsPerTick + 1);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO), hi = env.read(MG_GTD_NOW_TICK_HI);
  if (((hi & 0xFFF) << 32 | lo) != target)
    throw Fail(format("NOW_TICK %" PRIu64 " 70 cycles after a step to %" PRIu64, (hi & 0xFFF) << 32 | lo, target));
  env.run(2000);
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP)) throw Fail("CATCHING_UP clear after a step of the horizon");

  env.reset_dut();
  env.wait_ready();
  env.enable();
  env.set_time_rate(5000);
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < 8; ++h) insert_time(env, h, tick + h);
  run_to_tick(env, tick + 12);
  env.run(200);
  env.final_checks();
}

// Orders more than a hyperpage ahead of cur sit on a level 3 list, which the
// tick engine checks out when cur reaches their hyperpage
void test_cover_cascade_l3(Env& env) {
  const uint64_t hyper = 1ull << 20;
  start_at(env, 3 * hyper + 50, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, cur + hyper + 2000 + env.rng() % 3000);
  env.wait_events_sent();
  env.run(200);
  env.jump_time((cur + hyper + 6000) * kNsPerTick + 1);
  env.settle_time();
  sync_cur(env);
  env.final_checks();
}

}  // namespace tb
