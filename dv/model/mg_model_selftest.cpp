// Reference model self-tests, no design involved
#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "mg_model.h"

using namespace mg;

namespace {

struct Bench {
  Model model;
  uint64_t cycle = 0;
  uint64_t ns = 0;
  uint64_t rate = 0;
  uint64_t tag = 0;

  explicit Bench(uint64_t ns_per_cycle = 0, const Params& params = Params()) : model(params), ns(1000 * kNsPerTick) {
    rate = ns_per_cycle;
    commit();
    model.reset(0);
    run(1200);
    model.set_enable(true, cycle);
    run(10);
  }

  void commit() {
    while (model.timeline().size() < cycle + 256) {
      model.timeline().push(ns);
      ns += rate;
    }
  }

  void run(uint64_t cycles) {
    cycle += cycles;
    commit();
  }

  // The timeline is committed 256 cycles ahead, so a jump shows after that
  void jump(uint64_t to_ns) {
    ns = to_ns;
    run(300);
  }

  const EventRecord* send(const Event& e) {
    run(1);
    model.on_beat(e.beat0, false, cycle);
    run(1);
    return model.on_beat(e.beat1, true, cycle);
  }

  uint64_t now_tick() const { return model.timeline().max_tick_by(cycle); }

  uint32_t request(unsigned handle, unsigned gen, unsigned cls, uint32_t key, bool overdue = false) {
    run(1);
    uint64_t data = (tag++ & 31) | uint64_t(cls) << 5 | uint64_t(overdue) << 7 | uint64_t(handle) << 8 |
                    uint64_t(gen) << 24 | uint64_t(key) << 32;
    uint32_t id = model.on_request(data, cycle, cycle);
    unanswered.push_back(id);
    return id;
  }

  void reply(uint32_t id, bool accept) {
    unanswered.erase(std::remove(unanswered.begin(), unanswered.end(), id), unanswered.end());
    model.on_reply(id, accept, cycle);
  }

  void accept_all() {
    for (uint32_t id : unanswered) model.on_reply(id, true, cycle);
    unanswered.clear();
  }

  std::vector<uint32_t> unanswered;
};

int failures = 0;
int passes = 0;

void expect(bool ok, const std::string& what) {
  if (ok) {
    ++passes;
  } else {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

bool throws_mismatch(const std::function<void()>& body) {
  try {
    body();
  } catch (const Mismatch&) {
    return true;
  }
  return false;
}

void expect_code(Bench& b, const Event& e, unsigned code, const std::string& what) {
  const EventRecord* r = b.send(e);
  bool ok = r && (code ? (r->possible == kRejected && r->code == code) : r->possible == kEffect);
  if (!ok && r)
    std::printf("  got possible=%u code=%u for %s\n", r->possible, r->code, e.text().c_str());
  expect(ok, what);
}

uint64_t expiry_at(uint64_t tick) { return (tick - 1) * kNsPerTick + 1; }

// Fault, rebuild request and snapshot around the given records
void rebuild_with(Bench& b, const std::vector<Event>& records, const std::vector<Event>& in_fault = {}) {
  b.accept_all();
  b.model.enter_fault(b.cycle);
  b.model.note_cur_at_least(b.model.cur_lo(), b.cycle);
  for (const Event& e : in_fault) b.send(e);
  b.model.rebuild_request(b.cycle);
  b.run(1000);
  b.model.rebuild_ready(b.cycle);
  b.send(Event::raw(kSnapBegin));
  for (const Event& e : records) b.send(e);
  b.send(Event::raw(kSnapEnd));
  b.run(100);
}

bool final_passes(Bench& b) {
  b.accept_all();
  b.run(100);
  b.model.note_cur_at_least(b.now_tick(), b.cycle);
  return !throws_mismatch([&] { b.model.final_check(b.cycle); });
}

uint64_t close_ns(uint64_t tick) { return (tick - 1) * kNsPerTick + 500; }

void time_order() {
  Bench b;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 5)));
  b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 5)));
  b.send(Event::time_order(kInsert, 4, 1, expiry_at(t0 + 9)));
  expect(throws_mismatch([&] { b.request(2, 1, kTime, t0 + 3); }), "request before its tick is rejected");
  b.jump((t0 + 6) * kNsPerTick);
  b.run(100);
  expect(throws_mismatch([&] { b.request(1, 1, kTime, t0 + 5); }), "skipping tick t0+3 is caught");

  Bench c;
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 5)));
  c.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  c.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 5)));
  c.jump((t0 + 6) * kNsPerTick);
  c.run(100);
  uint32_t a = c.request(2, 1, kTime, t0 + 3);
  expect(throws_mismatch([&] { c.request(3, 1, kTime, t0 + 5); }), "insertion order within a tick");
  Bench d;
  t0 = d.now_tick();
  d.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 5)));
  d.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  d.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 5)));
  d.jump((t0 + 6) * kNsPerTick);
  d.run(100);
  a = d.request(2, 1, kTime, t0 + 3);
  uint32_t x = d.request(1, 1, kTime, t0 + 5);
  uint32_t y = d.request(3, 1, kTime, t0 + 5);
  d.model.on_reply(a, true, d.cycle);
  d.model.on_reply(x, true, d.cycle);
  d.model.on_reply(y, true, d.cycle);
  expect(throws_mismatch([&] { d.request(3, 1, kTime, t0 + 5); }), "second request for an answered order");
  d.model.note_cur_at_least(d.now_tick(), d.cycle);
  bool ok = !throws_mismatch([&] { d.model.final_check(d.cycle); });
  expect(ok, "legal TIME stream passes the final check");
  CounterView view = d.model.counters();
  expect(view.events.lo == 3 && view.events.hi == 3 && view.rejected.hi == 0, "counters after TIME stream");

  Bench e;
  t0 = e.now_tick();
  e.send(Event::time_order(kInsert, 7, 1, expiry_at(t0 + 2)));
  e.jump((t0 + 3) * kNsPerTick);
  e.run(100);
  e.model.note_cur_at_least(e.now_tick(), e.cycle);
  expect(throws_mismatch([&] { e.model.final_check(e.cycle); }), "missing request found at the end");
}

void error_codes() {
  Bench b;
  uint64_t t0 = b.now_tick();
  Model& m = b.model;
  expect_code(b, Event::time_order(kInsert, 10, 1, expiry_at(t0)), kErrElapsed, "ELAPSED at cur");
  expect_code(b, Event::time_order(kInsert, 10, 1, expiry_at(t0 + (1ull << 26))), kErrPastHorizon,
              "PAST_HORIZON at cur+H");
  expect_code(b, Event::time_order(kInsert, 10, 1, expiry_at(t0 + (1ull << 26) - 1)), 0, "cur+H-1 is filed");
  expect_code(b, Event::time_order(kInsert, 10, 2, expiry_at(t0 + 100)), kErrHandleLive, "HANDLE_LIVE");
  expect_code(b, Event::order(kInsert, 10, 2, 3, 0, 0, 0), kErrClass, "CLASS before HANDLE_LIVE");
  expect_code(b, Event::raw(0), kErrOpcode, "OPCODE 0");
  expect_code(b, Event::raw(12), kErrOpcode, "OPCODE 12");
  expect_code(b, Event::raw(kSnapBegin), kErrSnapMisplaced, "SNAP_BEGIN outside a rebuild");
  expect_code(b, Event::order(kSnapOrder, 11, 1, 3, 0, 0, 0), kErrSnapMisplaced, "SNAP_ORDER before CLASS");
  expect_code(b, Event::raw(kSnapEnd), kErrSnapMisplaced, "SNAP_END outside a snapshot");
  expect_code(b, Event::gtd_order(kInsert, 12, 1, 0), kErrDateRange, "GTD for D");
  expect_code(b, Event::gtd_order(kInsert, 12, 1, 33), kErrDateRange, "GTD for D+33");
  expect_code(b, Event::gtd_order(kInsert, 12, 1, 32), 0, "GTD for D+32");
  expect_code(b, Event::close(3), 0, "CLOSE 3");
  expect_code(b, Event::close(3), kErrCloseClosed, "CLOSE_CLOSED");
  expect_code(b, Event::day_order(kInsert, 13, 1, 3), kErrSessionClosed, "SESSION_CLOSED");
  expect_code(b, Event::roll(2, 3), kErrRollDate, "ROLL_DATE");
  expect_code(b, Event::roll(2, 4), kErrRollDate, "ROLL_DATE before ROLL_OPEN");
  expect_code(b, Event::roll(1, 4), kErrRollOpen, "ROLL_OPEN");
  expect_code(b, Event::roll(1, 3), 0, "ROLL 1 on bucket 3");
  expect(m.date() == 1 && m.buckets_open_mask() == 0xFF, "ROLL reopens buckets and advances D");
  expect_code(b, Event::gtd_order(kInsert, 14, 1, 33), 0, "GTD for new D+32");
  expect_code(b, Event::time_order(kAmend, 10, 1, expiry_at(t0)), kErrElapsed, "AMEND to an elapsed tick");
  expect_code(b, Event::time_order(kAmend, 99, 1, expiry_at(t0)), kErrElapsed, "ELAPSED before stale");
  b.send(Event::remove(kCancel, 10, 7));
  expect(m.record(m.events_seen() - 1).possible == kStale, "wrong generation is stale");
  expect_code(b, Event::remove(kFill, 10, 1), 0, "FILL");
  expect(m.record(m.events_seen() - 1).possible == kEffect && !m.handle_live(10), "FILL removes");
  m.set_enable(false, b.cycle + 200);
  b.run(300);
  expect_code(b, Event::raw(0), kErrNotEnabled, "NOT_ENABLED before OPCODE");
}

void framing() {
  Bench b;
  Model& m = b.model;
  b.run(1);
  expect(m.on_beat(kClose, true, b.cycle) != nullptr, "beat 0 with TLAST is an error");
  b.run(1);
  expect(m.on_beat(Event::close(1).beat0, false, b.cycle) == nullptr, "beat 0");
  b.run(1);
  const EventRecord* r = m.on_beat(0, false, b.cycle);
  expect(r && r->possible == kRejected && r->code == kErrFraming, "beat 1 without TLAST");
  b.run(1);
  expect(m.on_beat(Event::close(2).beat0, false, b.cycle) == nullptr, "discarded beat");
  b.run(1);
  expect(m.on_beat(0, true, b.cycle) == nullptr, "discard ends at TLAST");
  r = b.send(Event::close(2));
  expect(r && r->index == 2 && r->possible == kEffect, "next event parses, index 2");
}

void cancel_race() {
  Bench b(5000);
  Model& m = b.model;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 3)));
  b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 30)));
  b.run(650);
  b.send(Event::remove(kCancel, 1, 1));
  b.send(Event::remove(kCancel, 3, 1));
  uint32_t a = b.request(1, 1, kTime, t0 + 3);
  m.on_reply(a, false, b.cycle + 5);
  b.run(80);
  expect(throws_mismatch([&] { b.request(2, 1, kTime, t0 + 3); }) == false, "tick t0+3 continues");

  Bench c(5000);
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 3)));
  c.run(650);
  c.send(Event::remove(kCancel, 1, 1));
  c.run(80);
  expect(throws_mismatch([&] { c.request(1, 1, kTime, t0 + 3); }), "request after the 72-cycle window");

  Bench d(5000);
  t0 = d.now_tick();
  d.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 30)));
  d.send(Event::remove(kCancel, 1, 1));
  d.jump((t0 + 31) * kNsPerTick);
  d.run(10);
  expect(throws_mismatch([&] { d.request(1, 1, kTime, t0 + 30); }), "cancel before due removes the order");

  Bench e(5000);
  t0 = e.now_tick();
  e.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 3)));
  e.run(700);
  CounterView loose = e.model.counters();
  e.model.note_cur_at_least(e.now_tick(), e.cycle);
  e.send(Event::remove(kCancel, 1, 1));
  e.run(100);
  e.model.note_cur_at_least(e.now_tick(), e.cycle);
  e.model.final_check(e.cycle);
  CounterView view = e.model.counters();
  expect(view.dropped.lo == 0 && view.dropped.hi == 1 && loose.dropped.hi == 0,
         "cancel of a due order allows one drop");
}

void amend_race() {
  Bench b(5000);
  Model& m = b.model;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  b.run(400);
  uint32_t a = b.request(1, 1, kTime, t0 + 2);
  b.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 40)));
  m.on_reply(a, true, b.cycle + 30);
  b.jump((t0 + 41) * kNsPerTick);
  b.run(100);
  expect(throws_mismatch([&] { b.request(1, 1, kTime, t0 + 40); }), "accept removes the amended filing");
  CounterView view = m.counters();
  expect(view.events.lo == 1 && view.events.hi == 2 && view.stale.hi == 1, "amend racing an accept");

  Bench c(5000);
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  c.run(400);
  a = c.request(1, 1, kTime, t0 + 2);
  c.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 40)));
  c.model.on_reply(a, false, c.cycle + 30);
  c.jump((t0 + 41) * kNsPerTick);
  c.run(100);
  uint32_t x = c.request(1, 1, kTime, t0 + 40);
  c.model.on_reply(x, true, c.cycle);
  c.model.note_cur_at_least(c.now_tick(), c.cycle);
  expect(!throws_mismatch([&] { c.model.final_check(c.cycle); }), "stale-reject keeps the amended filing");

  Bench d(5000);
  t0 = d.now_tick();
  d.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  d.run(400);
  a = d.request(1, 1, kTime, t0 + 2);
  d.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 40)));
  d.model.on_reply(a, false, d.cycle + 30);
  d.jump((t0 + 41) * kNsPerTick);
  d.run(100);
  d.model.note_cur_at_least(d.now_tick(), d.cycle);
  expect(throws_mismatch([&] { d.model.final_check(d.cycle); }), "amended filing must be requested");
}

void amend_repop() {
  Bench b(5000);
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  b.run(400);
  uint32_t a = b.request(1, 1, kTime, t0 + 2);
  b.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 6)));
  b.jump((t0 + 7) * kNsPerTick);
  b.model.note_cur_at_least(t0 + 6, b.cycle);
  expect(throws_mismatch([&] { b.request(1, 1, kTime, t0 + 6); }), "second request waits for the first reply");

  Bench c(5000);
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  c.run(400);
  a = c.request(1, 1, kTime, t0 + 2);
  c.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 6)));
  c.jump((t0 + 7) * kNsPerTick);
  c.model.note_cur_at_least(t0 + 6, c.cycle);
  c.run(100);
  c.model.on_reply(a, true, c.cycle);
  c.run(10);
  expect(throws_mismatch([&] { c.model.final_check(c.cycle); }), "due amended order is requested again after an accept");
  uint32_t x = c.request(1, 1, kTime, t0 + 6);
  c.model.on_reply(x, false, c.cycle + 3);
  expect(!throws_mismatch([&] { c.model.final_check(c.cycle + 10); }), "second request after the accept");

  // Behind a list still draining, the UNLINK after the accept may find the refiled order linked
  for (bool again : {false, true}) {
    Bench d(5000);
    t0 = d.now_tick();
    d.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
    for (unsigned h = 10; h < 20; ++h) d.send(Event::time_order(kInsert, h, 1, expiry_at(t0 + 6)));
    d.run(400);
    a = d.request(1, 1, kTime, t0 + 2);
    d.send(Event::time_order(kAmend, 1, 1, expiry_at(t0 + 6)));
    d.jump((t0 + 7) * kNsPerTick);
    d.run(400);
    for (unsigned h = 10; h < 13; ++h) d.reply(d.request(h, 1, kTime, t0 + 6), true);
    d.reply(a, true);
    d.run(10);
    for (unsigned h = 13; h < 20; ++h) d.reply(d.request(h, 1, kTime, t0 + 6), true);
    if (again) d.model.on_reply(d.request(1, 1, kTime, t0 + 6), false, d.cycle + 3);
    expect(!throws_mismatch([&] { d.model.final_check(d.cycle + 10); }),
           again ? "refiled order behind a drain requested again" : "refiled order behind a drain removed by the UNLINK");
  }
}

void sessions() {
  Bench b;
  Model& m = b.model;
  b.send(Event::gtd_order(kInsert, 1, 1, 1));
  b.send(Event::day_order(kInsert, 2, 1, 0));
  b.send(Event::gtd_order(kInsert, 3, 1, 1));
  b.send(Event::gtd_order(kInsert, 4, 1, 2));
  b.send(Event::close(0));
  b.send(Event::roll(1, 0));
  b.send(Event::day_order(kInsert, 5, 1, 0));
  b.send(Event::close(0));
  uint32_t a = b.request(2, 1, kDay, 0);
  expect(throws_mismatch([&] { b.request(5, 1, kDay, 0); }), "rolled GTD orders come first");
  uint32_t x = b.request(1, 1, kGtd, 1);
  uint32_t y = b.request(3, 1, kGtd, 1);
  uint32_t z = b.request(5, 1, kDay, 0);
  for (uint32_t id : {a, x, y, z}) m.on_reply(id, true, b.cycle);
  expect(m.expected_pool() == 25, "POOL with one closed bucket drained");
  b.model.note_cur_at_least(b.now_tick(), b.cycle);
  expect(!throws_mismatch([&] { m.final_check(b.cycle); }), "session stream passes");
}

void close_against_ticks() {
  Bench b(5000);
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 9)));
  b.send(Event::day_order(kInsert, 3, 1, 1));
  b.run(450);
  b.request(1, 1, kTime, t0 + 2);
  b.send(Event::close(1));
  b.run(2000);
  expect(throws_mismatch([&] { b.request(2, 1, kTime, t0 + 9); }), "CLOSE list ahead of a later tick");

  Bench c(5000);
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  c.send(Event::day_order(kInsert, 3, 1, 1));
  c.run(600);
  c.send(Event::close(1));
  c.run(10);
  bool either = !throws_mismatch([&] { c.request(3, 1, kDay, 1); });
  expect(either, "CLOSE may pass a tick cur has not been seen to reach");
}

void roll_pool() {
  Bench b;
  Model& m = b.model;
  unsigned handle = 0;
  for (int round = 0; round < 25; ++round) {
    for (int k = 0; k < 70; ++k) b.send(Event::day_order(kInsert, handle++, 1, 0));
    b.send(Event::close(0));
    if (round < 24) {
      const EventRecord* r = b.send(Event::roll(m.date() + 1, 0));
      if (r->possible != kEffect) {
        expect(false, "ROLL with a pool list to spare, round " + std::to_string(round));
        return;
      }
    }
  }
  expect_code(b, Event::roll(m.date() + 1, 0), kErrRollPool, "ROLL_POOL with 25 waiting lists");
}

void near_cur() {
  Bench b(5000);
  uint64_t t0 = b.now_tick();
  b.run(150);
  const EventRecord* r = b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 1)));
  expect(r->possible == (kEffect | kRejected), "insert at the next tick edge is undecided");
  r = b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  expect(r->possible == kEffect, "insert two ticks out is filed");
}

// Three TIME orders and a DAY order, a fault at tick t0+6 after the first
// request, then a rebuild from the same orders
struct RebuildBench {
  Bench b{5000};
  uint64_t t0 = 0;

  RebuildBench() {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 5)));
    b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 5)));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 5)));
    b.send(Event::time_order(kInsert, 4, 1, expiry_at(t0 + 9)));
    b.send(Event::day_order(kInsert, 5, 1, 1));
    while (b.now_tick() < t0 + 6) b.run(50);
    b.model.on_reply(b.request(1, 1, kTime, t0 + 5), true, b.cycle + 2);
    b.run(100);
    b.model.enter_fault(b.cycle);
    b.model.note_cur_at_least(t0 + 6, b.cycle);
  }

  void snapshot() {
    b.model.rebuild_request(b.cycle);
    b.run(1000);
    b.model.rebuild_ready(b.cycle);
    b.send(Event::raw(kSnapBegin));
    for (unsigned h = 2; h <= 4; ++h)
      b.send(Event::time_order(kSnapOrder, h, 1, expiry_at(t0 + (h == 4 ? 9 : 5))));
    b.send(Event::day_order(kSnapOrder, 5, 1, 1));
    b.send(Event::raw(kSnapEnd));
    b.run(100);
  }
};

void rebuild() {
  RebuildBench a;
  expect_code(a.b, Event::time_order(kInsert, 9, 1, expiry_at(a.t0 + 20)), kErrRecovering, "insert in FAULT");
  expect_code(a.b, Event::raw(kSnapBegin), kErrSnapMisplaced, "SNAP_BEGIN before the rebuild request");
  a.b.model.rebuild_request(a.b.cycle);
  expect_code(a.b, Event::raw(kSnapBegin), kErrSnapMisplaced, "SNAP_BEGIN while clearing");
  expect_code(a.b, Event::time_order(kSnapOrder, 2, 1, expiry_at(a.t0 + 5)), kErrSnapMisplaced,
              "SNAP_ORDER outside a snapshot");
  expect(throws_mismatch([&] { a.b.model.note_cur_at_least(a.t0 + 7, a.b.cycle); }), "cur moving in FAULT is caught");

  RebuildBench c;
  expect(throws_mismatch([&] { c.b.request(2, 1, kTime, c.t0 + 5); }), "request in FAULT is caught");

  RebuildBench d;
  d.snapshot();
  d.b.request(2, 1, kTime, d.t0 + 5);
  d.b.request(3, 1, kTime, d.t0 + 5);
  while (d.b.now_tick() < d.t0 + 9) d.b.run(50);
  d.b.run(100);
  d.b.request(4, 1, kTime, d.t0 + 9);
  expect(true, "due records back in their tick, then the deferred tick");

  RebuildBench e;
  e.snapshot();
  e.b.request(2, 1, kTime, e.t0 + 5, true);
  e.b.request(3, 1, kTime, e.t0 + 5, true);
  e.b.request(4, 1, kTime, e.t0 + 9);
  expect(true, "lost records first with the overdue bit");

  RebuildBench f;
  f.snapshot();
  f.b.request(3, 1, kTime, f.t0 + 5, true);
  expect(throws_mismatch([&] { f.b.request(2, 1, kTime, f.t0 + 5); }), "overdue record ahead of one left in place");

  RebuildBench g;
  g.snapshot();
  g.b.request(3, 1, kTime, g.t0 + 5, true);
  expect(throws_mismatch([&] { g.b.request(2, 1, kTime, g.t0 + 5, true); }), "overdue records out of snapshot order");

  RebuildBench h;
  h.snapshot();
  h.b.request(2, 1, kTime, h.t0 + 5);
  expect(throws_mismatch([&] { h.b.request(3, 1, kTime, h.t0 + 5, true); }), "overdue bit after a normal request");
  expect(throws_mismatch([&] { h.b.request(4, 1, kTime, h.t0 + 9); }), "a record left in place is still owed");
}

// Two DAY orders wait on a CLOSE list at the fault
struct CloseRebuildBench {
  Bench b{5000};

  CloseRebuildBench() {
    b.send(Event::day_order(kInsert, 6, 1, 2));
    b.send(Event::day_order(kInsert, 7, 1, 2));
    b.send(Event::close(2));
    b.run(100);
    b.model.enter_fault(b.cycle);
    b.model.note_cur_at_least(b.now_tick(), b.cycle);
    b.model.rebuild_request(b.cycle);
    b.run(1000);
    b.model.rebuild_ready(b.cycle);
    b.send(Event::raw(kSnapBegin));
    expect(b.send(Event::day_order(kSnapOrder, 6, 1, 2))->possible == kEffect, "DAY record of a closed bucket");
    b.send(Event::day_order(kSnapOrder, 7, 1, 2));
    b.send(Event::raw(kSnapEnd));
    b.run(100);
  }
};

void rebuild_close() {
  CloseRebuildBench a;
  a.b.request(6, 1, kDay, 2);
  a.b.request(7, 1, kDay, 2);
  expect(true, "CLOSE list members back in their list");

  CloseRebuildBench c;
  expect(throws_mismatch([&] { c.b.request(7, 1, kDay, 2); }), "CLOSE list order after the rebuild");

  CloseRebuildBench d;
  expect(throws_mismatch([&] { d.b.request(6, 1, kDay, 2, true); }), "record of a waiting CLOSE list sent as overdue");

  CloseRebuildBench e;
  e.b.request(6, 1, kDay, 2);
  e.b.request(7, 1, kDay, 2);
  expect(final_passes(e.b), "CLOSE list drained after the rebuild");
}

void close_ticks() {
  // A CLOSE for tick t0+5 sits between the orders of t0+5 and t0+8
  auto setup = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 5)));
    b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 8)));
    b.send(Event::day_order(kInsert, 3, 1, 1));
    const EventRecord* r = b.send(Event::close(1, close_ns(t0 + 5)));
    expect(r->possible == kEffect, "CLOSE with a close tick ahead of cur");
    b.jump((t0 + 10) * kNsPerTick);
  };
  uint64_t t0;
  Bench a;
  setup(a, t0);
  a.request(1, 1, kTime, t0 + 5);
  a.request(3, 1, kDay, 1);
  a.request(2, 1, kTime, t0 + 8);
  expect(true, "TIME up to T_c, the CLOSE list, then later ticks");

  Bench c;
  setup(c, t0);
  expect(throws_mismatch([&] { c.request(3, 1, kDay, 1); }), "CLOSE list ahead of an order of its close tick");

  Bench d;
  setup(d, t0);
  d.request(1, 1, kTime, t0 + 5);
  expect(throws_mismatch([&] { d.request(2, 1, kTime, t0 + 8); }), "order of a later tick ahead of the CLOSE list");

  // Waiting closes leave by close tick, not in stream order
  auto stream = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 1));
    b.send(Event::day_order(kInsert, 2, 1, 2));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 6)));
    b.send(Event::time_order(kInsert, 4, 1, expiry_at(t0 + 9)));
    b.send(Event::close(1, close_ns(t0 + 8)));
    b.send(Event::close(2, close_ns(t0 + 5)));
    b.jump((t0 + 10) * kNsPerTick);
  };
  Bench e;
  stream(e, t0);
  e.request(2, 1, kDay, 2);
  e.request(3, 1, kTime, t0 + 6);
  e.request(1, 1, kDay, 1);
  e.request(4, 1, kTime, t0 + 9);
  expect(final_passes(e), "waiting closes in close-tick order");

  Bench f;
  stream(f, t0);
  expect(throws_mismatch([&] { f.request(1, 1, kDay, 1); }), "waiting CLOSE overtakes one with an earlier tick");

  Bench g;
  stream(g, t0);
  expect(throws_mismatch([&] { g.request(3, 1, kTime, t0 + 6); }), "tick after a close tick overtakes its CLOSE list");

  Bench g2;
  stream(g2, t0);
  g2.request(2, 1, kDay, 2);
  g2.request(3, 1, kTime, t0 + 6);
  expect(throws_mismatch([&] { g2.request(4, 1, kTime, t0 + 9); }), "tick after both close ticks overtakes a CLOSE list");

  // Close time 0 is late, and a close tick a horizon out is rejected
  Bench h;
  t0 = h.now_tick();
  h.send(Event::day_order(kInsert, 1, 1, 4));
  h.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 3)));
  h.send(Event::close(4));
  h.jump((t0 + 4) * kNsPerTick);
  h.request(1, 1, kDay, 4);
  h.request(2, 1, kTime, t0 + 3);
  expect(final_passes(h), "late CLOSE is due at once");
  expect_code(h, Event::close(5, (h.now_tick() + (1ull << 26)) * kNsPerTick), kErrPastHorizon,
              "PAST_HORIZON for a close tick at cur+H");
  expect_code(h, Event::close(4, (h.now_tick() + (1ull << 26)) * kNsPerTick), kErrPastHorizon,
              "PAST_HORIZON before CLOSE_CLOSED");
  expect_code(h, Event::close(4, (h.now_tick() + 10) * kNsPerTick), kErrCloseClosed, "CLOSE_CLOSED");
  expect_code(h, Event::close(5, (h.now_tick() + (1ull << 26) - 1) * kNsPerTick), 0, "close tick at cur+H-1");
  h.jump((h.now_tick() + 2) * kNsPerTick);

  // Nine closes wait at once, and none is made due before its close tick
  auto nine = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 100, 1, expiry_at(t0 + 50)));
    for (unsigned i = 0; i < 9; ++i) {
      b.send(Event::day_order(kInsert, i, 1, 0));
      b.send(Event::close(0, close_ns(t0 + 100 + i)));
      if (i < 8) b.send(Event::roll(b.model.date() + 1, 0));
    }
    b.jump((t0 + 120) * kNsPerTick);
  };
  Bench k;
  nine(k, t0);
  k.request(100, 1, kTime, t0 + 50);
  for (unsigned i = 0; i < 9; ++i) k.request(i, 1, kDay, 0);
  expect(final_passes(k), "nine waiting closes each at its close tick");

  Bench m;
  nine(m, t0);
  expect(throws_mismatch([&] { m.request(0, 1, kDay, 0); }), "oldest of nine waiting closes made due early");

  // A CANCEL while the CLOSE list waits removes the order for good
  Bench q;
  t0 = q.now_tick();
  q.send(Event::day_order(kInsert, 1, 1, 1));
  q.send(Event::day_order(kInsert, 2, 1, 1));
  q.send(Event::close(1, close_ns(t0 + 20)));
  q.send(Event::remove(kCancel, 1, 1));
  q.jump((t0 + 21) * kNsPerTick);
  expect(throws_mismatch([&] { q.request(1, 1, kDay, 1); }), "order cancelled on a waiting CLOSE list is requested");

    // An empty CLOSE holds its pool list until it leaves the close FIFO
  Bench p;
  t0 = p.now_tick();
  p.send(Event::close(6, close_ns(t0 + 20)));
  expect(p.model.expected_pool() == 24, "POOL while an empty CLOSE waits");
  p.jump((t0 + 21) * kNsPerTick);
  p.model.note_cur_at_least(t0 + 21, p.cycle);
  expect(p.model.expected_pool() == 25, "POOL after the empty CLOSE left the FIFO");
}

void close_order() {
  uint64_t t0;

  // A late CLOSE behind a waiting one is due at once
  auto late_behind = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 0));
    b.send(Event::day_order(kInsert, 2, 1, 1));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 10)));
    b.send(Event::time_order(kInsert, 4, 1, expiry_at(t0 + 300)));
    b.send(Event::close(0, close_ns(t0 + 400)));
    b.send(Event::close(1));
    b.run(100);
  };
  Bench a;
  late_behind(a, t0);
  a.request(2, 1, kDay, 1);
  a.jump((t0 + 401) * kNsPerTick);
  a.request(3, 1, kTime, t0 + 10);
  a.request(4, 1, kTime, t0 + 300);
  a.request(1, 1, kDay, 0);
  expect(final_passes(a), "late CLOSE behind a waiting one is due at once");

  Bench a2;
  late_behind(a2, t0);
  a2.jump((t0 + 401) * kNsPerTick);
  expect(throws_mismatch([&] { a2.request(3, 1, kTime, t0 + 10); }), "late CLOSE held behind a waiting one");

  // Waiting closes out of tick order
  auto out_of_order = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 0));
    b.send(Event::day_order(kInsert, 2, 1, 1));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 300)));
    b.send(Event::close(0, close_ns(t0 + 400)));
    b.send(Event::close(1, close_ns(t0 + 50)));
    b.jump((t0 + 401) * kNsPerTick);
  };
  Bench c;
  out_of_order(c, t0);
  c.request(2, 1, kDay, 1);
  c.request(3, 1, kTime, t0 + 300);
  c.request(1, 1, kDay, 0);
  expect(final_passes(c), "waiting closes by close tick");

  Bench c2;
  out_of_order(c2, t0);
  expect(throws_mismatch([&] { c2.request(3, 1, kTime, t0 + 300); }), "earlier close tick held behind a later one");

  Bench c3;
  out_of_order(c3, t0);
  expect(throws_mismatch([&] { c3.request(1, 1, kDay, 0); }), "later close tick ahead of an earlier one");

  // Nine waiting closes, the last after a ROLL that reopens every bucket
  auto reopened = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 0));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 100)));
    for (unsigned k = 0; k < 8; ++k) b.send(Event::close(k, close_ns(t0 + 200)));
    b.send(Event::roll(b.model.date() + 1, 0));
    b.send(Event::day_order(kInsert, 2, 1, 0));
    b.send(Event::close(0, close_ns(t0 + 220)));
    b.run(100);
  };
  Bench d;
  reopened(d, t0);
  expect(throws_mismatch([&] { d.request(1, 1, kDay, 0); }), "oldest waiting CLOSE forced due");
  Bench d2;
  reopened(d2, t0);
  d2.jump((t0 + 221) * kNsPerTick);
  d2.request(3, 1, kTime, t0 + 100);
  d2.request(1, 1, kDay, 0);
  d2.request(2, 1, kDay, 0);
  expect(final_passes(d2), "ninth waiting CLOSE forces nothing");

  // Late closes follow the slots already processed, in stream order
  auto late_pair = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 2));
    b.send(Event::day_order(kInsert, 2, 1, 3));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 3)));
    b.jump((t0 + 5) * kNsPerTick);
    b.model.note_cur_at_least(t0 + 5, b.cycle);
    b.send(Event::close(2));
    b.send(Event::close(3, close_ns(t0 + 4)));
    b.run(100);
  };
  Bench e;
  late_pair(e, t0);
  e.request(3, 1, kTime, t0 + 3);
  e.request(1, 1, kDay, 2);
  e.request(2, 1, kDay, 3);
  expect(final_passes(e), "late closes behind the processed ticks");
  Bench e2;
  late_pair(e2, t0);
  expect(throws_mismatch([&] { e2.request(1, 1, kDay, 2); }), "late CLOSE ahead of a processed tick");
  Bench e3;
  late_pair(e3, t0);
  e3.request(3, 1, kTime, t0 + 3);
  expect(throws_mismatch([&] { e3.request(2, 1, kDay, 3); }), "late closes out of stream order");

  // Waiting closes of one close tick in stream order
  auto same_tick = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 4));
    b.send(Event::day_order(kInsert, 2, 1, 5));
    b.send(Event::close(4, close_ns(t0 + 10)));
    b.send(Event::close(5, close_ns(t0 + 10)));
    b.jump((t0 + 11) * kNsPerTick);
  };
  Bench g;
  same_tick(g, t0);
  g.request(1, 1, kDay, 4);
  g.request(2, 1, kDay, 5);
  expect(final_passes(g), "closes of one tick in stream order");
  Bench g2;
  same_tick(g2, t0);
  expect(throws_mismatch([&] { g2.request(2, 1, kDay, 5); }), "closes of one tick out of stream order");

  // Waiting closes kept across a rebuild, one more closed in FAULT
  auto kept = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::day_order(kInsert, 1, 1, 0));
    b.send(Event::day_order(kInsert, 2, 1, 1));
    b.send(Event::day_order(kInsert, 4, 1, 2));
    b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 30)));
    b.send(Event::close(0, close_ns(t0 + 40)));
    b.send(Event::close(1, close_ns(t0 + 20)));
    b.run(100);
    std::vector<Event> records = {Event::order(kSnapOrder, 1, 1, kDay, 0, 0, 0),
                                  Event::order(kSnapOrder, 2, 1, kDay, 0, 1, 0),
                                  Event::order(kSnapOrder, 4, 1, kDay, 0, 2, 0),
                                  Event::time_order(kSnapOrder, 3, 1, expiry_at(t0 + 30))};
    rebuild_with(b, records, {Event::close(2, close_ns(t0 + 10))});
    b.jump((t0 + 41) * kNsPerTick);
  };
  Bench k;
  kept(k, t0);
  k.request(4, 1, kDay, 2);
  k.request(2, 1, kDay, 1);
  k.request(3, 1, kTime, t0 + 30);
  k.request(1, 1, kDay, 0);
  expect(final_passes(k), "kept waiting closes by close tick after SNAP_END");
  Bench k2;
  kept(k2, t0);
  k2.request(4, 1, kDay, 2);
  expect(throws_mismatch([&] { k2.request(3, 1, kTime, t0 + 30); }), "kept CLOSE held behind a later one");

  // With two buckets, sessions 3 and 5 name bucket 1
  Params two;
  two.sessions = 2;
  Bench s(0, two);
  s.send(Event::day_order(kInsert, 1, 1, 3));
  s.send(Event::day_order(kInsert, 2, 1, 1));
  expect_code(s, Event::close(5), 0, "CLOSE of session 5 with two buckets");
  expect(!s.model.bucket_open(1) && s.model.bucket_open(0), "session 5 closes bucket 1");
  s.request(1, 1, kDay, 1);
  s.request(2, 1, kDay, 1);
  expect(final_passes(s), "orders of sessions 3 and 1 in one bucket");
  expect_code(s, Event::day_order(kInsert, 3, 1, 7), kErrSessionClosed, "DAY order for session 7 after it");
  expect_code(s, Event::close(1), kErrCloseClosed, "CLOSE of bucket 1 after session 5");
}

void fault_close_roll() {
  // CLOSE in FAULT takes effect and its orders come back from the snapshot
  auto setup = [](Bench& b, bool insert) {
    for (unsigned h = 1; h <= 3; ++h) b.send(Event::day_order(kInsert, h, 1, 3));
    b.run(100);
    b.model.enter_fault(b.cycle);
    b.model.note_cur_at_least(b.model.cur_lo(), b.cycle);
    const EventRecord* r = b.send(Event::close(3));
    expect(r->possible == kEffect, "CLOSE in FAULT takes effect");
    if (insert) expect_code(b, Event::day_order(kInsert, 9, 1, 2), kErrRecovering, "INSERT in FAULT");
    b.model.rebuild_request(b.cycle);
    b.run(1000);
    b.model.rebuild_ready(b.cycle);
    b.send(Event::raw(kSnapBegin));
    for (unsigned h = 1; h <= 3; ++h) b.send(Event::order(kSnapOrder, h, 1, kDay, 0, 3, 0));
    b.send(Event::raw(kSnapEnd));
    b.run(100);
  };
  Bench a;
  setup(a, false);
  for (unsigned h = 1; h <= 3; ++h) a.request(h, 1, kDay, 3);
  expect(final_passes(a), "CLOSE in FAULT drains after the rebuild");

  Bench c;
  setup(c, true);
  expect(!final_passes(c), "orders of a CLOSE in FAULT must be requested");

  // ROLL in FAULT moves the date list into its bucket
  Bench d;
  d.send(Event::gtd_order(kInsert, 5, 1, 1));
  d.send(Event::close(2));
  d.run(100);
  d.model.enter_fault(d.cycle);
  d.model.note_cur_at_least(d.model.cur_lo(), d.cycle);
  const EventRecord* r = d.send(Event::roll(1, 2));
  expect(r->possible == kEffect && d.model.date() == 1 && d.model.bucket_open(2), "ROLL in FAULT takes effect");
  d.model.rebuild_request(d.cycle);
  r = d.send(Event::close(2, close_ns(d.now_tick() + 4)));
  expect(r->possible == kEffect && !d.model.bucket_open(2), "CLOSE during clearing takes effect");
  d.run(1000);
  d.model.rebuild_ready(d.cycle);
  d.send(Event::raw(kSnapBegin));
  r = d.send(Event::order(kSnapOrder, 5, 1, kGtd, 0, 2, 1));
  expect(r->possible == kEffect, "GTD record for D filed under the bucket its ROLL named");
  d.send(Event::raw(kSnapEnd));
  d.run(100);
  expect(throws_mismatch([&] { d.request(5, 1, kGtd, 1); }), "waiting CLOSE list before its close tick");
  d.jump((d.now_tick() + 5) * kNsPerTick);
  d.request(5, 1, kGtd, 1);
  expect(final_passes(d), "CLOSE during the rebuild waits for its close tick");
}

void stale_defer() {
  // A CANCEL in the reply's cycle is applied ahead of the stale-reject
  auto sent = [](Bench& b, uint64_t& t0) {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 5, 1, expiry_at(t0 + 2)));
    b.jump((t0 + 3) * kNsPerTick);
    return b.request(5, 1, kTime, t0 + 2);
  };
  uint64_t t0;
  Bench a;
  uint32_t id = sent(a, t0);
  a.send(Event::remove(kCancel, 5, 1));
  a.reply(id, false);
  CounterView view = a.model.counters();
  expect(view.events.lo == 2 && view.events.hi == 2 && view.stale.hi == 0, "CANCEL ahead of its stale-reject");
  expect(final_passes(a), "cancelled order leaves with the stale-reject");

  // An event after the reply is stale
  Bench c;
  id = sent(c, t0);
  c.reply(id, false);
  c.send(Event::remove(kFill, 5, 1));
  expect(c.model.record(c.model.events_seen() - 1).possible == kStale, "FILL after the stale-reject is stale");
  expect_code(c, Event::time_order(kInsert, 5, 2, expiry_at(c.now_tick() + 30)), 0, "handle free after a stale-reject");

  // An AMEND ahead of the stale-reject keeps the order filed
  Bench d;
  id = sent(d, t0);
  d.send(Event::time_order(kAmend, 5, 1, expiry_at(t0 + 40)));
  d.reply(id, false);
  CounterView amended = d.model.counters();
  expect(amended.events.lo == 2 && amended.stale.hi == 0, "AMEND ahead of its stale-reject takes effect");
  d.jump((t0 + 41) * kNsPerTick);
  expect(!final_passes(d), "amended order is owed at its new expiry");
  d.request(5, 1, kTime, t0 + 40);
  expect(final_passes(d), "amended order requested again");

  // An accept in the event's cycle goes first
  Bench e;
  id = sent(e, t0);
  e.send(Event::time_order(kAmend, 5, 1, expiry_at(t0 + 40)));
  e.reply(id, true);
  e.jump((t0 + 41) * kNsPerTick);
  expect(final_passes(e), "accept removes the amended order");
}

void dated_records() {
  // Yesterday's DAY orders wait in the previous list, today's in the bucket
  auto setup = [](Bench& b, bool drained) {
    b.send(Event::day_order(kInsert, 1, 1, 3));
    b.send(Event::day_order(kInsert, 2, 1, 3));
    b.send(Event::close(3));
    if (drained) {
      b.request(1, 1, kDay, 3);
      b.request(2, 1, kDay, 3);
    }
    b.send(Event::roll(1, 3));
    b.send(Event::day_order(kInsert, 3, 1, 3));
    b.run(100);
    std::vector<Event> records;
    if (!drained) records.push_back(Event::order(kSnapOrder, 1, 1, kDay, 0, 3, 0));
    records.push_back(Event::order(kSnapOrder, 2, 1, kDay, 0, 3, 0));
    records.push_back(Event::order(kSnapOrder, 3, 1, kDay, 0, 3, 1));
    rebuild_with(b, records);
  };
  Bench a;
  setup(a, false);
  a.request(1, 1, kDay, 3);
  expect(throws_mismatch([&] { a.request(3, 1, kDay, 3); }), "today's DAY record stays in its open bucket");
  Bench c;
  setup(c, false);
  c.request(1, 1, kDay, 3);
  c.request(2, 1, kDay, 3);
  c.send(Event::close(3));
  c.request(3, 1, kDay, 3);
  expect(final_passes(c), "yesterday's records in the previous list, today's at the next CLOSE");

  Bench d;
  setup(d, true);
  expect(throws_mismatch([&] { d.request(2, 1, kDay, 3); }), "record of a drained list is not filed back");
  Bench e;
  setup(e, true);
  e.request(2, 1, kDay, 3, true);
  expect(final_passes(e), "record of a drained list is overdue");

  // A GTD record at or before D goes to the bucket its ROLL named
  Bench g;
  g.send(Event::gtd_order(kInsert, 7, 1, 1));
  g.send(Event::gtd_order(kInsert, 8, 1, 2));
  g.send(Event::close(3));
  g.send(Event::roll(1, 3));
  g.send(Event::close(3));
  g.run(100);
  rebuild_with(g, {Event::order(kSnapOrder, 7, 1, kGtd, 0, 3, 1), Event::order(kSnapOrder, 8, 1, kGtd, 0, 0, 2)});
  g.request(7, 1, kGtd, 1);
  g.send(Event::roll(2, 3));
  g.send(Event::close(3));
  g.request(8, 1, kGtd, 2);
  expect(final_passes(g), "GTD records filed by session and by date");

  // Records a snapshot rejects by date
  Bench k;
  k.run(100);
  k.model.enter_fault(k.cycle);
  k.model.note_cur_at_least(k.model.cur_lo(), k.cycle);
  k.model.rebuild_request(k.cycle);
  k.run(1000);
  k.model.rebuild_ready(k.cycle);
  k.send(Event::raw(kSnapBegin));
  expect_code(k, Event::order(kSnapOrder, 1, 1, kGtd, 0, 0, 0), kErrDateRange, "GTD record for D before any ROLL");
  expect_code(k, Event::order(kSnapOrder, 2, 1, kDay, 0, 0, 1), kErrDateRange, "DAY record dated after D");
  expect_code(k, Event::order(kSnapOrder, 3, 1, kDay, 0, 0, 0xFFFF), 0, "DAY record dated before D");
  expect_code(k, Event::order(kSnapOrder, 4, 1, kGtd, 0, 0, 1), 0, "GTD record for D+1");
}

// Orders taken off a CLOSE list and not committed are filed back into it
void kept_lists() {
  Bench b;
  for (unsigned h = 1; h <= 4; ++h) b.send(Event::day_order(kInsert, h, 1, 2));
  b.send(Event::close(2));
  b.request(1, 1, kDay, 2);
  b.run(50);
  std::vector<Event> records;
  for (unsigned h = 2; h <= 4; ++h) records.push_back(Event::order(kSnapOrder, h, 1, kDay, 0, 2, 0));
  rebuild_with(b, records);
  expect(throws_mismatch([&] { b.request(2, 1, kDay, 2, true); }), "taken-off order sent as overdue");
  Bench c;
  for (unsigned h = 1; h <= 4; ++h) c.send(Event::day_order(kInsert, h, 1, 2));
  c.send(Event::close(2));
  c.request(1, 1, kDay, 2);
  c.run(50);
  rebuild_with(c, records);
  for (unsigned h = 2; h <= 4; ++h) c.request(h, 1, kDay, 2);
  expect(final_passes(c) && c.model.expected_pool() == 25, "CLOSE list finished after the rebuild, pool back");
}

void due_lists() {
  Bench b;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  b.send(Event::time_order(kInsert, 2, 1, expiry_at(t0 + 2)));
  b.send(Event::time_order(kInsert, 3, 1, expiry_at(t0 + 3)));
  b.send(Event::day_order(kInsert, 4, 1, 1));
  b.send(Event::day_order(kInsert, 5, 1, 1));
  auto exact = [&](uint64_t lists, const Request* on_port, const char* what) {
    Counter c = b.model.due_lists(b.cycle, on_port);
    if (c.lo != lists || c.hi != lists) std::printf("  due lists %s, expected %lu\n", c.text().c_str(), (unsigned long)lists);
    expect(c.lo == lists && c.hi == lists, what);
  };
  b.run(100);
  exact(0, nullptr, "no due list before the ticks");
  b.jump((t0 + 3) * kNsPerTick);
  b.model.note_cur_at_least(t0 + 3, b.cycle);
  exact(2, nullptr, "two tick lists due");
  b.send(Event::close(1));
  b.run(100);
  exact(3, nullptr, "late CLOSE adds its list");
  b.request(1, 1, kTime, uint32_t(t0 + 2));
  exact(3, nullptr, "list with one request left stays");
  Request last{1, kTime, 0, 2, 1, uint32_t(t0 + 2)};
  exact(2, &last, "last request on the port retires its list");
  b.request(2, 1, kTime, uint32_t(t0 + 2));
  b.request(3, 1, kTime, uint32_t(t0 + 3));
  b.request(4, 1, kDay, 1);
  exact(1, nullptr, "CLOSE list with its last order waiting");
  b.request(5, 1, kDay, 1);
  exact(0, nullptr, "every list retired");

  // A CLOSE whose tick is ahead is not due yet
  b.send(Event::day_order(kInsert, 6, 1, 2));
  b.send(Event::close(2, close_ns(t0 + 50)));
  b.run(100);
  exact(0, nullptr, "waiting CLOSE is not a due list");
}


// With the pool empty at SNAP_BEGIN a record that needs the overdue list is turned away
void pool_empty_snapshot() {
  Bench b;
  b.send(Event::day_order(kInsert, 1, 1, 1));
  b.run(100);
  b.model.enter_fault(b.cycle);
  b.model.note_cur_at_least(b.model.cur_lo(), b.cycle);
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned k = 0; k < 8; ++k) b.send(Event::close(k));
    b.send(Event::roll(round + 1, 4));
  }
  expect(b.model.expected_pool() == 0, "three rounds of closes in FAULT empty the pool");
  b.model.rebuild_request(b.cycle);
  b.run(1000);
  b.model.rebuild_ready(b.cycle);
  b.send(Event::raw(kSnapBegin));
  expect(!b.model.overdue_list(), "no overdue list from an empty pool");
  expect_code(b, Event::order(kSnapOrder, 1, 1, kDay, 0, 1, 0), kErrSnapMisplaced, "DAY record of a lost list");
  expect_code(b, Event::order(kSnapOrder, 2, 1, kDay, 0, 5, 3), 0, "today's DAY record in its open bucket");
  expect_code(b, Event::order(kSnapOrder, 3, 1, kDay, 0, 6, 2), 0, "yesterday's DAY record in the previous list");
  expect_code(b, Event::order(kSnapOrder, 4, 1, kGtd, 0, 4, 1), kErrSnapMisplaced, "GTD record of a lost list");
  expect_code(b, Event::order(kSnapOrder, 5, 1, kGtd, 0, 0, 9), 0, "GTD record ahead");
  b.send(Event::raw(kSnapEnd));
  b.run(100);
  b.request(3, 1, kDay, 6);
  expect(throws_mismatch([&] { b.request(1, 1, kDay, 1, true); }), "no overdue request without an overdue list");

  Bench c;
  c.run(100);
  c.model.enter_fault(c.cycle);
  c.model.note_cur_at_least(c.model.cur_lo(), c.cycle);
  c.model.rebuild_request(c.cycle);
  c.run(1000);
  c.model.rebuild_ready(c.cycle);
  c.send(Event::raw(kSnapBegin));
  expect(c.model.overdue_list() && c.model.expected_pool() == 23, "the overdue list is taken from the pool");
}

// The event that met the error holds a log entry
void fault_log() {
  Bench b;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 500)));
  for (int k = 0; k < 15; ++k) b.send(Event::raw(0));
  b.send(Event::remove(kCancel, 1, 1));
  uint64_t hit = b.model.events_seen() - 1;
  b.run(30);
  b.model.enter_fault(b.cycle, int64_t(hit));
  expect(b.model.record(hit).possible == kRejected && b.model.record(hit).code == kErrRecovering,
         "the hit event is rejected with RECOVERING");
  expect(b.model.log_occupancy() == 16 && b.model.errlog_lost() == 0, "the hit event fills the last log place");
  expect_code(b, Event::remove(kFill, 1, 1), kErrRecovering, "FILL in FAULT");
  b.send(Event::raw(0));
  expect(b.model.errlog_lost() == 2, "entries behind the hit event are lost");
}

// Error log check windows against pops

bool counted(const Counter& c, uint64_t lo, uint64_t hi) {
  if (c.lo == lo && c.hi == hi) return true;
  std::printf("  got %s, expected %lu..%lu\n", c.text().c_str(), (unsigned long)lo, (unsigned long)hi);
  return false;
}

// A full log, then one entry with its last beat at t and a pop set up at t + k
Counter lost_after_pop(bool live, uint64_t k) {
  Bench b;
  uint64_t t0 = b.now_tick();
  if (live) b.send(Event::time_order(kInsert, 7, 1, expiry_at(t0 + 500)));
  for (int n = 0; n < 16; ++n) b.send(Event::raw(0));
  b.run(100);
  const EventRecord* r = b.send(live ? Event::time_order(kInsert, 7, 2, expiry_at(t0 + 600)) : Event::raw(0));
  uint64_t t = r->cycle;
  b.model.log_popped(t + k + 1);
  b.run(200);
  return b.model.errlog_lost(b.cycle);
}

void errlog_windows() {
  expect(counted(lost_after_pop(false, 14), 0, 0), "pop set up at t+14 is seen by a queue-head entry");
  expect(counted(lost_after_pop(false, 15), 0, 1), "pop set up at t+15 is inside the window");
  expect(counted(lost_after_pop(false, 71), 0, 1), "pop set up at t+71 is inside the window");
  expect(counted(lost_after_pop(false, 72), 1, 1), "pop set up at t+72 comes after the window");
  expect(counted(lost_after_pop(true, 19), 0, 0), "pop set up at t+19 is seen by HANDLE_LIVE");
  expect(counted(lost_after_pop(true, 20), 0, 1), "pop set up at t+20 is inside the HANDLE_LIVE window");
  expect(counted(lost_after_pop(true, 76), 0, 1), "pop set up at t+76 is inside the HANDLE_LIVE window");
  expect(counted(lost_after_pop(true, 77), 1, 1), "pop set up at t+77 comes after the HANDLE_LIVE window");

  // The worked example of the specification, t = 100 and 102 there
  for (uint64_t setup : {10u, 25u}) {
    Bench b;
    uint64_t t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 7, 1, expiry_at(t0 + 500)));
    for (int n = 0; n < 16; ++n) b.send(Event::raw(0));
    b.run(100);
    uint64_t t = b.send(Event::raw(0))->cycle;
    b.send(Event::time_order(kInsert, 7, 2, expiry_at(t0 + 600)));
    b.model.log_popped(t + setup + 1);
    b.run(200);
    if (setup == 10) {
      expect(counted(b.model.errlog_lost(b.cycle), 1, 1), "pop before both windows keeps the OPCODE entry");
      expect(counted(b.model.log_level(b.cycle), 16, 16), "the log is full again");
    } else {
      expect(counted(b.model.errlog_lost(b.cycle), 1, 2), "pop inside both windows loses one or two");
      expect(counted(b.model.log_level(b.cycle), 15, 16), "the pop freed a slot that may stay free");
    }
  }

  // Reads inside the window of an entry that meets a full log
  Bench c;
  for (int n = 0; n < 16; ++n) c.send(Event::raw(0));
  c.run(100);
  uint64_t t = c.send(Event::raw(0))->cycle;
  expect(counted(c.model.errlog_lost(t + 15), 0, 0), "no entry checked before t+15");
  expect(counted(c.model.errlog_lost(t + 16), 0, 1), "CNT_ERRLOG_LOST open inside the window");
  expect(counted(c.model.errlog_lost(t + 73), 1, 1), "the entry is lost once its window has closed");

  // A pop of an empty log does nothing
  Bench d;
  d.model.log_popped(d.cycle + 1);
  d.run(10);
  for (int n = 0; n < 17; ++n) d.send(Event::raw(0));
  d.run(100);
  expect(d.model.log_occupancy() == 16 && d.model.errlog_lost() == 1, "pop of an empty log frees nothing");

  // A HANDLE_LIVE entry may follow the entry of a younger event
  Bench e;
  uint64_t t0 = e.now_tick();
  e.send(Event::time_order(kInsert, 9, 1, expiry_at(t0 + 500)));
  Event live = Event::time_order(kInsert, 9, 2, expiry_at(t0 + 600));
  uint64_t live_index = e.send(live)->index;
  uint64_t younger = e.send(Event::raw(0x0Fu))->index;
  e.run(200);
  auto info = [](const Event& ev, unsigned code) {
    return uint32_t(1u << 31 | code << 24 | ev.opcode() << 16 | ev.cls() << 12 | ev.session() << 8 | ev.gen());
  };
  auto order = [](const Event& ev) { return uint32_t(ev.date() << 16 | ev.handle()); };
  Event raw = Event::raw(0x0Fu);
  expect(!throws_mismatch([&] {
           e.model.on_log_entry(younger, kErrOpcode, info(raw, kErrOpcode), order(raw));
           e.model.log_popped(e.cycle + 1);
           e.run(3);
           e.model.on_log_entry(live_index, kErrHandleLive, info(live, kErrHandleLive), order(live));
           e.model.log_popped(e.cycle + 1);
         }),
         "HANDLE_LIVE entry behind a younger OPCODE entry");
}

// The overdue list stays out of the pool until it retires
void overdue_pool() {
  auto faulted = [](Bench& b) {
    b.model.enter_fault(b.cycle);
    b.model.note_cur_at_least(b.model.cur_lo(), b.cycle);
    b.model.rebuild_request(b.cycle);
    b.run(1000);
    b.model.rebuild_ready(b.cycle);
  };
  Bench b;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 500)));
  b.run(100);
  faulted(b);
  expect(counted(b.model.pool(b.cycle), 24, 24), "POOL before SNAP_BEGIN");
  b.send(Event::raw(kSnapBegin));
  expect(counted(b.model.pool(b.cycle), 23, 23), "POOL one less during the snapshot");
  b.send(Event::order(kSnapOrder, 1, 1, kTime, expiry_at(t0 + 500), 0, 0));
  b.send(Event::order(kSnapOrder, 2, 1, kTime, expiry_at(t0 - 5), 0, 0));
  b.send(Event::order(kSnapOrder, 3, 1, kTime, expiry_at(t0 - 3), 0, 0));
  expect(counted(b.model.due_lists(b.cycle, nullptr), 0, 0), "LEVELS leaves the overdue list out in the snapshot");
  b.send(Event::raw(kSnapEnd));
  b.run(100);
  expect(counted(b.model.pool(b.cycle), 23, 23), "POOL one less after SNAP_END");
  expect(counted(b.model.due_lists(b.cycle, nullptr), 1, 1), "LEVELS counts the overdue list after SNAP_END");
  b.request(2, 1, kTime, uint32_t(t0 - 5), true);
  b.run(10);
  Request last{1, kTime, 1, 3, 1, uint32_t(t0 - 3)};
  expect(counted(b.model.pool(b.cycle), 23, 23), "POOL one less with an overdue record owed");
  expect(counted(b.model.pool(b.cycle, &last), 23, 24), "the last overdue request on the port");
  b.request(3, 1, kTime, uint32_t(t0 - 3), true);
  expect(counted(b.model.pool(b.cycle), 23, 23), "POOL one less in the cycle of the last commit");
  expect(counted(b.model.pool(b.cycle + 1), 24, 24), "POOL counts the list a cycle after it retires");
  expect(counted(b.model.due_lists(b.cycle, nullptr), 0, 0), "LEVELS drops the retired overdue list");
  expect(final_passes(b) && b.model.expected_pool() == 24, "overdue list back at the end");

  // An empty overdue list returns before the first request is committed
  Bench c;
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 3)));
  c.run(100);
  faulted(c);
  c.send(Event::raw(kSnapBegin));
  c.send(Event::order(kSnapOrder, 1, 1, kTime, expiry_at(t0 + 3), 0, 0));
  c.send(Event::raw(kSnapEnd));
  c.run(100);
  expect(counted(c.model.pool(c.cycle), 23, 24), "an empty overdue list may be back after SNAP_END");
  c.jump((t0 + 3) * kNsPerTick);
  c.model.note_cur_at_least(t0 + 3, c.cycle);
  c.request(1, 1, kTime, uint32_t(t0 + 3));
  expect(counted(c.model.pool(c.cycle), 24, 24), "the empty overdue list is back by the first request");

  // A fault during the snapshot keeps the list for the next rebuild
  Bench d;
  d.run(100);
  faulted(d);
  d.send(Event::raw(kSnapBegin));
  d.run(100);
  d.model.enter_fault(d.cycle);
  d.model.rebuild_request(d.cycle);
  d.run(1000);
  d.model.rebuild_ready(d.cycle);
  expect(counted(d.model.pool(d.cycle), 23, 23), "the kept overdue list stays out");
  d.send(Event::raw(kSnapBegin));
  expect(d.model.overdue_list() && counted(d.model.pool(d.cycle), 23, 23), "the second SNAP_BEGIN takes no list");
  d.send(Event::raw(kSnapEnd));
  expect(final_passes(d) && d.model.expected_pool() == 24, "the kept list returns after the second rebuild");
}

// A duplicate record that needs the overdue list
void snap_duplicate() {
  Bench b;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 7, 1, expiry_at(t0 + 100)));
  b.run(100);
  b.model.enter_fault(b.cycle);
  b.model.note_cur_at_least(b.model.cur_lo(), b.cycle);
  b.model.rebuild_request(b.cycle);
  b.run(1000);
  b.model.rebuild_ready(b.cycle);
  b.send(Event::raw(kSnapBegin));
  expect_code(b, Event::order(kSnapOrder, 7, 1, kTime, expiry_at(t0 + 100), 0, 0), 0, "first record back on the wheel");
  expect_code(b, Event::order(kSnapOrder, 7, 2, kTime, expiry_at(t0 - 5), 0, 0), kErrHandleLive,
              "duplicate due record with an overdue list");
  b.send(Event::raw(kSnapEnd));
  b.run(100);
  expect(throws_mismatch([&] { b.request(7, 2, kTime, uint32_t(t0 - 5), true); }), "no request for the duplicate");

  Bench c;
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 7, 1, expiry_at(t0 + 100)));
  c.run(100);
  c.model.enter_fault(c.cycle);
  c.model.note_cur_at_least(c.model.cur_lo(), c.cycle);
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned k = 0; k < 8; ++k) c.send(Event::close(k));
    c.send(Event::roll(round + 1, 4));
  }
  c.model.rebuild_request(c.cycle);
  c.run(1000);
  c.model.rebuild_ready(c.cycle);
  c.send(Event::raw(kSnapBegin));
  expect(!c.model.overdue_list(), "no overdue list from an empty pool");
  expect_code(c, Event::order(kSnapOrder, 7, 1, kTime, expiry_at(t0 + 100), 0, 0), 0, "first record back on the wheel");
  expect_code(c, Event::order(kSnapOrder, 7, 2, kTime, expiry_at(t0 - 5), 0, 0), kErrSnapMisplaced,
              "duplicate due record without an overdue list");
  expect_code(c, Event::order(kSnapOrder, 8, 1, kTime, expiry_at(t0 - 5), 0, 0), kErrSnapMisplaced,
              "due record of a tick with no waiting list");
  c.send(Event::raw(kSnapEnd));
  c.run(100);
  expect(throws_mismatch([&] { c.request(7, 2, kTime, uint32_t(t0 - 5)); }), "no request for the turned-away record");
}

void time_keys() {
  Model m;
  const uint64_t h = 1ull << 26, cur = 3 * h + 1000;
  expect(m.time_key(cur - 1, cur) == cur - 1, "key of a tick just behind cur");
  expect(m.time_key(cur - h + 1, cur) == cur - h + 1, "key of a tick H-1 behind cur");
  expect(m.time_key(cur - h, cur) == cur, "key of a tick H behind cur");
  expect(m.time_key(cur - h - 5, cur) == cur - 5, "key of a tick H+5 behind cur");
  expect(m.time_key(cur + 7, cur) == cur + 7, "key of a tick ahead");
}

// Key bits outside the session or date field must be 0
void session_keys() {
  Bench b;
  b.send(Event::day_order(kInsert, 1, 1, 2));
  b.send(Event::gtd_order(kInsert, 2, 1, 1));
  b.send(Event::close(2));
  expect(throws_mismatch([&] { b.request(1, 1, kDay, 2 | 1u << 8); }), "DAY key with a bit above the session");
  b.request(1, 1, kDay, 2);
  b.send(Event::roll(1, 2));
  b.send(Event::close(2));
  expect(throws_mismatch([&] { b.request(2, 1, kGtd, 1 | 1u << 16); }), "GTD key with a bit above the date");
  b.request(2, 1, kGtd, 1);
  expect(final_passes(b), "clean DAY and GTD keys");

  Bench c;
  c.send(Event::day_order(kInsert, 5, 1, 3));
  c.send(Event::close(3));
  c.request(5, 1, kDay, 3);
  c.send(Event::roll(1, 3));
  c.run(100);
  rebuild_with(c, {Event::order(kSnapOrder, 5, 1, kDay, 0, 3, 0)});
  expect(throws_mismatch([&] { c.request(5, 1, kDay, 3 | 1u << 31, true); }), "overdue DAY key with bit 31 set");
}

uint32_t log_info(const Event& ev, unsigned code) {
  return uint32_t(1u << 31 | code << 24 | ev.opcode() << 16 | ev.cls() << 12 | ev.session() << 8 | ev.gen());
}

uint32_t log_order(const Event& ev) { return uint32_t(ev.date() << 16 | ev.handle()); }

// Fields, reserved bits and order of error log entries
void log_entries() {
  Bench b;
  Model& m = b.model;
  std::vector<Event> heads;
  std::vector<uint64_t> indices;
  for (unsigned k = 0; k < 4; ++k) {
    heads.push_back(Event::order(kInsert, 0x1234 + k, 0x56, kDay, 0, 5, 0x789A));
    b.run(1);
    indices.push_back(m.on_beat(heads.back().beat0, true, b.cycle)->index);
  }
  Event second = Event::order(kAmend, 0x4321, 0x65, kGtd, 0, 2, 0x0BCD);
  b.run(1);
  m.on_beat(second.beat0, false, b.cycle);
  b.run(1);
  uint64_t tail = m.on_beat(0, false, b.cycle)->index;
  b.run(1);
  m.on_beat(0, true, b.cycle);
  uint64_t older = b.send(Event::raw(0x3Au))->index;
  uint64_t younger = b.send(Event::raw(0x2Bu))->index;
  b.run(200);

  Event bad = heads[0];
  bad.beat0 ^= 1u << 8;
  expect(throws_mismatch([&] { m.on_log_entry(indices[0], kErrFraming, log_info(bad, kErrFraming), log_order(bad)); }),
         "FRAMING entry with a handle other than its beat's");
  expect(throws_mismatch([&] {
           m.on_log_entry(indices[1], kErrFraming, log_info(heads[1], kErrFraming) & ~(1u << 31), log_order(heads[1]));
         }),
         "entry without the valid bit");
  expect(throws_mismatch([&] {
           m.on_log_entry(indices[2], kErrFraming, log_info(heads[2], kErrFraming) | 1u << 11, log_order(heads[2]));
         }),
         "entry with reserved bit 11 set");
  expect(!throws_mismatch([&] {
           m.on_log_entry(indices[3], kErrFraming, log_info(heads[3], kErrFraming), log_order(heads[3]));
           m.on_log_entry(tail, kErrFraming, log_info(second, kErrFraming), log_order(second));
         }),
         "FRAMING entries copy beat 0 of the dropped event");

  Event raw_older = Event::raw(0x3Au), raw_younger = Event::raw(0x2Bu);
  expect(throws_mismatch([&] {
           m.on_log_entry(younger, kErrOpcode, log_info(raw_younger, kErrOpcode), log_order(raw_younger));
           m.on_log_entry(older, kErrOpcode, log_info(raw_older, kErrOpcode), log_order(raw_older));
         }),
         "OPCODE entries out of event order");
}
// First cycle of tick t or a later one that is more than 70 cycles ahead
uint64_t edge_ahead(Bench& b, uint64_t& t) {
  for (;; ++t) {
    while (b.model.timeline().crossing(t) == kNever) b.run(50);
    uint64_t edge = b.model.timeline().crossing(t);
    if (edge > b.cycle + 70) return edge;
  }
}

// The last beat taken exactly 64 cycles before time_ns reaches a tick
void tick_edge_margin() {
  for (uint64_t margin : {64u, 63u}) {
    Bench b(5000);
    uint64_t t = b.now_tick() + 1;
    uint64_t edge = edge_ahead(b, t);
    b.run(edge - margin - 2 - b.cycle);
    const EventRecord* r = b.send(Event::time_order(kInsert, 1, 1, expiry_at(t)));
    expect(r->cycle + margin == edge, "insert placed against the tick edge");
    expect(r->possible == (margin == 64 ? kEffect : kEffect | kRejected),
           margin == 64 ? "insert 64 cycles before its tick edge is filed" : "insert 63 cycles before is undecided");
  }

  for (uint64_t margin : {64u, 63u}) {
    Bench b(5000);
    b.send(Event::day_order(kInsert, 1, 1, 1));
    uint64_t next_tick = b.now_tick() + 2;
    uint64_t edge = edge_ahead(b, next_tick);
    uint64_t close_tick = next_tick - 1;
    b.send(Event::time_order(kInsert, 2, 1, expiry_at(next_tick)));
    b.run(edge - margin - 2 - b.cycle);
    b.send(Event::close(1, close_ns(close_tick)));
    b.jump((close_tick + 3) * kNsPerTick);
    bool early = throws_mismatch([&] { b.request(2, 1, kTime, uint32_t(close_tick + 1)); });
    expect(early == (margin == 64), margin == 64 ? "CLOSE 64 cycles before the next tick edge is on time"
                                                 : "CLOSE 63 cycles before the next tick edge may be late");
  }
}

bool throws_stimulus(const std::function<void()>& body) {
  try {
    body();
  } catch (const StimulusError&) {
    return true;
  }
  return false;
}

// h=1 g=1 requested and not yet answered, then an INSERT of h=1 g=2 for
// tick t0+40 whose last beat comes gap cycles ahead of the reply
struct HeldBench {
  Bench b{5000};
  uint64_t t0 = 0;
  uint32_t first = 0;
  uint64_t insert = 0;

  HeldBench(uint64_t gap, bool accept) {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
    b.run(450);
    first = b.request(1, 1, kTime, uint32_t(t0 + 2));
    b.send(Event::time_order(kInsert, 1, 2, expiry_at(t0 + 40)));
    insert = b.model.events_seen() - 1;
    b.run(gap);
    b.reply(first, accept);
  }

  const EventRecord& record() { return b.model.record(insert); }

  void log_refusal() {
    Event e = record().event;
    b.model.on_log_entry(insert, kErrHandleLive, log_info(e, kErrHandleLive), log_order(e));
  }

  bool passes(bool requested) {
    b.jump((t0 + 41) * kNsPerTick);
    if (requested && throws_mismatch([&] { b.reply(b.request(1, 2, kTime, uint32_t(t0 + 40)), true); })) return false;
    return final_passes(b);
  }
};

void insert_before_accept() {
  Bench probe(5000);
  uint64_t t0 = probe.now_tick();
  probe.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  probe.run(450);
  probe.request(1, 1, kTime, uint32_t(t0 + 2));
  const EventRecord* r = probe.send(Event::time_order(kInsert, 1, 2, expiry_at(t0 + 40)));
  expect(r->possible == kRejected && r->code == kErrHandleLive, "INSERT ahead of the accept is refused until it comes");

  HeldBench early(3, true);
  expect(early.record().possible == kEffect && early.b.model.handle_live(1), "accept 3 cycles after the INSERT files it");
  expect(early.passes(true), "... and the new order is requested");
  HeldBench early_missing(3, true);
  expect(!early_missing.passes(false), "... and a missing request is caught");

  for (uint64_t gap : {4u, 40u, 64u}) {
    std::string at = " (accept " + std::to_string(gap) + " cycles after)";
    HeldBench filed(gap, true);
    expect(filed.record().possible == (kEffect | kRejected), "INSERT racing the accept is undecided" + at);
    expect(filed.passes(true), "a request for the new order files it" + at);
    HeldBench refused(gap, true);
    refused.log_refusal();
    expect(refused.passes(false), "a HANDLE_LIVE entry refuses it" + at);
    HeldBench neither(gap, true);
    expect(!neither.passes(false), "neither a request nor an entry is caught" + at);
  }

  HeldBench late(65, true);
  expect(late.record().possible == kRejected, "accept 65 cycles after the INSERT leaves it refused");
  expect(!late.passes(true), "... and a request for the new order is caught");
  HeldBench late_logged(65, true);
  late_logged.log_refusal();
  expect(late_logged.passes(false), "... and its entry is logged");

  HeldBench stale(2, false);
  expect(stale.record().possible == kRejected, "a stale-reject right after the INSERT leaves it refused");
  stale.log_refusal();
  expect(stale.passes(false), "... and nothing of g=2 is requested");
}

// h=1 g=1 rests at tick t0+40 while an AMEND moves it to the first tick
// edge more than 70 cycles ahead, margin cycles before that edge
struct NearBench {
  Bench b{5000};
  uint64_t t0 = 0;
  uint64_t tick = 0;
  uint64_t amend = 0;

  NearBench(uint64_t margin, unsigned gen = 1) {
    t0 = b.now_tick();
    b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 40)));
    tick = t0 + 2;
    uint64_t edge = edge_ahead(b, tick);
    b.run(edge - margin - 2 - b.cycle);
    b.send(Event::time_order(kAmend, 1, gen, expiry_at(tick)));
    amend = b.model.events_seen() - 1;
  }

  const EventRecord& record() { return b.model.record(amend); }

  void log_elapsed() {
    Event e = record().event;
    b.model.on_log_entry(amend, kErrElapsed, log_info(e, kErrElapsed), log_order(e));
  }

  // Requests for the new tick and then the old one, each only if asked
  bool passes(bool moved, bool kept) {
    b.jump((t0 + 41) * kNsPerTick);
    if (moved && throws_mismatch([&] { b.reply(b.request(1, 1, kTime, uint32_t(tick)), true); })) return false;
    if (kept && throws_mismatch([&] { b.reply(b.request(1, 1, kTime, uint32_t(t0 + 40)), true); })) return false;
    return final_passes(b);
  }
};

void amend_near_cur() {
  NearBench on_time(64);
  expect(on_time.record().possible == kEffect, "AMEND 64 cycles before its tick edge is filed");
  expect(on_time.passes(true, false), "... and requested at the new tick only");
  NearBench on_time_old(64);
  expect(!on_time_old.passes(true, true), "... and the old filing is gone");

  for (uint64_t margin : {63u, 30u, 4u}) {
    std::string at = " (" + std::to_string(margin) + " cycles before the edge)";
    NearBench near(margin);
    expect(near.record().possible == (kEffect | kRejected) && near.record().code == kErrElapsed,
           "AMEND near cur is undecided" + at);
    expect(near.passes(true, false), "a request at the new tick decides it filed" + at);
    NearBench both(margin);
    expect(!both.passes(true, true), "... after which the old filing may not be requested" + at);
    NearBench elapsed(margin);
    elapsed.log_elapsed();
    expect(elapsed.passes(false, true), "an ELAPSED entry keeps the old filing" + at);
    NearBench elapsed_missing(margin);
    elapsed_missing.log_elapsed();
    expect(!elapsed_missing.passes(false, false), "... which must then be requested" + at);
    NearBench kept(margin);
    expect(!throws_mismatch([&] { kept.b.jump((kept.t0 + 3) * kNsPerTick); }), "time passes the new tick" + at);
    kept.b.run(100);
    expect(!kept.passes(false, true), "no request at the new tick and no entry is caught" + at);
  }

  NearBench stale(30, 2);
  expect(stale.record().possible == (kStale | kRejected), "stale AMEND near cur is ELAPSED or stale");
  expect(stale.passes(false, true), "... and the order stays where it was");
  CounterView view = stale.b.model.counters();
  expect(view.stale.lo == 1 && view.stale.hi == 1 && view.rejected.hi == 0, "... counted stale without an entry");

  Bench due(5000);
  uint64_t t0 = due.now_tick();
  due.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 2)));
  uint64_t tick = t0 + 3;
  uint64_t edge = edge_ahead(due, tick);
  due.run(edge - 30 - 2 - due.cycle);
  expect(due.now_tick() >= t0 + 2, "the first order is due");
  expect(throws_stimulus([&] { due.send(Event::time_order(kAmend, 1, 1, expiry_at(tick))); }),
         "AMEND near cur of a due order is left to the test");
}

void rebuild_req() {
  Bench b(5000);
  Model& m = b.model;
  uint64_t t0 = b.now_tick();
  b.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 3)));
  b.send(Event::day_order(kInsert, 2, 1, 4));
  expect(!m.rebuild_request(b.cycle) && !m.clearing() && !m.fault(), "REBUILD_REQ outside FAULT does nothing");
  expect_code(b, Event::time_order(kInsert, 3, 1, expiry_at(t0 + 9)), 0, "events are still filed");
  b.jump((t0 + 10) * kNsPerTick);
  b.reply(b.request(1, 1, kTime, uint32_t(t0 + 3)), true);
  b.reply(b.request(3, 1, kTime, uint32_t(t0 + 9)), true);
  b.send(Event::close(4));
  b.reply(b.request(2, 1, kDay, 4), true);
  expect(final_passes(b), "orders resting at the write are requested as usual");

  Bench c(5000);
  Model& n = c.model;
  t0 = c.now_tick();
  c.send(Event::time_order(kInsert, 1, 1, expiry_at(t0 + 400)));
  n.enter_fault(c.cycle);
  n.note_cur_at_least(n.cur_lo(), c.cycle);
  expect(n.rebuild_request(c.cycle) && n.clearing(), "REBUILD_REQ in FAULT starts the clearing");
  c.run(500);
  expect(!n.rebuild_request(c.cycle) && n.clearing(), "a second REBUILD_REQ while clearing does nothing");
  n.rebuild_ready(c.cycle);
  expect(!n.rebuild_request(c.cycle) && !n.clearing(), "REBUILD_REQ while ready does nothing");
  expect_code(c, Event::raw(kSnapBegin), 0, "SNAP_BEGIN after it is taken");
  expect(!n.rebuild_request(c.cycle) && n.snapshot(), "REBUILD_REQ in the snapshot does nothing");
  expect_code(c, Event::time_order(kSnapOrder, 1, 1, expiry_at(t0 + 400)), 0, "the snapshot goes on");
  expect_code(c, Event::raw(kSnapEnd), 0, "SNAP_END ends it");
  expect(!n.fault() && !n.rebuild_request(c.cycle), "REBUILD_REQ after SNAP_END does nothing");

  Bench d(5000);
  Model& o = d.model;
  o.enter_fault(d.cycle);
  o.note_cur_at_least(o.cur_lo(), d.cycle);
  o.rebuild_request(d.cycle);
  d.run(500);
  o.rebuild_ready(d.cycle);
  d.send(Event::raw(kSnapBegin));
  o.enter_fault(d.cycle);
  expect(o.rebuild_request(d.cycle) && o.clearing(), "REBUILD_REQ after a fault in the snapshot starts over");
}

// Horizon and elapsed judgements with time_ns far from cur
void far_time() {
  const uint64_t horizon = Params().horizon();

  // Behind cur, which stays put
  Bench back;
  back.jump((back.model.cur_lo() + 4 * horizon) * kNsPerTick);
  uint64_t cur = back.now_tick();
  back.model.note_cur_at_least(cur, back.cycle);
  back.jump((cur - 3 * horizon) * kNsPerTick);
  expect_code(back, Event::time_order(kInsert, 1, 1, expiry_at(cur + 1)), 0, "insert at cur + 1, time behind");
  expect_code(back, Event::time_order(kInsert, 2, 1, expiry_at(cur + horizon - 1)), 0,
              "insert at cur + H - 1, time behind");
  expect_code(back, Event::time_order(kInsert, 3, 1, expiry_at(cur)), kErrElapsed, "insert at cur, time behind");
  expect_code(back, Event::time_order(kInsert, 3, 1, expiry_at(cur + horizon)), kErrPastHorizon,
              "insert at cur + H, time behind");
  expect_code(back, Event::close(1, close_ns(cur + horizon)), kErrPastHorizon, "CLOSE at cur + H, time behind");
  expect_code(back, Event::close(1, close_ns(cur + horizon - 1)), 0, "CLOSE at cur + H - 1, time behind");

  // Three horizons ahead, with cur free to catch up
  Bench ahead;
  cur = ahead.model.cur_lo();
  ahead.jump((cur + 3 * horizon) * kNsPerTick);
  const EventRecord* r = ahead.send(Event::time_order(kInsert, 1, 1, expiry_at(cur + 10)));
  expect(r->possible == (kEffect | kRejected) && r->code == kErrElapsed, "insert near cur, time ahead");
  expect(throws_stimulus([&] { ahead.send(Event::time_order(kInsert, 2, 1, expiry_at(cur + horizon + 10))); }),
         "insert a horizon past cur and behind time");
  expect(throws_stimulus([&] { ahead.send(Event::close(1, close_ns(cur + horizon + 10))); }),
         "CLOSE a horizon past cur and behind time");
  expect_code(ahead, Event::time_order(kInsert, 3, 1, expiry_at(cur + 4 * horizon + 10)), kErrPastHorizon,
              "insert a horizon past time");
}

}  // namespace

int main() {
  std::vector<std::pair<const char*, void (*)()>> tests = {
      {"time_order", time_order}, {"error_codes", error_codes}, {"framing", framing},
      {"cancel_race", cancel_race}, {"amend_race", amend_race}, {"amend_repop", amend_repop}, {"sessions", sessions},
      {"close_against_ticks", close_against_ticks}, {"roll_pool", roll_pool}, {"near_cur", near_cur},
      {"rebuild", rebuild}, {"rebuild_close", rebuild_close}, {"close_ticks", close_ticks},
      {"close_order", close_order}, {"fault_close_roll", fault_close_roll}, {"stale_defer", stale_defer}, {"dated_records", dated_records},
      {"kept_lists", kept_lists}, {"due_lists", due_lists}, {"pool_empty_snapshot", pool_empty_snapshot},
      {"fault_log", fault_log}, {"time_keys", time_keys}, {"errlog_windows", errlog_windows},
      {"overdue_pool", overdue_pool}, {"snap_duplicate", snap_duplicate},
      {"session_keys", session_keys}, {"log_entries", log_entries},
      {"tick_edge_margin", tick_edge_margin}, {"insert_before_accept", insert_before_accept},
      {"amend_near_cur", amend_near_cur}, {"rebuild_req", rebuild_req}, {"far_time", far_time}};
  for (auto& test : tests) {
    int before = failures;
    try {
      test.second();
    } catch (const std::exception& e) {
      ++failures;
      std::printf("FAIL %s: exception %s\n", test.first, e.what());
    }
    std::printf("%s model_%s\n", failures == before ? "PASS" : "FAIL", test.first);
  }
  std::printf("%d checks passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
