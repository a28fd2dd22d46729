// Ticks, time steps, the horizon and cascades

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

void step_test(Env& env, uint64_t slot, const char* name) {
  uint64_t start_tick = 7 * slot * 4 - 10;
  start_at(env, start_tick, 0);
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  uint64_t span = 2 * slot + 100;
  for (unsigned h = 0; h < 400; ++h) insert_time(env, h, cur + 1 + env.rng() % span);
  for (unsigned h = 400; h < 420; ++h) insert_time(env, h, cur + 1 + (h - 400) * slot / 8);
  env.wait_events_sent();
  env.run(200);
  uint64_t at = env.jump_time((cur + span) * kNsPerTick);
  env.settle_time();
  env.final_checks();
  env.info(format("%s stepped %" PRIu64 " ticks at cycle %" PRIu64, name, span, at));
}

void horizon_test(Env& env, bool sparse) {
  start_at(env, 5000000, 0);
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  RequestLog log;
  log.attach(env);
  unsigned orders = sparse ? 300 : 0;
  for (unsigned h = 0; h < orders; ++h) insert_time(env, h, cur + 1 + env.rng() % (kHorizon - 1));
  if (sparse) insert_time(env, orders, cur + kHorizon - 1);
  env.wait_events_sent();
  env.run(200);
  uint64_t at = env.jump_time((cur + kHorizon) * kNsPerTick);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO), hi = env.read(MG_GTD_NOW_TICK_HI);
  if (((hi & Env::kTickHighMask) << 32 | lo) != cur + kHorizon)
    throw Fail(format("NOW_TICK %" PRIu64 " 70 cycles after a step to %" PRIu64, (hi & Env::kTickHighMask) << 32 | lo, cur + kHorizon));
  uint64_t done = 0;
  for (;;) {
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & MG_GTD_STATUS_CATCHING_UP)) {
      done = env.cycle();
      break;
    }
    env.run(62);
  }
  env.info(format("catch-up over the horizon, %s wheel: %" PRIu64 " cycles", sparse ? "sparse" : "empty", done - at));
  env.final_checks();
  if (log.seen.size() != orders + (sparse ? 1 : 0)) throw Fail(format("%zu requests after the step", log.seen.size()));
}

}  // namespace

void test_step_l1(Env& env) { step_test(env, 256, "level-1"); }

void test_step_l2(Env& env) { step_test(env, 16384, "level-2"); }

void test_horizon_empty(Env& env) { horizon_test(env, false); }

void test_horizon_sparse(Env& env) { horizon_test(env, true); }

void test_backward(Env& env) {
  start(env, 5000);
  uint64_t base = safe_tick(env) + 2;
  for (unsigned h = 0; h < 30; ++h) insert_time(env, h, base + h);
  run_to_tick(env, base + 40);
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  uint64_t back = cur - 1000;
  uint64_t at = env.jump_time(back * kNsPerTick + 5);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO);
  if (lo != uint32_t(back)) throw Fail(format("NOW_TICK_LO %" PRIu64 " after the backward step to %" PRIu64, lo, back));
  uint64_t still = env.read_cur_tick();
  if (still != cur) throw Fail(format("CUR_TICK moved from %" PRIu64 " to %" PRIu64 " on a backward step", cur, still));
  if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP) throw Fail("CATCHING_UP set after a backward step");
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, back + 1 + (h - 100) * 99);
  insert_time(env, 110, cur);
  for (unsigned h = 111; h < 120; ++h) insert_time(env, h, cur + 1 + (h - 111) * 3);
  env.wait_events_sent();
  env.set_time_rate(50000);
  run_to_tick(env, cur + 40);
  env.final_checks();
}

void test_near_cur(Env& env) {
  start(env, 5000);
  unsigned handle = 5000;
  for (int offset = -120; offset <= 120; offset += 6) {
    uint64_t tick = safe_tick(env) + 2;
    uint64_t edge;
    while ((edge = env.model.timeline().crossing(tick)) == mg::kNever) env.run(20);
    uint64_t at = uint64_t(int64_t(edge) + offset - 2);
    if (at > env.cycle()) env.run(at - env.cycle());
    insert_time(env, handle++, tick);
    insert_time(env, handle++, tick + 1);
    env.wait_events_sent();
    env.run(300);
    if (offset % 30 == 0) env.drain_errlog();
  }
  env.final_checks();
}

// Time steps inside one page, forward by more than a tick and backward
void test_cover_page_steps(Env& env) {
  start_at(env, 40 * 256 + 20, 0);
  sync_cur(env, 0);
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

// A forward step of the whole horizon, followed only into its catch-up. The
// full catch-up is the horizon_empty test, which takes far longer than the
// coverage run can give it, so we start over from reset.
void test_cover_horizon_step(Env& env) {
  start_at(env, 5000000, 0);
  sync_cur(env, 0);
  uint64_t cur = env.model.cur_lo();
  uint64_t target = cur + env.model.params().horizon() + 5;
  uint64_t at = env.jump_time(target * kNsPerTick + 1);
  env.run(at - env.cycle() + 70);
  uint64_t lo = env.read(MG_GTD_NOW_TICK_LO), hi = env.read(MG_GTD_NOW_TICK_HI);
  if (((hi & Env::kTickHighMask) << 32 | lo) != target)
    throw Fail(format("NOW_TICK %" PRIu64 " 70 cycles after a step to %" PRIu64, (hi & Env::kTickHighMask) << 32 | lo, target));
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

// Orders filed in level 1 reach level 0 by a cascade as cur nears their
// slot, and each must be requested on its tick.
void test_level1_orders(Env& env) {
  start(env, 0);
  uint64_t cur = env.read_cur_tick();
  const unsigned count = 20;
  for (unsigned h = 0; h < count; ++h) insert_time(env, 300 + h, cur + 300 + h);
  env.wait_events_sent();
  env.run(200);
  unsigned seen = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { seen += q.handle >= 300 && q.handle < 300 + count; };
  env.set_time_rate(100000);
  run_to_tick(env, cur + 300 + count + 2);
  env.wait_until([&] { return seen == count; }, 20000, "the requests of the level 1 orders");
  env.on_request = nullptr;
  env.final_checks();
}

void test_amend_cascade(Env& env) {
  const uint64_t hyper = 1ull << 20;
  uint64_t boundary = 3 * hyper;
  start_at(env, boundary - 400, 10000);
  std::vector<unsigned> far;
  for (unsigned h = 0; h < 1500; ++h) {
    insert_time(env, h, boundary + 1000 + env.rng() % 30000);
    far.push_back(h);
  }
  for (unsigned h = 1500; h < 1550; ++h) insert_time(env, h, boundary + 1 + env.rng() % 200);
  env.wait_events_sent();
  uint64_t edge = env.model.timeline().crossing(boundary);
  while (edge == mg::kNever) {
    env.run(100);
    edge = env.model.timeline().crossing(boundary);
  }
  if (edge + 20 > env.cycle()) env.run(edge + 20 - env.cycle());
  std::shuffle(far.begin(), far.end(), env.rng);
  for (unsigned i = 0; i < 100; ++i) {
    BookOrder order;
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, safe_tick(env) + 3 + env.rng() % 20);
    env.send(env.book.amend(far[i], order));
  }
  env.wait_events_sent();
  run_to_tick(env, boundary + 300);
  env.set_time_rate(0);
  env.jump_time((boundary + 32000) * kNsPerTick);
  env.settle_time();
  env.final_checks();
}

// Orders more than a hyperpage ahead of cur sit on a level 3 list, which the
// tick engine checks out when cur reaches their hyperpage
void test_cover_cascade_l3(Env& env) {
  const uint64_t hyper = 1ull << 20;
  start_at(env, 3 * hyper + 50, 0);
  sync_cur(env, 0);
  uint64_t cur = env.model.cur_lo();
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, cur + hyper + 2000 + env.rng() % 3000);
  env.wait_events_sent();
  env.run(200);
  env.jump_time((cur + hyper + 6000) * kNsPerTick + 1);
  env.settle_time();
  sync_cur(env, 0);
  env.final_checks();
}

void test_page_end_drain(Env& env) {
  struct Round {
    Grant grant;
    double probability;
    ReplyTiming timing;
    unsigned count;
  };
  const Round rounds[] = {{Grant::kHalf, 0.5, {56, 56, false}, 120}, {Grant::kRandom, 0.25, {20, 56, true}, 80},
                          {Grant::kRandom, 0.5, {1, 56, true}, 160}};
  uint64_t page = 4000;
  start_at(env, page * 256 - 200, 0);
  sync_cur(env, 32);
  unsigned handle = 0;
  for (const auto& r : rounds) {
    uint64_t end = page * 256 - 1;
    for (unsigned k = 0; k < r.count; ++k) insert_time(env, handle++, end);
    for (unsigned k = 0; k < 6; ++k) insert_time(env, handle++, page * 256 + 255);
    for (uint64_t t = 0; t < 4; ++t)
      for (unsigned k = 0; k < 3; ++k) insert_time(env, handle++, page * 256 + t);
    env.wait_events_sent();
    env.run(200);
    env.set_grant(r.grant, r.probability);
    env.book.timing = r.timing;
    // 20 cycles a tick, so the drain of slot 255 overlaps the next page's cascade
    env.set_time_rate(50000);
    run_to_tick(env, page * 256 + 260);
    env.set_time_rate(0);
    env.set_grant(Grant::kAlways);
    env.quiesce();
    page += 3;
    uint64_t next = page * 256 - 200;
    uint64_t at = env.jump_time(next * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
    sync_cur(env, 32);
  }
  env.final_checks();
  env.info(format("%" PRIu64 " requests around three page ends", env.requests_sent));
}

void test_skip_insert(Env& env) {
  start_at(env, 2000000 + 37, 0);
  sync_cur(env, 32);
  unsigned handle = 0;

  // Inserts a few ticks ahead of cur while a forward step is taking effect
  for (int round = 0; round < 6; ++round) {
    uint64_t cur = env.model.cur_lo();
    insert_time(env, handle++, cur + 3000 + round * 7);
    env.wait_events_sent();
    env.run(100);
    uint64_t at = env.jump_time((cur + 600 + round * 50) * kNsPerTick + 1);
    uint64_t lead = 140 - round * 20;
    if (at > env.cycle() + lead) env.run(at - env.cycle() - lead);
    for (unsigned k = 0; k < 10; ++k) insert_time(env, handle++, cur + 2 + k * 3 + round);
    insert_time(env, handle++, cur + 255);
    insert_time(env, handle++, cur + 257);
    env.wait_events_sent();
    env.run(lead + 400);
    sync_cur(env, 32);
    env.drain_errlog();
    env.set_time_rate(0);
    env.jump_time((env.model.cur_lo() + 3100) * kNsPerTick + 1);
    env.settle_time();
    sync_cur(env, 32);
    env.drain_errlog();
  }

  // Inserts into the next page's empty level-1 slot as cur nears the page end
  env.set_time_rate(20000);
  for (int offset = -200; offset <= 40; offset += 12) {
    uint64_t cur = env.model.cur_hi(env.committed_cycle());
    uint64_t boundary = (cur / 256 + 1) * 256;
    if (boundary - cur < 4) boundary += 256;
    uint64_t edge;
    while ((edge = env.model.timeline().crossing(boundary)) == mg::kNever) env.run(20);
    uint64_t at = uint64_t(int64_t(edge) + offset);
    if (at > env.cycle()) env.run(at - env.cycle());
    uint64_t first = std::max(boundary + 1, safe_tick(env) + 1);
    for (unsigned k = 0; k < 3; ++k) insert_time(env, handle++, first + k);
    env.wait_events_sent();
    env.run(300);
    env.drain_errlog();
  }
  run_to_tick(env, env.now_tick() + 10);
  env.final_checks();
}

namespace {

struct NodeView {
  bool linked;
  unsigned list;
  uint64_t key;
};

NodeView node_view(Env& env, unsigned handle) {
  const Layout& l = layout();
  uint64_t info = ram_read(env, Ram::kInfo, handle) & mask(l.info_w);
  return {field(info, l.state_lsb, l.state_w) == l.linked, unsigned(field(info, l.list_lsb, l.list_w)),
          field(info, l.key_lsb, l.key_w)};
}

}  // namespace

// Ticks with the upper bits in CUR_TICK_HI and NOW_TICK_HI and the TIME key
// carrying T[31:0]. Today's PTP time is near 2^40.7 ticks, far above where
// the other tests run. By seed time crosses a 2^32 boundary, where the key
// wraps to 0, or the edge of bit 31.
void test_tick_high_bits(Env& env) {
  static const uint64_t kEdges[3] = {uint64_t(0x19B) << 32, (uint64_t(0x800) << 32) + (1ull << 31),
                                     (uint64_t(0x19B) << 32) + (1ull << 31)};
  const uint64_t edge = kEdges[env.options.seed % 3];
  const uint64_t first = edge - 40;
  start_at(env, first, 0, 500);
  env.book.timing = {2, 10, true};
  RequestLog log;
  log.attach(env);

  auto expect_ticks = [&](uint64_t tick, const char* what) {
    uint32_t now_lo = env.read(MG_GTD_NOW_TICK_LO), now_hi = env.read(MG_GTD_NOW_TICK_HI);
    uint32_t cur_lo = env.read(MG_GTD_CUR_TICK_LO), cur_hi = env.read(MG_GTD_CUR_TICK_HI);
    if (now_lo != uint32_t(tick) || now_hi != uint32_t(tick >> 32) || cur_lo != uint32_t(tick) ||
        cur_hi != uint32_t(tick >> 32))
      throw Fail(format("%s: NOW_TICK %x:%08x and CUR_TICK %x:%08x, expected %" PRIx64 " in both", what, now_hi, now_lo,
                        cur_hi, cur_lo, tick));
    env.read_cur_tick();
  };
  sync_cur(env, 200);
  expect_ticks(first, "at the start");

  // Orders on both sides of the boundary
  std::vector<std::pair<uint64_t, unsigned>> timed;
  unsigned handle = 10;
  std::vector<uint64_t> ticks;
  for (int k = -3; k <= 3; ++k) ticks.insert(ticks.end(), 2, edge + k);
  std::shuffle(ticks.begin(), ticks.end(), env.rng);
  for (uint64_t tick : ticks) {
    insert_time(env, handle, tick);
    timed.push_back({tick, handle++});
  }
  const uint64_t exact[3] = {edge * kNsPerTick - 1, edge * kNsPerTick, edge * kNsPerTick + 1};
  for (uint64_t ns : exact) {
    env.send(env.book.insert_time(handle, ns, env.cycle()));
    timed.push_back({mg::tick_of_expiry(ns), handle++});
  }
  std::vector<unsigned> day;
  for (unsigned k = 0; k < 3; ++k) {
    env.send(env.book.insert_day(handle, 2, env.cycle()));
    day.push_back(handle++);
  }
  env.send(Event::close(2, edge * kNsPerTick + 500));

  // Horizon and elapsed checks at full width
  env.send(Event::time_order(mg::kInsert, 60000, 1, first * kNsPerTick));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrElapsed, "TIME insert at cur");
  env.send(Event::time_order(mg::kInsert, 60001, 1, (first + kHorizon) * kNsPerTick));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrPastHorizon, "TIME insert a horizon ahead");
  env.send(env.book.insert_time(handle++, (first + kHorizon - 1) * kNsPerTick, env.cycle()));
  expect_outcome(env, newest(env), mg::kEffect, 0, "TIME insert one tick inside the horizon");
  env.run(200);
  env.drain_errlog();
  if (!log.seen.empty()) throw Fail(format("h=%u requested before its tick", log.seen[0].second.handle));

  // Across the boundary
  env.set_time_rate(10000);
  run_to_tick(env, edge - 1);
  uint32_t hi = env.read(MG_GTD_NOW_TICK_HI);
  if (hi != uint32_t((edge - 1) >> 32)) throw Fail(format("NOW_TICK_HI = 0x%x one tick before the boundary", hi));
  run_to_tick(env, edge + 8);
  freeze_time(env);
  expect_ticks(env.now_tick(), "past the boundary");

  std::vector<unsigned> expected = close_order(timed, edge + 1, day);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    seen.push_back(q.handle);
    if (q.cls != mg::kTime) continue;
    auto it = std::find_if(timed.begin(), timed.end(), [&](const auto& t) { return t.second == q.handle; });
    if (it != timed.end() && q.key != uint32_t(it->first))
      throw Fail(format("h=%u for tick %" PRIx64 " has key 0x%08x", q.handle, it->first, q.key));
  }
  expect_sequence(seen, expected, "requests across the edge");
  env.final_checks();
}

// AMENDs and CANCELs of orders in a level 3 slot while that slot cascades,
// many to level 0. The Verilator root shows when the cascade runs and when an
// AMEND reaches its node; the requests themselves are checked by the model.
void test_amend_l3_cascade(Env& env) {
  const Layout& l = layout();
  const uint64_t page = 1ull << l.page_shift, super = 1ull << l.super_shift, hyper = 1ull << l.hyper_shift;
  uint64_t boundary = (4 + env.rng() % 4) * hyper;
  // The tick engine checks out the level 3 slot of a hyperpage when cur
  // reaches this tick. The specification leaves that open, so we use the tick
  // only to place the early AMENDs and let the slot's own orders show when the
  // cascade runs.
  uint64_t checkout = boundary - super - page - 1;
  start_at(env, checkout - page + 5, 0);
  sync_cur(env, 0);

  // Fill the level 3 slot
  const unsigned count = 3000;
  std::vector<uint64_t> ticks(count);
  for (unsigned h = 0; h < count; ++h) {
    unsigned spread = h % 8;
    if (spread == 0)
      ticks[h] = boundary + env.rng() % page;
    else if (spread == 1)
      ticks[h] = boundary + 63 * super + env.rng() % super;
    else
      ticks[h] = boundary + env.rng() % hyper;
    insert_time_paced(env, h, ticks[h]);
  }
  env.wait_events_sent();
  env.run(200);
  unsigned slot_list = list_of(env, 0);
  for (unsigned h = 1; h < count; ++h)
    if (list_of(env, h) != slot_list)
      throw Fail(format("h=%u of tick %" PRIu64 " in list %u, h=0 in list %u", h, ticks[h], list_of(env, h),
                        slot_list));

  Traffic traffic;
  traffic.attach(env);
  step_to(env, checkout - 8);
  env.set_time_rate(10000);

  struct Action {
    unsigned handle;
    bool cancel;
    bool ahead;
    uint64_t tick;
    uint64_t landed;
  };
  std::vector<Action> actions;
  std::vector<bool> used(count, false);

  // Every third order is left alone and marks the progress of the cascade
  std::vector<unsigned> markers;
  for (unsigned h = 0; h < count; h += 3) {
    markers.push_back(h);
    used[h] = true;
  }
  const size_t marker_count = markers.size();
  for (unsigned h : markers)
    if (node_view(env, h).list != slot_list)
      throw Fail(format("h=%u left list %u before tick %" PRIu64 ", ahead of the watch", h, slot_list, checkout - 8));

  // Ten events a burst, alternately on orders still in the slot and on
  // orders the cascade has moved
  auto pick = [&](bool ahead) -> int {
    unsigned from = unsigned(env.rng() % count);
    for (unsigned k = 0; k < count; ++k) {
      unsigned h = (from + k) % count;
      if (used[h]) continue;
      NodeView v = node_view(env, h);
      if (v.linked && (v.list == slot_list) == ahead) {
        used[h] = true;
        return int(h);
      }
    }
    return -1;
  };
  auto burst = [&]() {
    for (unsigned k = 0; k < 10; ++k) {
      bool ahead = k % 2 == 0;
      int h = pick(ahead);
      if (h < 0) {
        ahead = !ahead;
        h = pick(ahead);
      }
      if (h < 0) return;
      Action a{unsigned(h), false, ahead, 0, 0};
      unsigned kind = unsigned(env.rng() % 10);
      if (kind < 5)
        a.tick = safe_tick(env) + 3 + env.rng() % 60;
      else if (kind == 5)
        a.tick = boundary + env.rng() % hyper;
      else if (kind == 6)
        a.tick = boundary + 63 * super + env.rng() % super;
      else if (kind == 7)
        a.tick = boundary + hyper + env.rng() % (2 * page);
      else if (kind == 8)
        a.tick = checkout + 1 + page + env.rng() % super;
      else
        a.cancel = true;
      env.send(a.cancel ? env.book.cancel(a.handle, env.rng() % 2, env.cycle())
                        : env.book.amend(a.handle, far_time(env, a.tick)));
      actions.push_back(a);
    }
  };
  auto note_landed = [&]() {
    for (auto& a : actions) {
      if (a.cancel || a.landed) continue;
      NodeView v = node_view(env, a.handle);
      if (v.linked && v.key == (a.tick & mask(l.key_w))) a.landed = env.cycle();
    }
  };

  // Bursts before the checkout edge, then by cascade progress
  const std::vector<uint64_t> before = {40 + env.rng() % 40, 15 + env.rng() % 20, env.rng() % 12};
  const std::vector<double> marks = {0.0, 0.02, 0.1, 0.3, 0.5, 0.7, 0.85, 0.95, 0.99};
  uint64_t edge = mg::kNever, first = 0, last = 0;
  size_t lead = 0, mark = 0;
  const uint64_t limit = env.cycle() + 60000;
  while (!last) {
    if (env.cycle() >= limit) throw Fail(format("list %u did not empty within 60,000 cycles", slot_list));
    if (edge == mg::kNever) edge = env.model.timeline().crossing(checkout);
    while (edge != mg::kNever && lead < before.size() && env.cycle() + before[lead] >= edge) {
      burst();
      ++lead;
    }
    for (size_t i = 0; i < markers.size();) {
      if (node_view(env, markers[i]).list != slot_list) {
        markers[i] = markers.back();
        markers.pop_back();
      } else {
        ++i;
      }
    }
    size_t moved = marker_count - markers.size();
    if (moved && !first) first = env.cycle();
    while (first && mark < marks.size() && moved > marks[mark] * marker_count) {
      burst();
      ++mark;
    }
    if (markers.empty()) {
      last = env.cycle();
      burst();
    }
    note_landed();
    env.step();
  }
  for (uint64_t k = 0; k < 200; ++k) {
    note_landed();
    env.step();
  }

  unsigned amends = 0, during = 0, ahead = 0, early = 0;
  for (const auto& a : actions) {
    if (a.cancel) continue;
    ++amends;
    if (!a.landed) throw Fail(format("the AMEND of h=%u to tick %" PRIu64 " never reached its node", a.handle, a.tick));
    if (a.landed < first) ++early;
    if (a.landed >= first && a.landed <= last) {
      ++during;
      ahead += a.ahead;
    }
  }
  env.info(format("list %u of hyperpage %" PRIu64 ": checkout tick edge at cycle %" PRIu64
                  ", first marker moved at %" PRIu64 ", last at %" PRIu64,
                  slot_list, boundary / hyper, edge, first, last));
  env.info(format("%zu events, %u AMENDs, %u landed before the cascade, %u during it (%u on orders still in the slot)",
                  actions.size(), amends, early, during, ahead));
  if (!during) throw Fail("no AMEND reached its node while the cascade ran");

  // Past every old and new tick
  step_to(env, boundary + 2 * page);
  step_to(env, boundary + hyper / 2);
  step_to(env, boundary + hyper + 2 * page + 2);
  env.final_checks();

  std::vector<uint64_t> expected(ticks);
  std::vector<bool> cancelled(count, false);
  for (const auto& a : actions) {
    if (a.cancel)
      cancelled[a.handle] = true;
    else
      expected[a.handle] = a.tick;
  }
  for (unsigned h = 0; h < count; ++h) {
    size_t seen = traffic.count(h);
    if (cancelled[h] ? seen != 0 : seen != 1)
      throw Fail(format("h=%u requested %zu times%s", h, seen, cancelled[h] ? " after its CANCEL" : ""));
    if (!cancelled[h] && traffic.requests[h][0].second.key != uint32_t(expected[h]))
      throw Fail(format("h=%u requested with key %u, its tick is %" PRIu64, h, traffic.requests[h][0].second.key,
                        expected[h]));
  }
  detach(env);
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

}  // namespace tb
