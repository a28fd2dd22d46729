// SECDED errors, FAULT and the rebuild

#include <algorithm>
#include <cinttypes>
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

std::vector<unsigned> handles_of(const RequestLog& log, bool overdue_too = true) {
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen)
    if (overdue_too || !entry.second.overdue) seen.push_back(entry.second.handle);
  return seen;
}

void expect_date(Env& env, unsigned date) {
  uint32_t got = env.read(MG_GTD_DATE);
  if (got != date) throw Fail(format("DATE reads %u, expected %u", got, date));
}

// The stream runs from the fault until REBUILD_READY, or until the cap
void close_stream_rebuild(Env& env, unsigned gap) {
  const unsigned date = 30;
  const uint64_t cap = 100000;
  start(env, 5000, date);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 4, false};

  // 700 DAY orders in buckets 1 to 7, 100 GTD orders far ahead, TIME orders
  // of which one in 16 is due during the rebuild
  uint64_t strike = safe_tick(env) + 800;
  std::vector<unsigned> day;
  for (unsigned h = 0; h < 65536; ++h) {
    if (h < 700) {
      env.send(env.book.insert_day(h, 1 + h / 100, env.cycle()));
      day.push_back(h);
    } else if (h < 800) {
      env.send(env.book.insert_gtd(h, date + 30, env.cycle()));
    } else {
      insert_time(env, h, h % 16 ? strike + 4000 + env.rng() % 60000 : strike + 20 + (h / 16) % 640);
    }
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent(400000);
  run_to_tick(env, strike);

  // From REBUILD_REQ on, buckets 1 to 7 close once and keep their lists.
  // Then bucket 0 rolls and closes again every 3,000 cycles until the pool
  // runs out, so that session events take effect all through the clearing.
  // In between, the book sends CLOSE and ROLL that are rejected.
  SessionStream stream;
  unsigned phase = 0;
  uint64_t next_pair = 0, pairs = 0;
  bool rejected_close = true;
  stream.next = [&](Event& e) {
    unsigned tomorrow = (env.model.date() + 1) & 0xFFFF;
    if (phase < 7) {
      e = Event::close(1 + phase++);
    } else if (phase == 7) {
      e = Event::roll(tomorrow, 1);
      ++phase;
    } else if (env.model.bucket_open(0)) {
      e = Event::close(0);
      next_pair = env.cycle() + 3000;
    } else if (env.cycle() >= next_pair && env.model.expected_pool() > 0) {
      e = Event::roll(tomorrow, 0);
      ++pairs;
    } else {
      rejected_close = !rejected_close;
      e = rejected_close ? Event::close(0) : Event::roll((tomorrow + 1) & 0xFFFF, 0);
    }
    return true;
  };
  uint64_t end_tick = 0, deferred = 0, last = 0;
  std::vector<unsigned> day_seen;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    stream.taken(env, r);
    if (!r.event.framing && r.event.opcode() == mg::kSnapEnd) end_tick = env.model.timeline().max_tick_by(cycle);
  };
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (!end_tick) return;
    if (q.cls == mg::kDay) day_seen.push_back(q.handle);
    if (q.cls == mg::kDay || (q.cls == mg::kTime && q.key <= end_tick)) {
      ++deferred;
      last = cycle;
    }
  };

  const unsigned victim = 801;
  strike_order(env, victim, env.book.amend(victim, far_time(env, strike + 70000)), kReadCause | kReadCur);
  env.drain_errlog();
  env.set_event_gap(gap, gap);
  stream.begin(env);
  uint64_t requested = request_rebuild(env, Clearing::kUnchecked);
  uint64_t ready = wait_rebuild_ready(env, cap + 150000, Clearing::kReady, 8, [&] {
    if (env.cycle() >= requested + cap) stream.on = false;
  });
  stream.on = false;
  uint64_t stopped = env.cycle();
  env.wait_events_sent();
  env.run(100);
  env.set_event_gap(2, 2);
  env.info(format("%" PRIu64 " CLOSE and ROLL events at one every %u cycles, %" PRIu64 " rolls of bucket 0, REBUILD_READY %" PRIu64
                  " cycles after REBUILD_REQ, DATE %u, pool %" PRIu64,
                  stream.sent, gap, pairs, ready - requested, env.model.date(), env.model.expected_pool()));
  if (stopped >= requested + cap)
    env.info(format("the stream was stopped at the cap of %" PRIu64 " cycles before REBUILD_READY", cap));
  env.drain_errlog();

  auto orders = env.book.snapshot();
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  uint64_t expected = day.size();
  for (const auto& entry : orders)
    expected += entry.second.cls == mg::kTime && mg::tick_of_expiry(entry.second.expiry) <= end_tick;
  env.wait_until([&] { return deferred >= expected; }, 300000, format("%" PRIu64 " deferred requests", expected));
  env.metric(gap == 2 ? "rebuild_close_stream_cycles" : "rebuild_close_pause_cycles", double(last - requested), 300000);
  env.info(format("%zu snapshot records, %" PRIu64 " deferred requests, %" PRIu64 " overdue", orders.size(), expected,
                  env.model.overdue_sent()));
  expect_sequence(day_seen, day, "DAY orders of the closes kept across the rebuild");
  env.on_event = nullptr;
  env.on_request = nullptr;
  env.final_checks();
}

}  // namespace

// Flips bits in words of resting orders that have not changed for a while
void test_ecc_single(Env& env) {
  start(env, 8000);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_CORRECTED);
  TrafficMix mix = order_mix();
  mix.time = 100;
  mix.day = mix.gtd = 0;
  mix.close = mix.roll = 0;
  mix.ahead_min = 20;
  mix.ahead_max = 1500;
  env.mix = mix;
  env.book.timing = {2, 30, true};
  env.set_event_gap(2, 8);
  std::vector<unsigned> used(65536, 0);
  unsigned flips = 0;
  auto flip_idle = [&](Ram ram, unsigned addr) {
    if (used[addr] & (1u << int(ram))) return;
    uint64_t before = env.peek(ram, addr);
    env.run(8);
    if (env.peek(ram, addr) != before) return;
    env.poke(ram, addr, before ^ (1ull << (env.rng() % Env::ram_width(ram))));
    used[addr] |= 1u << int(ram);
    ++flips;
  };
  run_mix(env, 60000, [&](uint64_t chunk) {
    for (int tries = 0; tries < 40; ++tries) {
      unsigned h = unsigned(env.rng() % 2000);
      const BookOrder* order = env.book.find(h);
      if (!order || !env.model.handle_live(h) || env.model.handle_uncertain(h)) continue;
      uint64_t tick = mg::tick_of_expiry(order->expiry), now = env.now_tick();
      if (tick < now + 8) continue;
      flip_idle(Ram(chunk % 3), h);
      // Orders of the current page sit in their level 0 slot
      if (tick >> 8 == now >> 8) flip_idle(Ram::kSlots, unsigned(tick & 255));
      break;
    }
  });
  env.final_checks();
  uint32_t corrected = env.read(MG_GTD_CNT_CORRECTED);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  env.info(format("%u single-bit flips, CNT_CORRECTED %u", flips, corrected));
  if (!flips) throw Fail("no idle word found to corrupt");
  if (!corrected) throw Fail("CNT_CORRECTED is 0 after single-bit errors");
  if (!(irq & MG_GTD_IRQ_CORRECTED)) throw Fail(format("IRQ_STATUS = 0x%x without CORRECTED", irq));
}

void test_ecc_double(Env& env) {
  start(env, 5000);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_FAULT);
  uint64_t base = safe_tick(env) + 30;
  for (unsigned h = 0; h < 20; ++h) insert_time(env, h, base + h);
  env.wait_events_sent();
  env.run(200);
  const unsigned victim = 7;
  uint64_t word = env.peek(Ram::kInfo, victim);
  env.poke(Ram::kInfo, victim, word ^ 0x5);
  env.send(env.book.cancel(victim, false, env.cycle()));
  env.wait_events_sent();
  uint64_t victim_index = env.model.events_seen() - 1;
  uint64_t seen = 0, clear_at = 0;
  for (int polls = 0; polls < 50 && !seen; ++polls) {
    env.run(10);
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)
      seen = env.cycle();
    else
      clear_at = env.apb_access_cycle();
  }
  if (!seen) throw Fail("STATUS.FAULT not set after a double-bit error in a used info word");
  env.model.enter_fault(seen);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x without FAULT", irq));
  if (!env.read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE is 0 in FAULT");
  uint64_t cur = env.read_cur_tick();

  env.send(env.book.insert_time(100, expiry_in(env, base + 40), env.cycle()));
  env.send(env.book.cancel(3, false, env.cycle()));
  env.send(Event::remove(mg::kFill, 4, 1));
  env.send(Event::time_order(mg::kAmend, 5, 1, base * kNsPerTick));
  env.send(Event::close(0));
  env.send(Event::roll(1, 0));
  env.wait_events_sent();
  run_to_tick(env, base + 30);
  env.run(200);
  if (env.requests_sent) throw Fail(format("%" PRIu64 " requests in FAULT", env.requests_sent));
  uint64_t still = env.read_cur_tick();
  if (still != cur) throw Fail(format("CUR_TICK moved from %" PRIu64 " to %" PRIu64 " in FAULT", cur, still));
  env.drain_errlog();
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const mg::EventRecord& r = env.model.record(i);
    if (r.cycle <= seen) continue;
    bool session = r.event.opcode() == mg::kClose || r.event.opcode() == mg::kRoll;
    if (session && r.possible != mg::kEffect)
      throw Fail(format("ev#%" PRIu64 " %s in FAULT did not take effect", i, r.event.text().c_str()));
    if (!session && !(r.possible == mg::kRejected && r.logged))
      throw Fail(format("ev#%" PRIu64 " %s in FAULT was not logged as RECOVERING", i, r.event.text().c_str()));
  }
  expect_reg(env, MG_GTD_DATE, 1, "DATE after a ROLL in FAULT");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after a CLOSE and a ROLL in FAULT");
  mg::CounterView view = env.model.counters();
  uint32_t rejected = env.read(MG_GTD_CNT_REJECTED);
  if (!view.rejected.contains(rejected))
    throw Fail(format("CNT_REJECTED = %u in FAULT, model expects %s", rejected, view.rejected.text().c_str()));
  if (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) throw Fail("STATUS.FAULT cleared without a rebuild");

  // The event whose own operation met the error is rejected with RECOVERING
  const mg::EventRecord& cancel = env.model.record(victim_index);
  if (!cancel.logged)
    throw Fail(format("ev#%" PRIu64 " %s met the double-bit error but was not logged RECOVERING (FAULT clear at %" PRIu64 ")",
                      cancel.index, cancel.event.text().c_str(), clear_at));
}

// A double-bit error in an order of a due list, met by the emitter's POP
void test_cover_fault_emitter(Env& env) {
  start_at(env, 12 * 256 + 8, 5000);
  env.book.timing = {2, 2, false};
  sync_cur(env, 0);
  uint64_t tick = env.model.cur_lo() + 60;
  if (tick >> 8 != 12) throw Fail(format("tick %" PRIu64 " of the due list left page 12", tick));
  for (unsigned h = 800; h < 806; ++h) insert_time(env, h, tick);
  for (unsigned h = 900; h < 920; ++h) insert_time(env, h, tick + 3000 + env.rng() % 1000);
  env.wait_events_sent();
  env.run(100);

  corrupt(env, Ram::kInfo, 803);
  run_to_tick(env, tick);
  wait_fault(env, 8 * 200 * 4, kReadCause, kEmitter);
  rebuild(env, Clearing::kUnchecked);
  run_to_tick(env, tick + 20);
  env.run(500);
  env.final_checks();
}

// A double-bit error met by a SNAP_ORDER. The reference model has no notion
// of a snapshot cut short, so the test stops at the new FAULT and starts over
// from reset.
void test_cover_fault_snapshot(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 2, false};
  far_orders(env, 1200, 20);
  env.wait_events_sent();
  const unsigned first = 1205;
  corrupt(env, Ram::kInfo, first);
  env.send(env.book.cancel(first, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env, 4000, kReadCause, kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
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

// Due lists waiting at the fault
void test_rebuild_due(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  uint64_t base = safe_tick(env) + 20;
  const unsigned bucket = 2;
  std::vector<std::pair<uint64_t, unsigned>> timed;
  std::vector<unsigned> day;
  unsigned handle = 0;
  for (unsigned i = 0; i < 72; ++i) {
    if (i % 6 == 5) {
      env.send(env.book.insert_day(handle, bucket, env.cycle()));
      day.push_back(handle++);
      continue;
    }
    uint64_t tick = base + env.rng() % 6;
    insert_time(env, handle, tick);
    timed.push_back({tick, handle++});
  }
  for (unsigned h = 200; h < 220; ++h) insert_time(env, h, base + 5000 + h);
  env.wait_events_sent();

  // Order without the fault
  std::vector<unsigned> expected = close_order(timed, base + 2, day);

  env.set_grant(Grant::kOff);
  run_to_tick(env, base + 2);
  uint64_t edge = env.model.timeline().crossing(base + 2);
  if (edge + 70 > env.cycle()) env.run(edge + 70 - env.cycle());
  if (env.read_cur_tick() != base + 2) throw Fail(format("cur has not reached tick %" PRIu64 " 70 cycles after its edge", base + 2));
  env.send(Event::close(bucket));
  env.wait_events_sent();
  run_to_tick(env, base + 5);
  env.run(100);
  if (env.requests_sent) throw Fail("a request was granted while the grant was low");

  strike_order(env, 205, env.book.cancel(205, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.set_grant(Grant::kAlways);
  env.run(100);
  uint64_t held = env.requests_sent;
  rebuild(env, Clearing::kStrict);
  run_to_tick(env, base + 8);
  env.final_checks();

  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  if (seen != expected) {
    size_t at = 0;
    while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
    throw Fail(format("request %zu of %zu is h=%d, the order without the fault gives h=%d", at, expected.size(),
                      at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
  }
  env.info(format("%zu requests, %" PRIu64 " granted in FAULT, %" PRIu64 " overdue", seen.size(), held,
                  env.model.overdue_sent()));
}

// Fault during a level-1 cascade
void test_rebuild_cascade(Env& env) {
  const uint64_t page = 256;
  uint64_t boundary = 5 * 16384 + 7 * page;
  start_at(env, boundary - 150, 2000);
  std::vector<unsigned> handles;
  for (unsigned h = 0; h < 3000; ++h) {
    insert_time(env, h, boundary + (h % 10 ? env.rng() % page : 0));
    handles.push_back(h);
  }
  env.wait_events_sent();
  std::vector<uint64_t> links(handles.size());
  for (unsigned h : handles) links[h] = env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h);
  uint64_t edge;
  while ((edge = env.model.timeline().crossing(boundary)) == mg::kNever) env.run(100);
  if (edge > env.cycle()) env.run(edge - env.cycle());
  env.run(200);

  // Orders leave the slot in insertion order, so the head is where a run of
  // orders with unchanged links starts. An order a little behind it is hit,
  // which becomes the head before the cascade gets there.
  auto moved = [&]() {
    size_t count = 0;
    for (unsigned h : handles) count += (env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h)) != links[h];
    return count;
  };
  auto still = [&](size_t i) {
    unsigned h = handles[i];
    return (env.peek(Ram::kNext, h) << 32 | env.peek(Ram::kPrev, h)) == links[h];
  };
  size_t head = 0, run = 0;
  while (run < 16 && head + run < handles.size()) {
    if (still(head + run)) {
      ++run;
    } else {
      head += run + 1;
      run = 0;
    }
  }
  if (head == 0 || head + 100 >= handles.size())
    throw Fail(format("%zu of %zu orders moved 200 cycles after the page edge, no cascade in progress", head, handles.size()));
  unsigned victim = handles[head + 60];
  corrupt(env, Ram::kInfo, victim);
  wait_fault(env, 8000, kReadCause | kReadCur | kReadIrq);
  size_t done = moved();
  env.info(format("double-bit error in h=%u, %zu of %zu orders moved at the fault", victim, done, handles.size()));
  if (done == 0 || done == handles.size()) throw Fail("the fault did not strike during the cascade");
  request_rebuild(env, Clearing::kStrict);
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  run_to_tick(env, boundary + page + 4);
  env.final_checks();
  env.info(format("%" PRIu64 " overdue requests", env.model.overdue_sent()));
}

// Fault while a CLOSE list drains
void test_rebuild_drain(Env& env) {
  start(env, 5000);
  env.book.timing = {8, 30, true};
  env.set_event_gap(2, 2);
  const unsigned bucket = 4;
  for (unsigned h = 0; h < 2000; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.wait_events_sent();
  uint64_t base = safe_tick(env) + 60;
  for (unsigned h = 2000; h < 2100; ++h) insert_time(env, h, base + h % 4);
  for (unsigned h = 3000; h < 3010; ++h) insert_time(env, h, base + 6000);
  env.wait_events_sent();
  env.set_grant(Grant::kHalf);
  env.send(Event::close(bucket));
  env.wait_until([&] { return env.requests_sent >= 600; }, 100000, "600 requests of the CLOSE");

  strike_order(env, 3005, env.book.cancel(3005, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  uint64_t before = env.requests_sent;
  rebuild(env, Clearing::kStrict);
  run_to_tick(env, base + 8);
  env.final_checks();
  env.info(format("%" PRIu64 " requests before the fault, %" PRIu64 " after, %" PRIu64 " overdue", before,
                  env.requests_sent - before, env.model.overdue_sent()));
}

// Fault in the level-0 slot of the tick being processed
void test_rebuild_slot(Env& env) {
  start(env, 5000);
  sync_cur(env, 32);
  uint64_t cur = env.model.cur_lo();
  uint64_t target = cur + 12;
  if (target >> 8 != cur >> 8) target = (target | 255) + 12;
  for (unsigned h = 0; h < 40; ++h) insert_time(env, h, target - 1 + h % 3);
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, target + 5000);
  env.wait_events_sent();
  run_to_tick(env, target - 4);
  sync_cur(env, 32);
  if (env.model.cur_lo() >> 8 != target >> 8) throw Fail("cur left the page of the target tick");
  corrupt(env, Ram::kSlots, unsigned(target & 255));
  wait_fault(env, 8 * 200 * 5, kReadCause | kReadCur | kReadIrq);
  uint64_t stuck = env.read_cur_tick();
  uint64_t overdue = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { overdue += q.overdue; };

  // If cur took the target tick, its list never reached the due queue, so
  // each of its orders must come back as overdue.
  uint64_t lost = 0;
  for (unsigned h = 0; h < 40; ++h) lost += stuck >= target && h % 3 == 1;
  request_rebuild(env, Clearing::kStrict);
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  run_to_tick(env, target + 4);
  env.final_checks();
  env.info(format("cur %" PRIu64 " at the fault, target tick %" PRIu64 ", %" PRIu64 " overdue requests", stuck, target,
                  overdue));
  if (overdue != lost) throw Fail(format("%" PRIu64 " overdue requests, the lost tick held %" PRIu64, overdue, lost));
}

// Ticks deferred through the rebuild
void test_rebuild_tick(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 20, true};
  RequestLog log;
  log.attach(env);
  uint64_t base = safe_tick(env) + 20;
  for (unsigned h = 0; h < 600; ++h) insert_time(env, h, base + 10 + env.rng() % 480);
  for (unsigned h = 1000; h < 1200; ++h) insert_time(env, h, base + 4000 + env.rng() % 1000);
  env.wait_events_sent();
  run_to_tick(env, base);
  strike_order(env, 1100, env.book.cancel(1100, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  uint64_t cur = env.read_cur_tick();
  env.drain_errlog();
  uint64_t requests = env.requests_sent;

  request_rebuild(env, Clearing::kStrict);
  env.run(20000);
  uint64_t from = env.model.timeline().ns_at(env.committed_cycle());
  env.jump_time(from + 50 * kNsPerTick);
  env.settle_time();
  env.read_cur_tick();
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  env.set_event_gap(2, 40);
  uint64_t begin_tick = env.now_tick();
  send_snapshot(env, Snapshot::kAfterReplies);
  env.run(4000);
  uint32_t status = env.read(MG_GTD_STATUS);
  uint32_t expect = MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT | MG_GTD_STATUS_CATCHING_UP;
  if ((status & expect) != expect) throw Fail(format("STATUS = 0x%x during the snapshot, expected 0x%x set", status, expect));
  env.read_cur_tick();
  wait_recovered(env, 400000, 8);
  uint64_t end_tick = env.now_tick();
  if (end_tick < begin_tick + 5) throw Fail("time did not advance during the snapshot");
  env.set_event_gap(2, 2);
  run_to_tick(env, base + 500);
  env.final_checks();
  std::vector<bool> seen(600);
  uint32_t last_key = 0;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    if (q.key < last_key) throw Fail(format("request for tick %u after tick %u", q.key, last_key));
    if (q.handle >= 600 || seen[q.handle]) throw Fail(format("unexpected or repeated request for h=%u", q.handle));
    seen[q.handle] = true;
    last_key = q.key;
  }
  if (log.seen.size() != 600) throw Fail(format("%zu of 600 orders requested", log.seen.size()));
  env.info(format("cur %" PRIu64 " held through clearing and snapshot, time at tick %" PRIu64 " at SNAP_END, %" PRIu64
                  " requests after it",
                  cur, end_tick, env.requests_sent - requests));
}

// Event rules during the rebuild
void test_rebuild_events(Env& env) {
  start(env, 5000, 10);
  env.set_event_gap(2, 6);
  uint64_t base = safe_tick(env) + 2000;
  for (unsigned h = 0; h < 200; ++h) insert_time(env, h, base + env.rng() % 500);
  for (unsigned h = 200; h < 230; ++h) env.send(env.book.insert_day(h, 1, env.cycle()));
  for (unsigned h = 230; h < 250; ++h) env.send(env.book.insert_gtd(h, 13, env.cycle()));
  env.wait_events_sent();
  uint64_t fault_at = strike_order(env, 7, env.book.cancel(7, false, env.cycle()), kReadCause | kReadCur | kReadIrq);

  // These are built without the book, because the book would apply them and
  // then rest something other than what the block holds.
  unsigned fresh = 9000;
  auto live = [&]() {
    const BookOrder* order = env.book.find(20);
    env.send(Event::time_order(mg::kInsert, fresh++, 1, expiry_in(env, base + 100)));
    env.send(Event::remove(mg::kCancel, 20, order->gen));
    env.send(Event::remove(mg::kFill, 21, env.book.find(21)->gen));
    env.send(Event::time_order(mg::kAmend, 22, env.book.find(22)->gen, expiry_in(env, base + 300)));
    env.send(Event::close(3));
    env.send(Event::roll(11, 3));
  };
  auto misplaced_order = [&]() { env.send(env.book.snapshot_record(23, *env.book.find(23))); };
  auto settle = [&]() {
    while (env.events_queued()) {
      env.run(100);
      env.drain_errlog();
    }
    env.run(100);
    env.drain_errlog();
  };

  live();
  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  env.send(Event::raw(mg::kSnapBegin));
  settle();
  request_rebuild(env, Clearing::kStrict);
  live();
  env.send(Event::raw(mg::kSnapBegin));
  misplaced_order();
  settle();
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  settle();
  uint64_t end_at = 0;
  env.on_event = [&](uint64_t cycle, const mg::EventRecord& r) {
    if (r.event.opcode() == mg::kSnapEnd && r.possible == mg::kEffect) end_at = cycle;
  };
  send_snapshot(env, Snapshot::kAfterReplies, [&](size_t i) {
    if (i % 40 == 39) live();
  });
  settle();
  wait_recovered(env, 400000, 8);
  if (!end_at) throw Fail("SNAP_END did not take effect");

  misplaced_order();
  env.send(Event::raw(mg::kSnapEnd));
  env.send(Event::raw(mg::kSnapBegin));
  insert_time(env, 9999, safe_tick(env) + 30);
  settle();
  // CLOSE and ROLL keep their own checks in FAULT
  unsigned closes = 0, rolls = 0;
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const mg::EventRecord& r = env.model.record(i);
    if (r.cycle <= fault_at || r.cycle > end_at) continue;
    unsigned op = r.event.opcode();
    if (op == mg::kClose || op == mg::kRoll) {
      if (r.possible == mg::kEffect) ++(op == mg::kClose ? closes : rolls);
      else if (!(r.possible == mg::kRejected && r.logged && r.code != mg::kErrRecovering))
        throw Fail(format("ev#%" PRIu64 " %s in FAULT neither took effect nor was logged", i, r.event.text().c_str()));
      continue;
    }
    unsigned want = op <= mg::kAmend ? mg::kErrRecovering : mg::kErrSnapMisplaced;
    bool snapshot = op >= mg::kSnapBegin && r.possible == mg::kEffect;
    if (!snapshot && !(r.possible == mg::kRejected && r.logged && r.code == want))
      throw Fail(format("ev#%" PRIu64 " %s was not logged as %s", i, r.event.text().c_str(), mg::error_name(want)));
  }
  if (closes < 2 || !rolls) throw Fail(format("%u CLOSE and %u ROLL took effect in FAULT, expected 2 and 1", closes, rolls));
  run_to_tick(env, safe_tick(env) + 40);
  env.final_checks();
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

  uint64_t fault = strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
  uint64_t requested = request_rebuild(env, Clearing::kUnchecked);
  uint64_t ready = wait_rebuild_ready(env, 150000, Clearing::kReady, 0);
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
  wait_answered(env, Port::kIgnored, 40000);
  send_snapshot(env, Snapshot::kAfterReplies);
  uint64_t recovered = wait_recovered(env, 400000, 0);
  for (const auto& entry : traffic.all)
    if (entry.first > taken && (!snap_end || entry.first <= snap_end))
      throw Fail(format("h=%u requested at cycle %" PRIu64 ", after the fault and ahead of SNAP_END", entry.second.handle,
                        entry.first));
  env.info(format("offered at cycle %" PRIu64 ", FAULT seen at %" PRIu64 ", REBUILD_REQ %" PRIu64 ", REBUILD_READY %" PRIu64
                  ", taken at %" PRIu64 ", SNAP_END %" PRIu64 ", out of FAULT by %" PRIu64,
                  offered_at, fault, requested, ready, taken, snap_end, recovered));

  // The rest of the due list, then the later ticks
  run_to_tick(env, ticks.back().first + 2);
  wait_answered(env, Port::kIgnored, 40000);
  env.run(400);
  std::vector<unsigned> seen, expected(due.begin(), due.end());
  expected.insert(expected.end(), later.begin(), later.end());
  for (const auto& entry : traffic.all) seen.push_back(entry.second.handle);
  expect_sequence(seen, expected, "requests across the rebuild");
  detach(env);
  env.final_checks();
}

void test_close_in_fault(Env& env) {
  const unsigned bucket = 3;
  start(env, 5000, 20);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> day;
  for (unsigned h = 0; h < 300; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    day.push_back(h);
  }
  far_orders(env, 1000, 20);
  env.wait_events_sent();
  strike_order(env, 1005, env.book.cancel(1005, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.drain_errlog();
  request_rebuild(env, Clearing::kStrict);
  env.run(500);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  expect_reg(env, MG_GTD_BUCKETS, 0xFF & ~(1u << bucket), "BUCKETS after a CLOSE during clearing");
  wait_rebuild_ready(env, 120000, Clearing::kStrict, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.wait_until([&] { return log.seen.size() >= day.size(); }, 20000, "the orders of the CLOSE in FAULT");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), day, "CLOSE during clearing");
  for (const auto& entry : log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u of a waiting CLOSE list sent as overdue", entry.second.handle));
}

void test_roll_in_fault(Env& env) {
  const unsigned bucket = 3, today = 20;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> gtd;
  for (unsigned h = 0; h < 40; ++h) {
    env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
    gtd.push_back(h);
  }
  for (unsigned h = 100; h < 110; ++h) env.send(env.book.insert_day(h, bucket, env.cycle()));
  far_orders(env, 1000, 20);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return env.requests_sent >= 10 && !env.outstanding(); }, 20000, "the first CLOSE to drain");
  env.run(200);
  strike_order(env, 1007, env.book.cancel(1007, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.send(Event::roll(today + 1, bucket));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  expect_reg(env, MG_GTD_DATE, today + 1, "DATE after a ROLL in FAULT");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, "BUCKETS after a ROLL in FAULT");
  rebuild(env, Clearing::kStrict);
  env.run(500);
  log.seen.clear();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= gtd.size(); }, 20000, "the rolled GTD orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), gtd, "GTD orders rolled in FAULT");
}

// Yesterday's DAY orders still wait on the old list when the ROLL reopens
// the bucket for today, and a fault strikes before either drains
void test_roll_before_fault(Env& env) {
  const unsigned bucket = 3, yesterday = 20;
  start(env, 5000, yesterday);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  std::vector<unsigned> old_day, new_day;
  far_orders(env, 1000, 20);
  for (unsigned h = 0; h < 30; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    old_day.push_back(h);
  }
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.send(Event::close(bucket));
  env.send(Event::roll(yesterday + 1, bucket));
  for (unsigned h = 100; h < 110; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    new_day.push_back(h);
  }
  env.wait_events_sent();
  env.run(200);
  strike_order(env, 1003, env.book.cancel(1003, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.set_grant(Grant::kAlways);
  rebuild(env, Clearing::kStrict);
  env.wait_until([&] { return log.seen.size() >= old_day.size(); }, 20000, "yesterday's orders after the rebuild");
  env.run(2000);
  expect_sequence(handles_of(log), old_day, "yesterday's list after the rebuild");
  log.seen.clear();
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return log.seen.size() >= new_day.size(); }, 20000, "today's orders at the next CLOSE");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), new_day, "today's list at the next CLOSE");
}

// Orders taken off their lists for sending when the fault strikes elsewhere
void test_rebuild_prefetch_day(Env& env) {
  const unsigned bucket = 2;
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  far_orders(env, 1000, 20);
  std::vector<unsigned> day = {10, 11, 12, 13};
  for (unsigned h : day) env.send(env.book.insert_day(h, bucket, env.cycle()));
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.run(400);
  strike_order(env, 1011, env.book.cancel(1011, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.set_grant(Grant::kAlways);
  size_t before = log.seen.size();
  rebuild(env, Clearing::kStrict);
  env.wait_until([&] { return log.seen.size() >= day.size(); }, 20000, "the four DAY orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), day, "prefetched DAY orders");
  for (size_t i = before; i < log.seen.size(); ++i)
    if (log.seen[i].second.overdue) throw Fail(format("prefetched h=%u sent as overdue", log.seen[i].second.handle));
  env.info(format("%zu of 4 requests granted in FAULT", before));
}

void test_rebuild_prefetch_time(Env& env) {
  start(env, 5000);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);
  far_orders(env, 1000, 20);
  uint64_t base = safe_tick(env) + 10;
  for (unsigned k = 0; k < 3; ++k) insert_time(env, 12 - k, base + 2 - k);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  run_to_tick(env, base + 3);
  env.run(300);
  strike_order(env, 1013, env.book.cancel(1013, false, env.cycle()), kReadCause | kReadCur | kReadIrq);
  env.set_grant(Grant::kAlways);
  size_t before = log.seen.size();
  rebuild(env, Clearing::kStrict);
  env.wait_until([&] { return log.seen.size() >= 3; }, 20000, "the three TIME orders");
  env.run(500);
  env.final_checks();
  expect_sequence(handles_of(log), {10, 11, 12}, "prefetched TIME orders");
  for (size_t i = before; i < log.seen.size(); ++i)
    if (log.seen[i].second.overdue) throw Fail(format("prefetched h=%u sent as overdue", log.seen[i].second.handle));
}

// A book that sends CLOSE and ROLL back to back through a FAULT and the
// whole clear pass. The clear pass starts at most 8 cycles after
// REBUILD_REQ (the audit checker bounds its waits for an empty list
// pipeline) and REBUILD_READY follows within the pass plus one cycle for
// each CLOSE or ROLL that took effect meanwhile. Every CLOSE and ROLL takes
// effect or is rejected in stream order, and the bucket takes and closes
// new orders after the rebuild.
void test_fault_session_stream(Env& env) {
  // The CLOSE and ROLL stream names one bucket and the resting DAY orders
  // sit in another, which stays open
  const unsigned bucket = 2, resting = 5, today = 40;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  env.set_event_gap(2, 2);
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
  for (unsigned h = 0; h < 200; ++h) env.send(env.book.insert_day(h, resting, env.cycle()));
  far_orders(env, 1000, 20);
  env.wait_events_sent();
  env.run(100);
  strike_order(env, 1005, env.book.cancel(1005, false, env.cycle()), kReadNothing);
  env.drain_errlog();

  // CLOSE, then ROLL of the next date, without pause
  unsigned date = today;
  bool close_next = true;
  auto feed = [&]() {
    while (env.events_queued() < 8) {
      if (close_next) {
        env.send(Event::close(bucket));
      } else {
        ++date;
        env.send(Event::roll(date & 0xFFFF, bucket));
      }
      close_next = !close_next;
    }
  };
  feed();
  uint64_t stream_from = env.cycle();
  env.run(12);
  feed();
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t requested = env.apb_access_cycle();
  env.model.rebuild_request(requested);
  uint64_t ready = 0;
  uint32_t status = 0;
  for (uint64_t end = env.cycle() + 200000; !ready;) {
    if (env.cycle() >= end) throw Fail("STATUS.REBUILD_READY not set within 200,000 cycles of REBUILD_REQ");
    for (int k = 0; k < 8; ++k) {
      feed();
      env.run(1);
    }
    status = env.read(MG_GTD_STATUS);
    if (status & MG_GTD_STATUS_REBUILD_READY) ready = env.cycle();
  }
  feed();
  env.model.rebuild_ready(ready);
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();

  // CLOSE and ROLL in the stream up to REBUILD_READY
  unsigned effect = 0, rolls = 0, rejected = 0, streamed = 0;
  for (uint64_t i = 0; i < env.model.events_seen(); ++i) {
    const mg::EventRecord& r = env.model.record(i);
    unsigned op = r.event.opcode();
    if (r.cycle < stream_from || (op != mg::kClose && op != mg::kRoll)) continue;
    ++streamed;
    if (r.cycle > ready) continue;
    if (r.possible == mg::kEffect) {
      ++effect;
      if (op == mg::kRoll) ++rolls;
    } else if (r.possible == mg::kRejected) ++rejected;
    else throw Fail(format("ev#%" PRIu64 " %s in FAULT has no certain outcome", i, r.event.text().c_str()));
  }
  uint64_t took = ready - requested;
  // 2^NODE_AW CLEARs, two waits of at most 8 cycles, one cycle per CLOSE or
  // ROLL that took effect, and the STATUS polls
  uint64_t bound = 65536 + 16 + effect + 24;
  env.info(format("%u CLOSE and ROLL streamed, %u took effect and %u were rejected up to REBUILD_READY, "
                  "REBUILD_REQ to REBUILD_READY %" PRIu64 " cycles (bound %" PRIu64 ")",
                  streamed, effect, rejected, took, bound));
  if (effect < 20) throw Fail(format("only %u CLOSE and ROLL took effect in FAULT", effect));
  if (took > bound) throw Fail(format("REBUILD_READY %" PRIu64 " cycles after REBUILD_REQ, bound %" PRIu64, took, bound));
  expect_date(env, today + rolls);

  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.run(2000);
  env.drain_errlog();

  // The resting orders come back in their bucket and are closed in order
  seen.clear();
  env.send(Event::close(resting));
  env.wait_events_sent();
  env.wait_until([&] { return seen.size() >= 200; }, 40000, "the orders of the resting bucket");
  for (unsigned k = 0; k < 200; ++k)
    if (seen[k].second.handle != k || seen[k].second.overdue)
      throw Fail(format("request %u after the rebuild is h=%u%s, expected h=%u", k, seen[k].second.handle,
                        seen[k].second.overdue ? " overdue" : "", k));
  env.run(2000);

  // The session state after the stream takes new orders and closes them
  seen.clear();
  if (!env.model.bucket_open(bucket)) env.send(Event::roll((env.model.date() + 1) & 0xFFFF, bucket));
  std::vector<unsigned> day;
  for (unsigned h = 2000; h < 2050; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    day.push_back(h);
  }
  env.send(Event::close(bucket));
  env.wait_events_sent();
  env.wait_until([&] { return seen.size() >= day.size(); }, 20000, "the orders of the CLOSE after the rebuild");
  for (size_t k = 0; k < day.size(); ++k)
    if (seen[k].second.handle != day[k] || seen[k].second.overdue)
      throw Fail(format("request %zu after the rebuild is h=%u%s, expected h=%u", k, seen[k].second.handle,
                        seen[k].second.overdue ? " overdue" : "", day[k]));
  env.run(2000);
  env.on_request = nullptr;
  env.final_checks();
}

void test_rebuild_close_stream(Env& env) { close_stream_rebuild(env, 2); }

void test_rebuild_close_pause(Env& env) { close_stream_rebuild(env, 8); }

// The log fills across a FAULT and is read only afterwards
void test_errlog_after_fault(Env& env) {
  start(env, 5000, 20);
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_ERRLOG_LOST);
  uint64_t far = safe_tick(env) + 1000;
  for (unsigned h = 100; h < 120; ++h) insert_time(env, h, far + h);
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();
  uint64_t from = env.model.events_seen();

  // Twelve entries before the fault
  for (unsigned k = 0; k < 4; ++k) env.send(Event::raw(0x0Fu | uint64_t(k) << 8));
  for (unsigned k = 0; k < 3; ++k) env.send(Event::roll(30 + k, 2));
  for (unsigned k = 0; k < 3; ++k) env.send(Event::gtd_order(mg::kInsert, 200 + k, 1, 60 + k));
  env.send(Event::order(mg::kInsert, 210, 1, 3, 0, 0, 0));
  env.send(Event::close(2));
  strike_known(env, 105, env.book.cancel(105, false, env.cycle()), kFrontEnd);

  // Ten more in FAULT, of which three fit
  env.send(env.book.insert_time(300, expiry_in(env, far + 50), env.cycle()));
  env.send(env.book.cancel(101, false, env.cycle()));
  env.send(env.book.cancel(102, true, env.cycle()));
  env.send(env.book.amend(103, far_time(env, far + 60)));
  env.send(env.book.insert_day(301, 4, env.cycle()));
  env.send(Event::close(2));
  env.send(Event::roll(40, 2));
  env.send(Event::raw(mg::kSnapBegin));
  env.send(Event::raw(mg::kSnapEnd));
  env.send(Event::raw(0x0Eu));
  env.wait_events_sent();
  env.run(200);

  std::vector<uint64_t> rejected;
  for (uint64_t i = from; i < env.model.events_seen(); ++i)
    if (env.model.record(i).possible == mg::kRejected) rejected.push_back(i);
  const size_t depth = 16;
  if (rejected.size() != 23) throw Fail(format("the model rejects %zu events, the test sent 23", rejected.size()));
  uint32_t level = env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F;
  uint32_t lost = env.read(MG_GTD_CNT_ERRLOG_LOST);
  if (level != depth || lost != env.model.errlog_lost())
    throw Fail(format("ERRLOG_LEVEL %u and CNT_ERRLOG_LOST %u, model expects %zu and %" PRIu64, level, lost, depth,
                      env.model.errlog_lost()));
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_ERRLOG_LOST)) throw Fail(format("IRQ_STATUS = 0x%x without ERRLOG_LOST", irq));

  // The log holds the oldest sixteen, the hit event among them
  for (size_t k = 0; k < depth; ++k) {
    uint32_t info = env.read(MG_GTD_ERRLOG_INFO);
    uint32_t order = env.read(MG_GTD_ERRLOG_ORDER);
    uint32_t index = env.read(MG_GTD_ERRLOG_INDEX);
    if (!(info & MG_GTD_ERRLOG_VALID)) throw Fail(format("ERRLOG_INFO 0x%x not valid at entry %zu", info, k));
    if (index != rejected[k])
      throw Fail(format("error log entry %zu is ev#%u code %u %s, expected ev#%" PRIu64 " %s", k, index,
                        MG_GTD_ERRLOG_CODE(info), mg::error_name(MG_GTD_ERRLOG_CODE(info)), rejected[k],
                        env.model.record(rejected[k]).event.text().c_str()));
    env.model.on_log_entry(index, MG_GTD_ERRLOG_CODE(info), info, order);
    env.write(MG_GTD_ERRLOG_POP, 1);
  }
  if (env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F) throw Fail("error log not empty after sixteen pops");

  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 150000, Clearing::kReady, 8);
  env.drain_errlog();
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  uint64_t at = env.jump_time((far + 130) * kNsPerTick + 1);
  env.run(at - env.cycle() + 2000);
  env.final_checks();
  env.info(format("%zu rejected events, CNT_ERRLOG_LOST %u", rejected.size(), lost));
}

namespace {

// Handles above the book's random traffic, free for the test's own orders
constexpr unsigned kMixHandles = 32768;

// Book traffic with orders resting, then quiet streams
void busy_block(Env& env, uint64_t cycles) {
  env.mix = order_mix();
  env.mix.handle_count = kMixHandles;
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.6);
  run_mix(env, cycles);
  env.set_grant(Grant::kAlways);
  env.wait_events_sent();
}

// Live events in FAULT, built without the book so that it still rests what
// the block holds
Event live_event(Env& env, const std::vector<std::pair<unsigned, BookOrder>>& orders, unsigned fresh) {
  uint64_t ahead = expiry_in(env, safe_tick(env) + 3000 + env.rng() % 500);
  if (orders.empty() || env.rng() % 3 == 0) return Event::time_order(mg::kInsert, fresh, 1, ahead);
  const auto& pick = orders[env.rng() % orders.size()];
  switch (env.rng() % 3) {
    case 0: return Event::remove(mg::kCancel, pick.first, pick.second.gen);
    case 1: return Event::remove(mg::kFill, pick.first, pick.second.gen);
    default: return Event::time_order(mg::kAmend, pick.first, pick.second.gen, ahead);
  }
}

// Back out of a reset into normal operation: register values of a fresh
// block, NOT_ENABLED before the enable, then traffic and expiries
void after_reset(Env& env, const std::string& when, unsigned date) {
  env.faults_injected = false;
  env.wait_ready();
  env.write_date(date);
  size_t index = env.model.events_seen();
  env.send(Event::time_order(mg::kInsert, 100, 1, expiry_in(env, safe_tick(env) + 500)));
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(100);
  for (size_t k = index; k < index + 2; ++k)
    expect_outcome(env, k, mg::kRejected, mg::kErrNotEnabled, when + ", before the enable");
  expect_reg(env, MG_GTD_BUCKETS, 0xFF, (when + ", BUCKETS before the enable").c_str());
  env.drain_errlog();
  env.enable();
  expect_reg(env, MG_GTD_DATE, date, (when + ", DATE after the enable").c_str());

  RequestLog log;
  log.attach(env);
  uint64_t tick = safe_tick(env) + 10;
  std::vector<std::pair<uint64_t, unsigned>> timed;
  for (unsigned h = 40000; h < 40012; ++h) {
    uint64_t t = tick + env.rng() % 6;
    insert_time(env, h, t);
    timed.push_back({t, h});
  }
  env.wait_events_sent();
  run_to_tick(env, tick + 8);
  env.run(600);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  expect_sequence(seen, close_order(timed, 0, {}), when + ", the first orders after reset");
  detach(env);
  busy_block(env, 15000);
}

// The first uncorrectable word of the FAULT, met by the emitter or by the
// scrubber, then a CANCEL over a second bad word. Returns FAULT_INFO.
uint32_t first_fault(Env& env, int source) {
  env.book.timing = {2, 6, false};
  far_orders(env, 1000, 20);
  env.wait_events_sent();
  if (source == kAudit) {
    env.run(100);
    corrupt(env, Ram::kInfo, 1005);
    env.write(MG_GTD_SCRUB_INTERVAL, 0);
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
    wait_fault(env, 200000, kReadCause | kReadCur, kAudit);
  } else {
    uint64_t tick = level0_tick(env);
    for (unsigned h = 2000; h < 2006; ++h) insert_time(env, h, tick);
    env.wait_events_sent();
    env.run(100);
    corrupt(env, Ram::kInfo, 2003);
    run_to_tick(env, tick);
    wait_fault(env, 8 * 200 * 4, kReadCause | kReadCur, kEmitter);
  }
  const uint32_t first = 1u | unsigned(source) << 8;

  // The CANCEL is rejected, and no list operation of it may change the cause
  corrupt(env, Ram::kInfo, 1012);
  env.send(env.book.cancel(1012, false, env.cycle()));
  expect_outcome(env, newest(env), mg::kRejected, mg::kErrRecovering, "CANCEL in FAULT");
  env.run(200);
  env.info(format("CNT_UNCORRECTABLE %u after a CANCEL in FAULT over a bad word", env.read(MG_GTD_CNT_UNCORRECTABLE)));
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO after a CANCEL in FAULT over a second bad word");
  env.drain_errlog();
  return first;
}

void orders_after_reset(Env& env) {
  env.reset_dut();
  env.faults_injected = false;
  env.wait_ready();
  env.enable();
  env.set_time_rate(5000);
  uint64_t tick = safe_tick(env) + 4;
  for (unsigned h = 0; h < 8; ++h) insert_time(env, h, tick + h);
  run_to_tick(env, tick + 12);
  env.run(200);
  env.final_checks();
}

// Places a double-bit error where the given unit meets it first, and waits
// for FAULT with FAULT_INFO naming that unit
void fault_from(Env& env, int source, unsigned victim) {
  switch (source) {
    case kFrontEnd:
      strike_known(env, victim, env.book.cancel(victim, false, env.cycle()), kFrontEnd);
      return;
    case kAudit:
      env.wait_events_sent();
      env.run(100);
      corrupt(env, Ram::kInfo, victim);
      env.write(MG_GTD_SCRUB_INTERVAL, 0);
      env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
      wait_fault(env, 200000, kReadCause | kReadCur, kAudit);
      return;
    default: {
      uint64_t tick = level0_tick(env);
      for (unsigned k = 0; k < 6; ++k) insert_time(env, victim - 3 + k, tick);
      env.wait_events_sent();
      env.run(100);
      corrupt(env, Ram::kInfo, victim);
      run_to_tick(env, tick);
      wait_fault(env, 8 * 200 * 4, kReadCause | kReadCur, kEmitter);
      return;
    }
  }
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

// rst_n asserted while the clear pass of a rebuild runs and again in the
// middle of a snapshot, each time with orders resting and live events on
// s_evt. The block must come out of reset like a fresh one and work
// normally. The seed picks the point in the clear pass, from the wait for
// list operations in flight to its last part.
void test_reset_in_rebuild(Env& env) {
  start(env, 5000, 100);
  busy_block(env, 20000);
  far_orders(env, 41000, 12);

  // Reset in the clear pass
  strike_known(env, 41005, env.book.cancel(41005, false, env.cycle()), kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  uint64_t requested = env.cycle();
  uint64_t offset;
  switch (env.options.seed % 3) {
    case 0: offset = 2 + env.rng() % 10; break;
    case 1: offset = 200 + env.rng() % 30000; break;
    default: offset = 30000 + env.rng() % 30000; break;
  }
  unsigned live = 0;
  auto resting = env.book.snapshot();
  while (env.cycle() < requested + offset) {
    if (env.events_queued() < 4) env.send(live_event(env, resting, 42000 + live++ % 20000));
    env.step();
  }
  if (offset > 100) {
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & MG_GTD_STATUS_CLEARING))
      throw Fail(format("STATUS = 0x%x %" PRIu64 " cycles after REBUILD_REQ, the clear pass has ended", status, offset));
  }
  env.info(format("reset %" PRIu64 " cycles into the clear pass, %u live events", env.cycle() - requested, live));
  env.reset_dut(1 + unsigned(env.rng() % 8));
  after_reset(env, "reset in the clear pass", 200);

  // Reset in the snapshot
  far_orders(env, 41000, 12);
  strike_known(env, 41007, env.book.cancel(41007, false, env.cycle()), kFrontEnd);
  env.drain_errlog();
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  wait_answered(env, Port::kEmpty, 20000);
  auto orders = env.book.snapshot();
  size_t cut = orders.size() / 4 + env.rng() % (orders.size() / 2);
  uint64_t first = env.model.events_seen();
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k < orders.size(); ++k) {
    env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
    if (k % 5 == 4) env.send(live_event(env, orders, 42000 + live++ % 20000));
  }
  env.wait_until([&] { return env.model.events_seen() >= first + 1 + cut + cut / 5; }, 20000, "the records ahead of the reset");
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_SNAPSHOT)) throw Fail(format("STATUS = 0x%x in the snapshot", status));
  env.info(format("reset after %" PRIu64 " of %zu snapshot records and live events", env.model.events_seen() - first,
                  orders.size()));
  env.reset_dut(1 + unsigned(env.rng() % 8));
  after_reset(env, "reset in the snapshot", 300);
  env.final_checks();
}

// With ENABLE clear every event is NOT_ENABLED, in FAULT, during the clear
// pass, at REBUILD_READY and in the snapshot. INSERT, CANCEL, FILL and
// AMEND are RECOVERING there only with ENABLE set, and a CLOSE or ROLL that
// would take effect in FAULT changes nothing.
void test_not_enabled_in_fault(Env& env) {
  const unsigned today = 200;
  start(env, 5000, today);
  env.book.timing = {2, 6, false};
  uint64_t tick = safe_tick(env) + 1000;
  for (unsigned h = 100; h < 110; ++h) insert_time(env, h, tick + env.rng() % 20);
  for (unsigned h = 200; h < 206; ++h) env.send(env.book.insert_day(h, 2, env.cycle()));
  for (unsigned h = 300; h < 306; ++h) env.send(env.book.insert_gtd(h, today + 1, env.cycle()));
  env.send(Event::close(5));
  far_orders(env, 1000, 10);
  strike_known(env, 1003, env.book.cancel(1003, false, env.cycle()), kFrontEnd);
  env.drain_errlog();

  unsigned fresh = 5000;
  auto disabled = [&](const std::string& phase, uint32_t status_bit) {
    env.enable(false);
    uint32_t buckets = env.read(MG_GTD_BUCKETS);
    auto orders = env.book.snapshot();
    const auto& o = orders[env.rng() % orders.size()];
    std::vector<Event> events = {
        Event::time_order(mg::kInsert, fresh++, 1, expiry_in(env, tick + 100)),
        Event::remove(mg::kCancel, o.first, o.second.gen),
        Event::remove(mg::kFill, o.first, o.second.gen),
        Event::time_order(mg::kAmend, o.first, o.second.gen, expiry_in(env, tick + 200)),
        Event::order(mg::kInsert, fresh++, 1, 3, 0, 0, 0),
        Event::close(3),
        Event::roll((today + 1) & 0xFFFF, 5),
        Event::raw(11),
    };
    std::shuffle(events.begin(), events.end(), env.rng);
    uint64_t index = env.model.events_seen();
    for (const Event& e : events) env.send(e);
    env.wait_events_sent();
    env.run(150);
    for (size_t k = 0; k < events.size(); ++k)
      expect_outcome(env, index + k, mg::kRejected, mg::kErrNotEnabled, phase + ", ENABLE clear");
    expect_reg(env, MG_GTD_BUCKETS, buckets, (phase + ", BUCKETS after events with ENABLE clear").c_str());
    expect_reg(env, MG_GTD_DATE, today, (phase + ", DATE after a ROLL with ENABLE clear").c_str());
    env.enable(true);
    env.send(Event::remove(mg::kCancel, o.first, o.second.gen));
    expect_outcome(env, newest(env), mg::kRejected, mg::kErrRecovering, phase + ", ENABLE set");
    uint32_t status = env.read(MG_GTD_STATUS);
    if (!(status & status_bit)) throw Fail(format("%s: STATUS = 0x%x at the end of the round", phase.c_str(), status));
    env.drain_errlog();
  };

  disabled("FAULT", MG_GTD_STATUS_FAULT);
  request_rebuild(env, Clearing::kUnchecked);
  disabled("clear pass", MG_GTD_STATUS_CLEARING);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  disabled("REBUILD_READY", MG_GTD_STATUS_REBUILD_READY);

  wait_answered(env, Port::kEmpty, 20000);
  auto orders = env.book.snapshot();
  size_t half = orders.size() / 2;
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t k = 0; k < half; ++k) env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  disabled("snapshot", MG_GTD_STATUS_SNAPSHOT);
  for (size_t k = half; k < orders.size(); ++k) env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  env.send(Event::raw(mg::kSnapEnd));
  wait_recovered(env, 400000, 8);
  env.drain_errlog();

  // The orders expire as before
  RequestLog log;
  log.attach(env);
  env.set_time_rate(50000);
  run_to_tick(env, tick + 30);
  env.set_time_rate(5000);
  env.send(Event::close(2));
  env.send(Event::roll((today + 1) & 0xFFFF, 5));
  env.send(Event::close(5));
  env.wait_events_sent();
  env.quiesce();
  size_t expected = 0;
  for (const auto& o : orders) expected += o.first < 1000;
  size_t seen = 0;
  for (const auto& entry : log.seen) seen += entry.second.handle < 1000;
  if (seen != expected) throw Fail(format("%zu requests after the rebuild for %zu orders", seen, expected));
  detach(env);
  env.final_checks();
}

// FAULT_INFO keeps the cause of the first uncorrectable word, here from the
// emitter or the scrubber, through the FAULT, the clear pass and
// REBUILD_READY, and the block recovers with the rebuild.
void test_fault_info_first(Env& env) {
  start(env, 5000);
  const uint32_t first = first_fault(env, env.options.seed % 2 ? kAudit : kEmitter);
  request_rebuild(env, Clearing::kUnchecked);
  env.run(1000 + env.rng() % 30000);
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_CLEARING)) throw Fail(format("STATUS = 0x%x, the clear pass has ended", status));
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO in the clear pass");
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO at REBUILD_READY");
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
  env.info(format("FAULT_INFO 0x%x after SNAP_END", env.read(MG_GTD_FAULT_INFO)));
  env.drain_errlog();
  step_to(env, env.model.cur_lo() + 21500);
  env.final_checks();
  orders_after_reset(env);
}

// A second uncorrectable word met by a SNAP_ORDER. The rebuild started at
// REBUILD_REQ, so this is a new FAULT, and FAULT_INFO names its cause (an
// uncorrectable word met by the front end) although STATUS.FAULT never
// dropped. The model has no notion of a snapshot cut short, so the test
// reads the registers and starts over from reset.
void test_fault_info_snapshot(Env& env) {
  start(env, 5000);
  const uint32_t first = first_fault(env, env.options.seed % 2 ? kAudit : kEmitter);
  request_rebuild(env, Clearing::kUnchecked);
  wait_rebuild_ready(env, 120000, Clearing::kUnchecked, 8);
  wait_answered(env, Port::kEmpty, 20000);
  expect_reg(env, MG_GTD_FAULT_INFO, first, "FAULT_INFO at REBUILD_READY");
  uint32_t uncorrectable = env.read(MG_GTD_CNT_UNCORRECTABLE);

  auto orders = env.book.snapshot();
  size_t k = env.rng() % (orders.size() / 2);
  env.send(Event::raw(mg::kSnapBegin));
  for (size_t i = 0; i < k; ++i) env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, orders[k].first);
  env.send(env.book.snapshot_record(orders[k].first, orders[k].second));
  env.wait_events_sent();
  env.run(200);
  uint32_t count = env.read(MG_GTD_CNT_UNCORRECTABLE);
  if (count != uncorrectable + 1)
    throw Fail(format("CNT_UNCORRECTABLE = %u after record %zu met a double-bit error, expected %u", count, k,
                      uncorrectable + 1));
  uint32_t status = env.read(MG_GTD_STATUS);
  if (!(status & MG_GTD_STATUS_FAULT)) throw Fail(format("STATUS = 0x%x after the second word", status));
  env.info(format("STATUS 0x%x after the record over the second word", status));
  expect_reg(env, MG_GTD_FAULT_INFO, 1u | unsigned(kFrontEnd) << 8, "FAULT_INFO after a second word met in the snapshot");
  orders_after_reset(env);
}

// FAULT_INFO names the cause of the latest FAULT, so after a rebuild a
// second fault from another unit must show that unit, and IRQ_STATUS.FAULT
// must rise again after it was cleared in the first FAULT.
void test_fault_info_second(Env& env) {
  static const int kPairs[3][2] = {{kFrontEnd, kAudit}, {kAudit, kEmitter}, {kEmitter, kFrontEnd}};
  const int* sources = kPairs[env.options.seed % 3];
  start(env, 5000);
  env.book.timing = {2, 6, false};
  env.write(MG_GTD_IRQ_ENABLE, MG_GTD_IRQ_FAULT);
  far_orders(env, 1000, 20);
  env.wait_events_sent();

  const unsigned victims[2] = {1005, 1013};
  const unsigned emitter_victims[2] = {2003, 2103};
  for (int round = 0; round < 2; ++round) {
    int source = sources[round];
    fault_from(env, source, source == kEmitter ? emitter_victims[round] : victims[round]);
    uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
    if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x in FAULT %d", irq, round + 1));
    uint32_t info = env.read(MG_GTD_FAULT_INFO);
    if (info != (1u | unsigned(source) << 8))
      throw Fail(format("FAULT_INFO = 0x%x in FAULT %d, expected 0x%x", info, round + 1, 1u | unsigned(source) << 8));

    // W1C in FAULT, and the bit stays clear until the next FAULT
    env.write(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_FAULT);
    irq = env.read(MG_GTD_IRQ_STATUS);
    if (irq & MG_GTD_IRQ_FAULT) throw Fail(format("IRQ_STATUS = 0x%x after clearing FAULT in FAULT", irq));
    rebuild(env, Clearing::kReady);
    irq = env.read(MG_GTD_IRQ_STATUS);
    if (irq & MG_GTD_IRQ_FAULT) throw Fail(format("IRQ_STATUS = 0x%x after the rebuild, FAULT set again", irq));
    env.write(MG_GTD_IRQ_STATUS, 0x7F);
    env.info(format("FAULT_INFO 0x%x after rebuild %d", env.read(MG_GTD_FAULT_INFO), round + 1));
    env.run(2000);
  }

  uint64_t tick = safe_tick(env) + 6;
  for (unsigned h = 100; h < 108; ++h) insert_time(env, h, tick + h % 3);
  run_to_tick(env, tick + 4);
  env.run(500);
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
