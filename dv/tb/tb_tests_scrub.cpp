// The scrubber, with faults planted straight into the RAM words

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <vector>

#include "tb_root.h"
#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

uint32_t scrub_lists(Env& env) { return env.read(MG_GTD_CNT_SCRUB_LISTS); }

void scrub(Env& env, bool on, unsigned interval) {
  env.write(MG_GTD_SCRUB_INTERVAL, interval);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | (on ? MG_GTD_CTRL_SCRUB_EN : 0));
}

// Two rounds at the bound of the specification, a step every interval cycles
uint64_t scrub_limit(unsigned interval, uint64_t rounds = 2) {
  return rounds * layout().scrub_round_steps() * std::max(interval, 1u) + 20000;
}

void wait_scrub_lists(Env& env, uint32_t target, uint64_t limit, const char* what) {
  uint64_t end = env.cycle() + limit;
  uint32_t count;
  while ((count = scrub_lists(env)) < target) {
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) throw Fail(format("FAULT while waiting for %s", what));
    if (env.cycle() >= end)
      throw Fail(format("CNT_SCRUB_LISTS = %u after %" PRIu64 " cycles waiting for %s (%u)", count, limit, what, target));
    env.run(500);
  }
}

// Some list is counted long before a round ends, unless the walk stopped at a fault
void wait_scrub_running(Env& env, unsigned interval) {
  uint64_t limit = 5000 * std::max(interval, 1u) + 20000, end = env.cycle() + limit;
  while (!scrub_lists(env) && !(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("CNT_SCRUB_LISTS = 0 %" PRIu64 " cycles after SCRUB_EN was set", limit));
    env.run(200);
  }
}

// FAULT raised by the audit unit (source 3) with the given cause
uint64_t wait_audit_fault(Env& env, unsigned cause, uint64_t limit, const char* what) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of %s", limit, what));
    env.run(30);
  }
  uint64_t seen = env.cycle();
  env.model.enter_fault(seen);
  env.read_cur_tick();
  uint32_t info = env.read(MG_GTD_FAULT_INFO);
  if (info != (cause | 3u << 8))
    throw Fail(format("FAULT_INFO = 0x%x after %s, expected cause %u source 3 (0x%x)", info, what, cause, cause | 3u << 8));
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  bool mismatch = irq & MG_GTD_IRQ_SCRUB_MISMATCH;
  if (!(irq & MG_GTD_IRQ_FAULT) || mismatch != (cause == 2))
    throw Fail(format("IRQ_STATUS = 0x%x after %s", irq, what));
  uint32_t count = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (count != (cause == 2 ? 1u : 0u)) throw Fail(format("CNT_SCRUB_MISMATCH = %u after %s", count, what));
  env.info(format("FAULT cause %u seen at cycle %" PRIu64 " after %s", cause, seen, what));
  return seen;
}

// Rebuild as software and the book run it, with a look at the block once
// clearing is done and again before SNAP_END
void rebuild_and_look(Env& env, uint32_t ctrl, const std::function<void()>& look = nullptr) {
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked, ctrl);
  wait_rebuild_ready(env, 200000, Clearing::kUnchecked, 8);
  if (look) look();
  wait_answered(env, Port::kEmpty, 20000);
  env.send(Event::raw(mg::kSnapBegin));
  for (const auto& order : env.book.snapshot()) {
    env.send(env.book.snapshot_record(order.first, order.second));
    if (env.events_queued() > 64) env.run(64);
  }
  if (look) {
    env.wait_events_sent(400000);
    env.run(200);
    look();
  }
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env, 400000, 8);
}

constexpr unsigned kDayBucket = 1;

struct Resting {
  std::vector<std::pair<uint64_t, unsigned>> timed;
  std::vector<unsigned> day;
  uint64_t last_tick = 0;
};

// TIME orders in cur's page and in a later page, DAY orders in one bucket and
// GTD orders of one date, with time_ns frozen so that nothing moves
Resting fill(Env& env) {
  const Layout& l = layout();
  sync_cur(env, 0);
  uint64_t cur = env.model.cur_lo();
  uint64_t later = ((cur >> l.page_shift) + 2) << l.page_shift;
  Resting r;
  unsigned handle = 100;
  for (unsigned k = 0; k < 40; ++k) r.timed.push_back({cur + 2 + env.rng() % 40, handle++});
  for (unsigned k = 0; k < 300; ++k) r.timed.push_back({later + env.rng() % (1u << l.page_shift), handle++});
  for (const auto& t : r.timed) {
    insert_time_paced(env, t.second, t.first);
    r.last_tick = std::max(r.last_tick, t.first);
  }
  for (unsigned k = 0; k < 200; ++k) {
    env.send(env.book.insert_day(handle, kDayBucket, env.cycle()));
    r.day.push_back(handle++);
  }
  for (unsigned k = 0; k < 40; ++k) env.send(env.book.insert_gtd(handle++, env.model.date() + 3, env.cycle()));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();
  return r;
}

// Expires every TIME order, closes the DAY bucket, and checks that the
// requests come in (tick, insertion) order and then in insertion order
void release(Env& env, const Resting& r) {
  std::vector<unsigned> seen;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { seen.push_back(q.handle); };
  step_to(env, r.last_tick + 2);
  env.send(Event::close(kDayBucket));
  env.quiesce();
  env.on_request = nullptr;
  auto timed = r.timed;
  std::stable_sort(timed.begin(), timed.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  std::vector<unsigned> expected;
  for (const auto& t : timed) expected.push_back(t.second);
  expected.insert(expected.end(), r.day.begin(), r.day.end());
  if (seen != expected) {
    size_t at = 0;
    while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
    throw Fail(format("request %zu of %zu is h=%d, insertion order gives h=%d", at, expected.size(),
                      at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
  }
}

const uint32_t kScrubIrqs = MG_GTD_IRQ_FAULT | MG_GTD_IRQ_CORRECTED | MG_GTD_IRQ_SCRUB_MISMATCH;

// Count one above the walked length, rewritten as a valid codeword
unsigned plant_count(Env& env, unsigned handle) {
  const Layout& l = layout();
  unsigned list = list_of(env, handle);
  uint64_t entry = clean_data(env, Ram::kSlots, list);
  uint64_t count = field(entry, l.count_lsb, l.count_w);
  write_data(env, Ram::kSlots, list, with_field(entry, l.count_lsb, l.count_w, count + 1));
  env.info(format("list %u count %" PRIu64 " rewritten as %" PRIu64, list, count, count + 1));
  return list;
}

// The third node's prev names the head instead of the second node
unsigned plant_back_pointer(Env& env, unsigned handle) {
  unsigned list = list_of(env, handle);
  std::vector<unsigned> nodes = walk(env, list);
  if (nodes.size() < 4) throw Fail(format("list %u holds %zu nodes, too few to plant a back pointer", list, nodes.size()));
  if (clean_data(env, Ram::kPrev, nodes[2]) != nodes[1])
    throw Fail(format("h=%u has prev %" PRIu64 " before the test plants anything, its predecessor is h=%u", nodes[2],
                      clean_data(env, Ram::kPrev, nodes[2]), nodes[1]));
  write_data(env, Ram::kPrev, nodes[2], nodes[0]);
  env.info(format("list %u: prev of h=%u rewritten from h=%u to h=%u", list, nodes[2], nodes[1], nodes[0]));
  return list;
}

void scrub_mismatch_test(Env& env, bool count) {
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  Resting r = fill(env);
  if (count)
    plant_count(env, r.timed.back().second);
  else
    plant_back_pointer(env, r.day.front());
  const unsigned interval = 8;
  scrub(env, true, interval);
  wait_scrub_running(env, interval);
  wait_audit_fault(env, 2, scrub_limit(interval), count ? "a planted count mismatch" : "a planted back pointer");
  if (env.read(MG_GTD_CNT_UNCORRECTABLE) || env.read(MG_GTD_CNT_CORRECTED))
    throw Fail("a planted mismatch with valid codewords was counted as a bit error");
  rebuild_and_look(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  release(env, r);
  uint32_t mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches != 1) throw Fail(format("CNT_SCRUB_MISMATCH = %u after the rebuild, expected 1", mismatches));
  // The final checks expect no mismatch, so the counters restart here
  env.clear_counters();
  env.final_checks();
}

}  // namespace

void test_scrub_count(Env& env) { scrub_mismatch_test(env, true); }

void test_scrub_back_pointer(Env& env) { scrub_mismatch_test(env, false); }

// Single-bit errors in words that a walk reads, planted with the scrubber off
void test_scrub_correct(Env& env) {
  const Layout& l = layout();
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  Resting r = fill(env);
  struct Planted {
    Ram ram;
    unsigned addr;
    uint64_t data;
  };
  std::vector<Planted> planted;
  auto flip = [&](Ram ram, unsigned addr) {
    for (const auto& p : planted)
      if (p.ram == ram && p.addr == addr) return;
    uint64_t data = clean_data(env, ram, addr);
    unsigned bit = unsigned(env.rng() % l.code_width(ram));
    ram_write(env, ram, addr, ram_read(env, ram, addr) ^ 1ull << bit);
    planted.push_back({ram, addr, data});
  };
  std::vector<unsigned> timed = walk(env, list_of(env, r.timed.back().second));
  std::vector<unsigned> day = walk(env, list_of(env, r.day.front()));
  if (timed.size() < 10 || day.size() < 10) throw Fail("lists too short to plant single-bit errors");
  for (unsigned k = 0; k < 4; ++k) flip(Ram::kInfo, timed[1 + env.rng() % (timed.size() - 1)]);
  for (unsigned k = 0; k < 3; ++k) flip(Ram::kNext, day[env.rng() % (day.size() - 1)]);
  for (unsigned k = 0; k < 3; ++k) flip(Ram::kPrev, day[1 + env.rng() % (day.size() - 1)]);
  flip(Ram::kSlots, list_of(env, timed.front()));
  flip(Ram::kSlots, list_of(env, day.front()));
  env.errors_injected = true;

  const unsigned interval = 8;
  scrub(env, true, interval);
  wait_scrub_running(env, interval);
  wait_scrub_lists(env, 2 * l.list_count, scrub_limit(interval, 3), "two rounds over every list");
  for (const auto& p : planted) {
    uint64_t word = ram_read(env, p.ram, p.addr);
    if (!is_codeword(p.ram, word))
      throw Fail(format("%s word %u = 0x%" PRIx64 " still holds its single-bit error after two rounds", ram_name(p.ram),
                        p.addr, word));
    uint64_t data = word & mask(l.data_width(p.ram));
    bool same = data == p.data;
    // An info or entry word may hold bits of the walk itself, so only the
    // fields we know must come back
    if (p.ram == Ram::kInfo) {
      same = true;
      for (auto f : {std::make_pair(l.state_lsb, l.state_w), std::make_pair(l.list_lsb, l.list_w),
                     std::make_pair(l.gen_lsb, l.gen_w), std::make_pair(l.class_lsb, l.class_w),
                     std::make_pair(l.key_lsb, l.key_w)})
        same = same && field(data, f.first, f.second) == field(p.data, f.first, f.second);
    } else if (p.ram == Ram::kSlots) {
      same = field(data, l.head_lsb, l.node_aw) == field(p.data, l.head_lsb, l.node_aw) &&
             field(data, l.tail_lsb, l.node_aw) == field(p.data, l.tail_lsb, l.node_aw) &&
             field(data, l.count_lsb, l.count_w) == field(p.data, l.count_lsb, l.count_w);
    }
    if (!same)
      throw Fail(format("%s word %u corrected to data 0x%" PRIx64 ", it held 0x%" PRIx64, ram_name(p.ram), p.addr, data,
                        p.data));
  }
  uint32_t corrected = env.read(MG_GTD_CNT_CORRECTED);
  if (corrected != planted.size())
    throw Fail(format("CNT_CORRECTED = %u after %zu single-bit errors found by the scrubber", corrected, planted.size()));
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_CORRECTED) || (irq & (MG_GTD_IRQ_FAULT | MG_GTD_IRQ_SCRUB_MISMATCH)))
    throw Fail(format("IRQ_STATUS = 0x%x after corrections by the scrubber", irq));
  env.info(format("%zu single-bit errors corrected in place", planted.size()));
  release(env, r);
  env.final_checks();
}

// A double-bit error found by a walk is a fault of the audit unit
void test_scrub_double(Env& env) {
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  Resting r = fill(env);
  std::vector<unsigned> day = walk(env, list_of(env, r.day.front()));
  unsigned victim = day[day.size() / 2];
  ram_write(env, Ram::kNext, victim, ram_read(env, Ram::kNext, victim) ^ 0x5);
  env.errors_injected = env.faults_injected = true;
  const unsigned interval = 8;
  scrub(env, true, interval);
  wait_scrub_running(env, interval);
  wait_audit_fault(env, 1, scrub_limit(interval), "a double-bit error in a next word");
  if (!env.read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE = 0 after the scrubber met a double-bit error");
  rebuild_and_look(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  release(env, r);
  env.final_checks();
}

// Scrubbing beside full-rate traffic with drains, cascades and a time step
void test_scrub_traffic(Env& env) {
  start(env, 4000);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  TrafficMix mix = order_mix();
  mix.ahead_max = 1200;
  mix.resting_target = 1500;
  env.mix = mix;
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.5);
  env.set_event_gap(2, 2);
  uint32_t before = 0;
  for (unsigned interval : {0u, 3u, 0u, 20u}) {
    scrub(env, true, interval);
    env.traffic(true);
    for (int chunk = 0; chunk < 200; ++chunk) {
      env.run(500);
      env.drain_errlog();
      if (chunk % 20 == 0 && (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT))
        throw Fail(format("FAULT under traffic, FAULT_INFO = 0x%x", env.read(MG_GTD_FAULT_INFO)));
    }
    uint32_t after = scrub_lists(env);
    env.info(format("SCRUB_INTERVAL %u: %u lists checked in 100,000 cycles", interval, after - before));
    if (after <= before) throw Fail(format("CNT_SCRUB_LISTS stays at %u under traffic with SCRUB_INTERVAL %u", after, interval));
    before = after;
    if (interval == 3) {
      // A forward step across a superpage, so cascades run at the block's own pace
      env.traffic(false);
      env.wait_events_sent();
      uint64_t cur = env.model.cur_hi(env.committed_cycle());
      uint64_t super = uint64_t(1) << layout().super_shift;
      uint64_t at = env.jump_time(((cur / super + 1) * super + 40) * kNsPerTick);
      env.run(at - env.cycle());
    }
  }
  env.traffic(false);
  env.final_checks();
}

// A long DAY list with a steady trickle of cancels, fills and inserts, each
// of which would restart a walk that starts over on every change
void test_scrub_long_list(Env& env) {
  const Layout& l = layout();
  const unsigned orders = 30000, interval = 16, churn = 400, bucket = 0;
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  env.set_event_gap(2, 2);
  std::vector<unsigned> resting;
  for (unsigned h = 0; h < orders; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    resting.push_back(h);
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  env.run(200);
  env.drain_errlog();
  unsigned list = list_of(env, 0);
  auto stored_count = [&] { return field(clean_data(env, Ram::kSlots, list), l.count_lsb, l.count_w); };
  if (stored_count() != orders)
    throw Fail(format("list %u holds %" PRIu64 " orders after %u inserts", list, stored_count(), orders));

  // One cancel or fill and one insert every churn cycles
  unsigned fresh = orders;
  uint64_t changes = 0, next_change = 0;
  auto change = [&] {
    size_t pick = env.rng() % resting.size();
    unsigned victim = resting[pick];
    resting[pick] = resting.back();
    resting.pop_back();
    env.send(env.book.cancel(victim, env.rng() % 2, env.cycle()));
    env.send(env.book.insert_day(fresh, bucket, env.cycle()));
    resting.push_back(fresh++);
    next_change = env.cycle() + churn;
    if (++changes % 30 == 0) env.drain_errlog();
  };

  scrub(env, true, interval);
  uint64_t bound = l.scrub_round_steps() * interval;
  uint64_t round_start = env.cycle(), worst = 0;
  wait_scrub_running(env, interval);
  for (unsigned round = 1; round <= 2; ++round) {
    uint32_t target = round * l.list_count, done;
    while ((done = scrub_lists(env)) < target) {
      if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)
        throw Fail(format("FAULT in round %u of the long list, FAULT_INFO = 0x%x", round, env.read(MG_GTD_FAULT_INFO)));
      if (env.cycle() - round_start > bound)
        throw Fail(format("round %u unfinished after %" PRIu64 " cycles (%u of %u lists), the bound is %" PRIu64
                          " steps of %u cycles",
                          round, env.cycle() - round_start, done - (round - 1) * l.list_count, l.list_count,
                          l.scrub_round_steps(), interval));
      while (env.cycle() < next_change) env.run(std::min<uint64_t>(100, next_change - env.cycle()));
      change();
    }
    uint64_t took = env.cycle() - round_start;
    worst = std::max(worst, took);
    env.info(format("round %u over %u lists and a %u-order list took %" PRIu64 " cycles, %" PRIu64
                    " changes to the list so far",
                    round, l.list_count, orders, took, changes));
    round_start = env.cycle();
  }
  env.metric("scrub_round_cycles", double(worst), double(bound));

  // A count planted under the same trickle must be found within a round.
  // We plant it halfway between changes and check that no entry write of a
  // change or of the walk itself overwrote it.
  for (int tries = 0;; ++tries) {
    if (tries == 5) throw Fail("the planted count was overwritten five times");
    env.run(churn / 2);
    if (stored_count() != resting.size())
      throw Fail(format("list %u counts %" PRIu64 " orders, the book rests %zu", list, stored_count(), resting.size()));
    write_data(env, Ram::kSlots, list,
               with_field(clean_data(env, Ram::kSlots, list), l.count_lsb, l.count_w, resting.size() + 1));
    env.run(50);
    bool held = stored_count() == resting.size() + 1;
    if (next_change > env.cycle()) env.run(next_change - env.cycle());
    change();
    if (held) break;
  }
  uint64_t planted = env.cycle();
  env.info(format("count of list %u planted one above its length at cycle %" PRIu64, list, planted));

  // STATUS is polled every 16 cycles, so every change the block rejected in
  // FAULT is recent enough for the model to leave open
  for (;;) {
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) break;
    if (env.cycle() - planted > 2 * bound)
      throw Fail(format("planted count of the long list not found in %" PRIu64 " cycles", env.cycle() - planted));
    if (env.cycle() >= next_change) change();
    env.run(16);
  }
  wait_audit_fault(env, 2, 100, "a count planted in the long list");
  env.info(format("found %" PRIu64 " cycles after the plant", env.cycle() - planted));
  rebuild_and_look(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  env.clear_counters();
  env.final_checks();
}

// SCRUB_EN clear stops the scrubber, and so does FAULT until SNAP_END
void test_scrub_stop(Env& env) {
  const Layout& l = layout();
  const unsigned interval = 4;
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  Resting r = fill(env);
  scrub(env, true, interval);
  wait_scrub_running(env, interval);
  wait_scrub_lists(env, l.list_count + 50, scrub_limit(interval), "a round with SCRUB_EN set");

  scrub(env, false, interval);
  env.run(500);
  uint32_t stopped = scrub_lists(env);
  env.run(60000);
  uint32_t later = scrub_lists(env);
  if (later != stopped) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u with SCRUB_EN clear", stopped, later));
  plant_count(env, r.timed.back().second);
  env.run(60000);
  if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) throw Fail("a mismatch was found with SCRUB_EN clear");

  scrub(env, true, interval);
  wait_audit_fault(env, 2, scrub_limit(interval), "SCRUB_EN set again over a planted count mismatch");
  uint32_t held = scrub_lists(env);
  plant_back_pointer(env, r.day.front());
  env.run(60000);
  uint32_t in_fault = scrub_lists(env);
  if (in_fault != held) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u in FAULT", held, in_fault));
  uint32_t mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  uint32_t info = env.read(MG_GTD_FAULT_INFO);
  if (mismatches != 1 || info != (2u | 3u << 8))
    throw Fail(format("CNT_SCRUB_MISMATCH = %u and FAULT_INFO = 0x%x after a second plant in FAULT", mismatches, info));

  rebuild_and_look(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN, [&] {
    uint32_t now = scrub_lists(env);
    if (now != held) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u during the rebuild", held, now));
  });
  uint32_t resumed = scrub_lists(env);
  wait_scrub_lists(env, resumed + l.list_count, scrub_limit(interval), "a round after SNAP_END");
  release(env, r);
  mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches != 1) throw Fail(format("CNT_SCRUB_MISMATCH = %u after the rebuild, expected 1", mismatches));
  env.clear_counters();
  env.final_checks();
}

}  // namespace tb
