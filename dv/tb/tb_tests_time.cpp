// Ticks, time steps, the horizon and cascades

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <vector>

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

}  // namespace tb
