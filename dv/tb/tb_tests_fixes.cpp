// Handle reuse around stale-rejects, CLOSE and ROLL through a rebuild, LEVELS
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <vector>

#include "tb_steps.h"
#include "tb_tests.h"

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// helpers, as in tb_tests.cpp

void start(Env& env, uint64_t ns_per_cycle) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  env.enable();
}

void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

// Watches the requests and replies of one handle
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

// Fifteen AMENDs of far orders ahead of the last event. With a gap of two
// cycles from an idle queue, the last event's last beat is taken 2 * n
// cycles after the call for n events in all.
uint64_t queue_behind(Env& env, const std::vector<unsigned>& fillers, const std::vector<Event>& events) {
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  for (unsigned h : fillers) env.send(env.book.amend(h, far_time(env, safe_tick(env) + 5000 + env.rng() % 2000)));
  for (const Event& e : events) env.send(e);
  return now + 2 * (fillers.size() + events.size());
}

void expect_date(Env& env, unsigned date) {
  uint32_t got = env.read(MG_GTD_DATE);
  if (got != date) throw Fail(format("DATE reads %u, expected %u", got, date));
}

const mg::EventRecord& last_record(Env& env, uint64_t expected, const char* what) {
  env.wait_events_sent();
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.cycle != expected)
    throw Fail(format("%s: last beat taken at cycle %" PRIu64 ", the test placed it at %" PRIu64, what, r.cycle, expected));
  return r;
}

std::vector<unsigned> far_fillers(Env& env, unsigned first) {
  std::vector<unsigned> fillers;
  for (unsigned h = first; h < first + 15; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();
  return fillers;
}

// Rebuild helpers, as in tb_tests.cpp

void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

uint64_t wait_fault(Env& env, uint64_t limit = 4000) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of a double-bit error", limit));
    env.run(8);
  }
  uint64_t seen = env.cycle();
  env.model.enter_fault(seen);
  return seen;
}

void send_snapshot(Env& env) {
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  env.send(Event::raw(mg::kSnapBegin));
  auto orders = env.book.snapshot();
  for (size_t i = 0; i < orders.size(); ++i) env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
  env.send(Event::raw(mg::kSnapEnd));
}

uint64_t wait_recovered(Env& env, uint64_t limit = 400000) {
  env.wait_events_sent(limit);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
  return env.cycle();
}

// The second request of an amended order is stale-rejected by the book after
// its accept of the first, and the book may reuse the handle from that accept
// on. The stale-reject comes offset cycles after the last beat of an INSERT
// that reuses the handle, behind fifteen events that it waits for.
void repop_reuse_rounds(Env& env, Watch& watch, const std::vector<unsigned>& fillers, unsigned& h,
                        const std::vector<int>& offsets) {
  for (int offset : offsets) {
    ++h;
    watch.follow(h);
    uint64_t tick = safe_tick(env) + 2;
    env.book.hold(h);
    insert_time(env, h, tick);
    env.wait_events_sent();
    env.set_grant(Grant::kOff);
    env.wait_until([&] { return env.request_waiting(); }, 20000, format("the first request of h=%u", h));
    uint64_t moved = safe_tick(env) + 3;
    env.send(env.book.amend(h, far_time(env, moved)));
    env.wait_events_sent();
    env.run(20);
    env.set_grant(Grant::kAlways);
    env.wait_until([&] { return watch.requests.size() == 1; }, 2000, format("the first request of h=%u", h));
    mg::Request first = watch.requests[0].second;
    // The refiled order comes due and waits behind the first request
    env.book.hold(h);
    run_to_tick(env, moved + 1);
    env.run(200);
    if (watch.requests.size() != 1) throw Fail(format("h=%u: second request sent before the first reply", h));
    env.book.remove(h, env.cycle());
    env.inject_reply(reply_word(first, true), 0);
    env.wait_until([&] { return watch.requests.size() == 2; }, 2000, format("the second request of h=%u", h));
    mg::Request second = watch.requests[1].second;
    if (second.gen != first.gen || second.key != uint32_t(moved))
      throw Fail(format("h=%u: second request g=%u key=%u, expected g=%u key=%" PRIu64, h, second.gen, second.key,
                        first.gen, moved));

    uint64_t reuse_tick = safe_tick(env) + 40;
    Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), env.cycle());
    uint64_t last = queue_behind(env, fillers, {reuse});
    uint64_t reply_at = uint64_t(int64_t(last) + offset);
    env.inject_reply(reply_word(second, false), reply_at - env.cycle());
    const mg::EventRecord& r = last_record(env, last, "reuse INSERT");
    if (r.possible != mg::kEffect)
      throw Fail(format("h=%u: the model does not file the INSERT that reuses the handle", h));
    env.run(200);
    if (watch.replies.size() != 2 || watch.replies[1].first != reply_at)
      throw Fail(format("h=%u: stale-reject not taken at cycle %" PRIu64, h, reply_at));
    env.drain_errlog();
    run_to_tick(env, reuse_tick + 2);
    env.run(300);
    if (watch.requests.size() != 3 || watch.requests[2].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u inserted %d cycles from the stale-reject was not requested", h, reuse.gen(),
                        -offset));
    env.drain_errlog();
  }
}

}  // namespace

// An INSERT that reuses the handle of an order whose request is
// stale-rejected, with its last beat after the reply. The stale-reject is
// held while the events ahead of it take effect, and the INSERT still finds
// the handle free.
void test_stale_reuse(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100);
  unsigned h = 300;
  repop_reuse_rounds(env, watch, fillers, h, {-1, -2, -3, -6, -20});

  // The block rejects an AMEND that the book executed, and the book answers
  // the request stale. A CANCEL after the reply is stale and an INSERT
  // behind it files the handle again, although the reply is still held.
  for (int gap : {1, 3, 8}) {
    ++h;
    watch.follow(h);
    env.book.hold(h);
    insert_time(env, h, safe_tick(env) + 2);
    env.wait_until([&] { return !watch.requests.empty(); }, 20000, format("the request of h=%u", h));
    mg::Request sent = watch.requests[0].second;
    uint64_t cur = env.model.cur_lo();
    BookOrder elapsed;
    elapsed.cls = mg::kTime;
    elapsed.expiry = (cur - 10) * kNsPerTick;
    Event amend = env.book.amend(h, elapsed);
    Event cancel = env.book.cancel(h, false, env.cycle());
    Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 40), env.cycle());
    // The reply comes gap cycles before the CANCEL's last beat
    uint64_t last = queue_behind(env, fillers, {amend, cancel, reuse});
    uint64_t cancel_last = last - 2;
    env.inject_reply(reply_word(sent, false), cancel_last - uint64_t(gap) - env.cycle());
    const mg::EventRecord& r = last_record(env, last, "reuse INSERT");
    const mg::EventRecord& a = env.model.record(r.index - 2);
    const mg::EventRecord& c = env.model.record(r.index - 1);
    if (a.possible != mg::kRejected || a.code != mg::kErrElapsed)
      throw Fail(format("h=%u: the model does not reject the AMEND to an elapsed tick", h));
    if (c.possible != mg::kStale) throw Fail(format("h=%u: the model does not take the CANCEL as stale", h));
    if (r.possible != mg::kEffect) throw Fail(format("h=%u: the model does not file the reuse INSERT", h));
    env.run(200);
    env.drain_errlog();
    env.check_counters();
    run_to_tick(env, mg::tick_of_expiry(reuse.expiry()) + 2);
    env.run(300);
    if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
      throw Fail(format("h=%u g=%u filed behind a stale CANCEL was not requested", h, reuse.gen()));
    env.drain_errlog();
  }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// The opposite order: the INSERT's last beat comes after the accept of the
// first request and with or before the stale-reject of the second. The model
// takes the handle as free from the accept on, so the block must file the
// INSERT although it still holds the second request of the old order.
void test_repop_reuse_early(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers = far_fillers(env, 100);
  unsigned h = 400;
  repop_reuse_rounds(env, watch, fillers, h, {0, 1, 4, 40});
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
}

// The book accepts an amended order's first request while the refiled copy
// is still linked under a far tick and a due list waits behind a withheld
// grant, and reuses the handle right after the accept. The model files the
// INSERT. The UNLINK of the refiled copy is normally granted before the
// INSERT reaches P5, so this does not force the INSERT ahead of it.
void test_reuse_refiled_linked(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  unsigned h = 500;
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);
  env.wait_until([&] { return env.request_waiting(); }, 20000, format("the first request of h=%u", h));
  env.send(env.book.amend(h, far_time(env, safe_tick(env) + 5000)));
  env.wait_events_sent();
  env.run(20);
  env.set_grant(Grant::kAlways);
  env.wait_until([&] { return watch.requests.size() == 1; }, 2000, format("the first request of h=%u", h));
  mg::Request first = watch.requests[0].second;

  // A due list longer than the prefetch queue behind the withheld grant
  env.set_grant(Grant::kOff);
  uint64_t due = safe_tick(env) + 2;
  for (unsigned f = 600; f < 640; ++f) insert_time(env, f, due);
  env.wait_events_sent();
  run_to_tick(env, due + 1);
  env.run(200);

  env.book.remove(h, env.cycle());
  env.inject_reply(reply_word(first, true), 0);
  uint64_t reuse_tick = safe_tick(env) + 40;
  Event reuse = env.book.insert_time(h, expiry_in(env, reuse_tick), env.cycle() + 1);
  env.run(1);
  env.send(reuse);
  env.wait_events_sent();
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.possible != mg::kEffect) throw Fail(format("h=%u: the model does not file the INSERT that reuses the handle", h));
  env.run(200);
  env.drain_errlog();
  env.set_grant(Grant::kAlways);
  run_to_tick(env, reuse_tick + 2);
  env.run(300);
  if (watch.requests.size() != 2 || watch.requests[1].second.gen != reuse.gen())
    throw Fail(format("h=%u g=%u inserted right after the accept was not requested", h, reuse.gen()));
  env.drain_errlog();
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.final_checks();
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
  env.set_time_rate(5000);
  env.init();
  env.write_date(today);
  env.enable();
  env.book.timing = {2, 6, false};
  env.set_event_gap(2, 2);
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
  for (unsigned h = 0; h < 200; ++h) env.send(env.book.insert_day(h, resting, env.cycle()));
  for (unsigned h = 1000; h < 1020; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, 1005);
  env.send(env.book.cancel(1005, false, env.cycle()));
  env.wait_events_sent();
  wait_fault(env);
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

  send_snapshot(env);
  wait_recovered(env);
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

// LEVELS bits 15:8 count the due lists not yet retired. A list retires once
// the request of its last order has been committed, so while the first of
// two CLOSE lists drains both count, then the second alone, and a read of
// zero comes only after every request of both lists has been committed.
// The model's figure is its count of close lists not yet finished.
void test_levels_drain(Env& env) {
  start(env, 5000);
  env.book.timing = {8, 56, false};
  const unsigned first = 300, second = 200, total = first + second;
  for (unsigned h = 0; h < total; ++h) env.send(env.book.insert_day(h, h < first ? 0 : 1, env.cycle()));
  env.wait_events_sent();
  env.run(200);
  uint32_t levels = env.read(MG_GTD_LEVELS);
  if (MG_GTD_LEVELS_DUE(levels) != 0 || env.model.undrained_closes() != 0)
    throw Fail(format("LEVELS = 0x%x before the CLOSEs, model has %" PRIu64 " undrained closes", levels,
                      env.model.undrained_closes()));
  env.set_grant(Grant::kHalf);
  env.send(Event::close(0));
  env.send(Event::close(1));
  env.wait_events_sent();
  unsigned checked[3] = {0, 0, 0};
  while (env.requests_sent < total - 8) {
    env.run(29 + env.rng() % 16);
    uint64_t before = env.requests_sent;
    levels = env.read(MG_GTD_LEVELS);
    uint64_t after = env.requests_sent;
    // Away from the end of a list, so that the model's count, which changes
    // when the last request of a list is committed, holds for the read
    bool steady = (before >= 8 && after + 8 <= first) || (before >= first + 8 && after + 8 <= total);
    if (!steady) continue;
    uint64_t expect = env.model.undrained_closes();
    unsigned due = MG_GTD_LEVELS_DUE(levels);
    if (due != expect)
      throw Fail(format("LEVELS due lists %u after %" PRIu64 " of %u requests, model expects %" PRIu64, due, after,
                        total, expect));
    if (expect <= 2) ++checked[expect];
  }
  if (!checked[2] || !checked[1])
    throw Fail(format("LEVELS read %u times with two due lists and %u times with one", checked[2], checked[1]));
  env.info(format("LEVELS due field checked %u times at 2 and %u times at 1 during the drain", checked[2], checked[1]));

  // Zero means every request of both lists has been committed
  uint64_t end = env.cycle() + 20000;
  while (MG_GTD_LEVELS_DUE(levels = env.read(MG_GTD_LEVELS)) != 0) {
    if (env.cycle() >= end) throw Fail(format("LEVELS = 0x%x long after the drain", levels));
  }
  uint64_t committed = env.requests_sent + (env.request_waiting() ? 1 : 0);
  if (committed != total)
    throw Fail(format("LEVELS due field reads 0 with %" PRIu64 " of %u requests committed", committed, total));
  if (env.model.undrained_closes() != 0)
    throw Fail(format("LEVELS due field reads 0, model has %" PRIu64 " undrained closes", env.model.undrained_closes()));
  env.set_grant(Grant::kAlways);
  env.final_checks();
}

}  // namespace tb
