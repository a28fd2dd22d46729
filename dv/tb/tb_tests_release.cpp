// Handle reuse after a held stale-reject, waiting closes, LEVELS and rebuilds under session streams
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <deque>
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

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

void run_to_tick(Env& env, uint64_t tick, uint64_t limit = 4000000) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
}

void sync_cur(Env& env) {
  uint32_t status;
  int polls = 0;
  do {
    env.run(32);
    status = env.read(MG_GTD_STATUS);
    if (++polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
  } while (status & MG_GTD_STATUS_CATCHING_UP);
  env.read_cur_tick();
}

// Time stands still from here, so cur is known exactly once it has caught up
uint64_t freeze_time(Env& env) {
  uint64_t rate = env.time_rate();
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env);
  return rate;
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

void expect_sequence(const std::vector<unsigned>& seen, const std::vector<unsigned>& expected, const std::string& what) {
  if (seen == expected) return;
  size_t at = 0;
  while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
  throw Fail(format("%s: request %zu of %zu is h=%d, expected h=%d", what.c_str(), at, expected.size(),
                    at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
}

struct RequestLog {
  std::vector<std::pair<uint64_t, mg::Request>> seen;
  void attach(Env& env) {
    env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
  }
};

// Requests and replies of one handle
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

// Handle reuse after a held stale-reject

struct ReuseCase {
  unsigned opcode;
  bool busy;
  int gap;
  unsigned later = 0;
};

// The reply comes offset cycles after the settling event's last beat, and
// the INSERT an even number of cycles after that event. A negative gap puts
// the INSERT right behind the settling event and the reply after both.
unsigned reply_offset(const ReuseCase& c) {
  if (c.gap < 0) return unsigned(2 - c.gap);
  return unsigned(c.gap % 2 + (c.gap == 0 ? 2 : 0)) + 2 * c.later;
}

std::string case_name(const ReuseCase& c) {
  return format("%s%s, stale-reject %u cycles after its last beat, INSERT %d cycles after the stale-reject",
                c.opcode == mg::kAmend ? "AMEND and CANCEL" : mg::opcode_name(c.opcode),
                c.busy ? " behind 15 AMENDs" : "", reply_offset(c), c.gap);
}

// The book holds the request of h, executes the settling event and answers
// stale-reject while that event's operation is still to issue. Events go
// back to back from an idle queue, so the k-th one has its last beat 2k
// cycles after they are queued. Spacers amend far fillers, or without them
// cancel the spare handle, which is never live. Only a test without other
// traffic can ask for the placement to be exact.
void reuse_case(Env& env, Watch& watch, unsigned h, const ReuseCase& c, const std::vector<unsigned>& fillers,
                 unsigned spare, bool exact) {
  std::string name = case_name(c);
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return !watch.requests.empty(); }, 40000, format("the request for h=%u", h));
  mg::Request first = watch.requests[0].second;

  auto spacer = [&](size_t k) {
    if (fillers.empty()) return Event::remove(mg::kCancel, spare, 0);
    return env.book.amend(fillers[k % fillers.size()], far_time(env, safe_tick(env) + 4000 + env.rng() % 2000));
  };
  std::vector<Event> events;
  if (c.busy)
    for (size_t k = 0; k < 15; ++k) events.push_back(spacer(k));
  if (c.opcode == mg::kAmend) {
    events.push_back(env.book.amend(h, far_time(env, safe_tick(env) + 3000)));
    events.push_back(env.book.cancel(h, false, env.cycle()));
  } else {
    events.push_back(env.book.cancel(h, c.opcode == mg::kFill, env.cycle()));
  }
  size_t settle = events.size();
  unsigned offset = reply_offset(c);
  unsigned spacers = c.gap < 0 ? 0 : (unsigned(c.gap) + offset) / 2 - 1;
  for (unsigned k = 0; k < spacers; ++k) events.push_back(spacer(15 + k));
  Event reuse = env.book.insert_time(h, expiry_in(env, safe_tick(env) + 4), env.cycle());
  events.push_back(reuse);

  uint32_t stale_before = env.read(MG_GTD_CNT_STALE);
  uint32_t rejected_before = env.read(MG_GTD_CNT_REJECTED);
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  uint64_t first_index = env.model.events_seen();
  for (const Event& e : events) env.send(e);
  uint64_t reply_at = now + 2 * settle + offset;
  env.inject_reply(reply_word(first, false), reply_at - env.cycle());
  env.wait_events_sent();
  uint64_t reuse_index = first_index + events.size() - 1;
  const mg::EventRecord record = env.model.record(reuse_index);
  env.wait_until([&] { return !watch.replies.empty(); }, 2000, format("%s: the stale-reject for h=%u", name.c_str(), h));
  uint64_t reply_cycle = watch.replies[0].first;
  uint64_t insert_at = uint64_t(int64_t(reply_at) + c.gap);
  if (exact && (reply_cycle != reply_at || record.cycle != insert_at))
    throw Fail(format("%s: stale-reject at cycle %" PRIu64 " and INSERT at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), reply_cycle, record.cycle, reply_at, insert_at));
  if (record.possible != mg::kEffect)
    throw Fail(format("%s: the model does not file the INSERT of h=%u", name.c_str(), h));

  // A HANDLE_LIVE for the INSERT shows up at the head of the error log
  env.run(150);
  if (env.read(MG_GTD_ERRLOG_LEVEL) & 0x1F) {
    uint32_t info = env.read(MG_GTD_ERRLOG_INFO);
    uint32_t index = env.read(MG_GTD_ERRLOG_INDEX);
    if (index == reuse_index)
      throw Fail(format("%s: INSERT h=%u g=%u with its last beat at cycle %" PRIu64 ", %" PRId64
                        " cycles after the stale-reject of g=%u (cycle %" PRIu64 "), was rejected with code %u %s",
                        name.c_str(), h, reuse.gen(), record.cycle, int64_t(record.cycle) - int64_t(reply_cycle),
                        first.gen, reply_cycle, MG_GTD_ERRLOG_CODE(info), mg::error_name(MG_GTD_ERRLOG_CODE(info))));
  }
  env.drain_errlog();
  if (exact) {
    uint32_t stale_after = env.read(MG_GTD_CNT_STALE);
    uint32_t rejected_after = env.read(MG_GTD_CNT_REJECTED);
    uint32_t expect_stale = fillers.empty() ? spacers + (c.busy ? 15 : 0) : 0;
    if (stale_after - stale_before != expect_stale || rejected_after != rejected_before)
      throw Fail(format("%s: %u stale and %u rejected events, expected %u and 0", name.c_str(), stale_after - stale_before,
                        rejected_after - rejected_before, expect_stale));
  }

  // The new order expires at its own tick and nothing else of h is requested
  uint64_t tick = mg::tick_of_expiry(reuse.expiry());
  run_to_tick(env, tick + 1);
  env.wait_until([&] { return watch.requests.size() >= 2; }, 20000,
                 format("%s: the request for the reused h=%u g=%u", name.c_str(), h, reuse.gen()));
  env.run(100);
  const mg::Request& second = watch.requests[1].second;
  if (watch.requests.size() != 2 || second.gen != reuse.gen() || second.key != uint32_t(tick))
    throw Fail(format("%s: %zu requests for h=%u, the second g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(),
                      watch.requests.size(), h, second.gen, second.key, reuse.gen(), tick));
}

}  // namespace

void test_handle_reuse_after_stale(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers;
  for (unsigned h = 100; h < 116; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();

  unsigned handle = 1000, cases = 0;
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend})
    for (bool busy : {false, true})
      for (unsigned later = 0; later < 3; ++later)
        for (int gap = later ? 0 : -6; gap <= 16; ++gap) {
          reuse_case(env, watch, handle++, {opcode, busy, gap, later}, fillers, 0, true);
          ++cases;
        }
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.info(format("%u reuse cases", cases));
  env.final_checks();
}

// More waiting closes than buckets

void test_ninth_close(Env& env) {
  const unsigned date = 40;
  start(env, 5000, date);
  env.book.timing = {2, 20, true};
  RequestLog log;
  log.attach(env);
  auto insert_day = [&](unsigned first) {
    std::vector<std::vector<unsigned>> day(8);
    for (unsigned b = 0; b < 8; ++b)
      for (unsigned k = 0; k < 3; ++k) {
        unsigned h = first + 3 * b + k;
        env.send(env.book.insert_day(h, b, env.cycle()));
        day[b].push_back(h);
      }
    return day;
  };
  auto first_day = insert_day(0);
  env.wait_events_sent();
  uint64_t rate = freeze_time(env);
  uint64_t cur = env.model.cur_lo();

  // Close ticks out of stream order, so later closes also chain behind earlier ones
  auto close_ticks = [&](uint64_t base, unsigned count) {
    std::vector<uint64_t> ticks;
    for (unsigned b = 0; b < count; ++b) ticks.push_back(base + 20 * b);
    std::shuffle(ticks.begin(), ticks.end(), env.rng);
    return ticks;
  };
  auto first_ticks = close_ticks(cur + 100, 8);
  auto second_ticks = close_ticks(cur + 300, 8);
  auto third_ticks = close_ticks(cur + 500, 4);
  unsigned handle = 1000;
  for (const auto* ticks : {&first_ticks, &second_ticks, &third_ticks})
    for (uint64_t t : *ticks) {
      insert_time(env, handle++, t);
      insert_time(env, handle++, t + 1);
    }
  auto close_at = [&](uint64_t tick) { return (tick - 1) * kNsPerTick + 1 + env.rng() % kNsPerTick; };

  // Eight closes wait
  for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b, close_at(first_ticks[b])));
  env.wait_events_sent();
  env.run(200);
  if (env.model.waiting_closes() != 8) throw Fail("the model does not hold eight waiting closes");
  if (!log.seen.empty()) throw Fail(format("h=%u requested while every close waits", log.seen[0].second.handle));

  // Each close of the second set makes the oldest waiting one due, back to back
  env.send(Event::roll(date + 1, 0));
  auto second_day = insert_day(100);
  env.wait_events_sent();
  env.run(100);
  for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b, close_at(second_ticks[b])));
  env.wait_events_sent();
  std::vector<unsigned> expected;
  for (const auto& list : first_day) expected.insert(expected.end(), list.begin(), list.end());
  env.wait_until([&] { return log.seen.size() >= expected.size(); }, 20000, "the orders of the eight forced closes");
  env.run(500);
  std::vector<unsigned> seen;
  for (const auto& entry : log.seen) seen.push_back(entry.second.handle);
  expect_sequence(seen, expected, "closes made due by the second set");
  env.info(format("first set drained %" PRIu64 " cycles after the last CLOSE",
                  log.seen.back().first - env.model.last_event_cycle()));

  // With time running, four more closes each make one of the second set due,
  // ahead of a TIME order a few ticks on
  env.send(Event::roll(date + 2, 0));
  insert_day(200);
  env.wait_events_sent();
  env.run(200);
  env.set_time_rate(rate);
  for (unsigned b = 0; b < 4; ++b) {
    env.run(400);
    sync_cur(env);
    size_t before = log.seen.size();
    insert_time(env, handle++, safe_tick(env) + 3);
    env.send(Event::close(b, close_at(third_ticks[b])));
    env.wait_events_sent();
    env.wait_until([&] {
      size_t day = 0;
      for (size_t i = before; i < log.seen.size(); ++i) day += log.seen[i].second.cls == mg::kDay;
      return day >= 3;
    }, 20000, format("the orders of bucket %u, made due by CLOSE %u of the third set", b, b));
    std::vector<unsigned> day;
    for (size_t i = before; i < log.seen.size(); ++i)
      if (log.seen[i].second.cls == mg::kDay) day.push_back(log.seen[i].second.handle);
    expect_sequence(day, second_day[b], format("CLOSE %u of the second set, made due by the third", b));
    if (env.now_tick() >= second_ticks[b])
      throw Fail(format("the forced close of bucket %u was only drained at its own close tick", b));
  }

  // The rest drain at their close ticks
  uint64_t last = std::max(*std::max_element(second_ticks.begin(), second_ticks.end()),
                           *std::max_element(third_ticks.begin(), third_ticks.end()));
  env.wait_events_sent();
  uint64_t at = env.jump_time((last + 3) * kNsPerTick + 1);
  env.run(at - env.cycle() + 100);
  env.final_checks();
  env.info(format("%zu requests, DATE %u", log.seen.size(), env.model.date()));
}

// LEVELS due-list field at every step of a slow drain

void test_levels_during_drain(Env& env) {
  uint64_t base = ((1000000 + env.rng() % 4000000) & ~uint64_t(255)) + 20;
  env.jump_time(base * kNsPerTick + 1);
  start(env, 0);
  sync_cur(env);
  base = env.model.cur_lo();

  // Lists: ticks base+1 to base+4, two CLOSEs, and later ticks base+5, base+6 and CLOSE 3
  std::vector<unsigned> handles;
  auto time_orders = [&](unsigned first, unsigned count, uint64_t tick) {
    for (unsigned h = first; h < first + count; ++h) {
      insert_time(env, h, tick);
      handles.push_back(h);
    }
  };
  auto day_orders = [&](unsigned first, unsigned count, unsigned bucket) {
    for (unsigned h = first; h < first + count; ++h) {
      env.send(env.book.insert_day(h, bucket, env.cycle()));
      handles.push_back(h);
    }
  };
  time_orders(0, 30, base + 1);
  time_orders(30, 2, base + 2);
  time_orders(32, 1, base + 3);
  time_orders(33, 3, base + 4);
  time_orders(60, 1, base + 5);
  time_orders(61, 2, base + 6);
  day_orders(40, 2, 1);
  day_orders(50, 4, 2);
  day_orders(70, 1, 3);
  for (unsigned h : handles) env.book.hold(h);
  env.wait_events_sent();
  env.set_grant(Grant::kOff);

  // The test answers every request itself
  std::deque<mg::Request> outstanding;
  size_t requested = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    outstanding.push_back(q);
    ++requested;
  };
  unsigned steps = 0;
  uint32_t highest = 0;
  std::vector<unsigned> misses;
  std::string first_miss;
  auto check = [&](const std::string& what) {
    uint32_t levels = env.read(MG_GTD_LEVELS);
    uint64_t at = env.apb_access_cycle();
    bool held = env.request_waiting();
    mg::Request port = mg::Request::decode(env.waiting_data());
    mg::Counter expect = env.model.due_lists(at, held ? &port : nullptr);
    if (expect.lo != expect.hi)
      throw Fail(format("%s: the drain did not settle, the model gives %s due lists", what.c_str(), expect.text().c_str()));
    uint32_t due = MG_GTD_LEVELS_DUE(levels), window = MG_GTD_LEVELS_WINDOW(levels);
    std::string port_text = held ? format("h=%u g=%u on the port", port.handle, port.gen) : "no request on the port";
    // A wrong count changes nothing else, so the drain goes on and every step is reported
    if (!expect.contains(due)) {
      std::string text = format("step %u, %s: LEVELS due lists %u, model expects %s (%zu requests sent, %zu outstanding, %s)",
                                steps, what.c_str(), due, expect.text().c_str(), requested, outstanding.size(),
                                port_text.c_str());
      if (misses.empty()) first_miss = text;
      misses.push_back(steps);
      env.info(text);
    }
    if (window != outstanding.size())
      throw Fail(format("step %u, %s: LEVELS window %u with %zu requests outstanding", steps, what.c_str(), window,
                        outstanding.size()));
    highest = std::max(highest, due);
    ++steps;
  };
  check("before the ticks");

  env.jump_time((base + 4) * kNsPerTick + 1);
  env.settle_time();
  sync_cur(env);
  env.send(Event::close(1));
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(200);
  check("ticks base+1 to base+4 and two CLOSEs due");

  auto grant_one = [&]() {
    size_t before = requested;
    env.set_grant(Grant::kAlways);
    env.step();
    env.set_grant(Grant::kOff);
    env.step();
    if (requested != before + 1) throw Fail(format("step %u: no handshake in a one-cycle grant", steps));
    env.run(60);
    check(format("after handshake %zu", requested));
  };
  auto answer_one = [&]() {
    mg::Request q = outstanding.front();
    outstanding.pop_front();
    env.book.remove(q.handle, env.cycle());
    env.inject_reply(reply_word(q, true), 1);
    env.run(60);
    check(format("after the accept for h=%u", q.handle));
  };
  bool added = false;
  while (requested < handles.size() || !outstanding.empty()) {
    if (!added && requested >= 20) {
      env.jump_time((base + 6) * kNsPerTick + 1);
      env.settle_time();
      sync_cur(env);
      env.send(Event::close(3));
      env.wait_events_sent();
      env.run(200);
      check("ticks base+5, base+6 and CLOSE 3 due in mid-drain");
      added = true;
      continue;
    }
    // The book mostly answers only once the window is full
    if (env.request_waiting() && (outstanding.empty() || env.rng() % 6)) {
      grant_one();
    } else if (!outstanding.empty()) {
      answer_one();
    } else {
      throw Fail(format("step %u: no request on the port and none outstanding, %zu of %zu requested", steps, requested,
                        handles.size()));
    }
  }
  env.on_request = nullptr;
  env.set_grant(Grant::kAlways);
  env.info(format("%u LEVELS reads, highest due-list count %u", steps, highest));
  env.final_checks();
  if (!misses.empty())
    throw Fail(format("%zu of %u LEVELS reads differ from the model, the first at %s", misses.size(), steps,
                      first_miss.c_str()));
}

namespace {

// Rebuild helpers

// Two flipped bits are detected by SECDED but cannot be corrected
void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

// hit names the event that takes the error, which the model then rejects
// with RECOVERING. FAULT_INFO must give the front end as the source.
uint64_t wait_fault(Env& env, uint64_t limit = 4000, int64_t hit = -1) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of a double-bit error", limit));
    env.run(8);
  }
  uint64_t seen = env.cycle();
  uint32_t cause = env.read(MG_GTD_FAULT_INFO);
  if ((cause & 0xFF) != 1) throw Fail(format("FAULT_INFO = 0x%x, expected cause 1", cause));
  if (hit >= 0 && ((cause >> 8) & 3) != 0)
    throw Fail(format("FAULT_INFO = 0x%x after a double-bit error under ev#%" PRId64 ", expected source 0 (front end)",
                      cause, hit));
  env.model.enter_fault(seen, hit);
  uint64_t cur = env.read_cur_tick();
  env.info(format("FAULT seen at cycle %" PRIu64 ", cur %" PRIu64, seen, cur));
  return seen;
}

uint64_t strike_order(Env& env, unsigned victim, const Event& event) {
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env);
}

// The same with the model told which event met the error. Nothing else may
// be sent until the FAULT is seen, so that its log entry is the newest.
uint64_t strike_known(Env& env, unsigned victim, const Event& event) {
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env, 4000, int64_t(env.model.events_seen() - 1));
}

uint64_t request_rebuild(Env& env) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t at = env.apb_access_cycle();
  env.model.rebuild_request(at);
  return at;
}

// Polls STATUS every 8 cycles so that the snapshot can start right away.
// idle runs between polls, for a book that keeps sending.
uint64_t wait_rebuild_ready(Env& env, uint64_t limit, const std::function<void()>& idle = nullptr) {
  uint64_t end = env.cycle() + limit;
  uint32_t status;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (!(status & MG_GTD_STATUS_FAULT)) throw Fail(format("STATUS = 0x%x during clearing, FAULT is low", status));
    if (env.cycle() >= end) throw Fail(format("STATUS.REBUILD_READY not set within %" PRIu64 " cycles of REBUILD_REQ", limit));
    if (idle) idle();
    env.run(8);
  }
  uint64_t ready = env.cycle();
  if (status & (MG_GTD_STATUS_CLEARING | MG_GTD_STATUS_SNAPSHOT))
    throw Fail(format("STATUS = 0x%x with REBUILD_READY, expected neither CLEARING nor SNAPSHOT", status));
  env.model.rebuild_ready(ready);
  uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
  if (!(irq & MG_GTD_IRQ_REBUILD_READY)) throw Fail(format("IRQ_STATUS = 0x%x without REBUILD_READY", irq));
  return ready;
}

void send_snapshot(Env& env) {
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
  env.send(Event::raw(mg::kSnapBegin));
  for (const auto& order : env.book.snapshot()) env.send(env.book.snapshot_record(order.first, order.second));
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

// CLOSE and ROLL events from the book, each queued once the one ahead has
// been taken, so that the next one is chosen from the model's state. With an
// event gap of 2 they run back to back.
struct SessionStream {
  bool on = false;
  uint64_t sent = 0;
  std::function<bool(Event&)> next;

  void begin(Env& env) {
    on = true;
    Event e;
    if (next(e)) {
      env.send(e);
      ++sent;
    } else {
      on = false;
    }
  }
  void taken(Env& env, const mg::EventRecord& record) {
    unsigned op = record.event.opcode();
    if (!on || record.event.framing || (op != mg::kClose && op != mg::kRoll)) return;
    Event e;
    if (!next(e)) {
      on = false;
      return;
    }
    env.send(e);
    ++sent;
  }
};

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
  strike_order(env, victim, env.book.amend(victim, far_time(env, strike + 70000)));
  env.drain_errlog();
  env.set_event_gap(gap, gap);
  stream.begin(env);
  uint64_t requested = request_rebuild(env);
  uint64_t ready = wait_rebuild_ready(env, cap + 150000, [&] {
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
  send_snapshot(env);
  wait_recovered(env);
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

void test_rebuild_close_stream(Env& env) { close_stream_rebuild(env, 2); }

void test_rebuild_close_pause(Env& env) { close_stream_rebuild(env, 8); }

namespace {

// Random traffic with the cases above in between

TrafficMix release_mix() {
  TrafficMix mix;
  mix.insert = 40;
  mix.cancel = 15;
  mix.fill = 10;
  mix.amend = 20;
  mix.close = 3;
  mix.roll = 5;
  mix.stale = 3;
  mix.bad = 1;
  mix.time = 45;
  mix.day = 35;
  mix.gtd = 20;
  mix.close_ahead = 30;
  mix.ahead_min = 2;
  mix.ahead_max = 300;
  mix.resting_target = 600;
  return mix;
}

void wait_answered(Env& env) {
  env.wait_until([&] { return env.outstanding() == 0 && env.book.replies_pending() == 0; }, 40000,
                 "the book to answer every request");
}

// Closes far ahead until more than eight wait. Time stands still, so the
// number of waiting closes is exact.
unsigned ninth_burst(Env& env, unsigned& forced) {
  uint64_t rate = freeze_time(env);
  env.run(2000);
  wait_answered(env);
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
    forced += env.model.waiting_closes() >= 8;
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
  wait_answered(env);
  env.run(200);
  unsigned reads = 0;
  for (unsigned step = 0; step < 16; ++step) {
    wait_answered(env);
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
  strike_order(env, unsigned(victim), env.book.cancel(unsigned(victim), false, env.cycle()));
  env.drain_errlog();
  env.set_event_gap(2, 2);
  stream.begin(env);
  request_rebuild(env);
  wait_rebuild_ready(env, 150000);
  stream.on = false;
  env.wait_events_sent();
  env.run(100);
  env.on_event = nullptr;
  env.drain_errlog();
  send_snapshot(env);
  wait_recovered(env);
  env.set_event_gap(2, 6);
  env.set_grant(Grant::kRandom, 0.5);
  env.info(format("rebuild with %" PRIu64 " CLOSE and ROLL events, DATE %u", stream.sent, env.model.date()));
}

}  // namespace

void test_random_release(Env& env) {
  start(env, 4000 + env.rng() % 4000, 30);
  env.mix = release_mix();
  env.book.timing = {1, 60, true};
  env.set_grant(Grant::kRandom, 0.5);
  env.set_event_gap(2, 6);
  int spare = env.book.take_handle(env.cycle(), env.mix.handle_count);
  if (spare < 0) throw Fail("no spare handle");
  Watch watch;
  unsigned reuses = 0, closes = 0, forced = 0, reads = 0;
  std::vector<std::string> misses;
  for (unsigned segment = 0; segment < 16; ++segment) {
    env.traffic(true);
    for (uint64_t done = 0, length = 5000 + env.rng() % 5000; done < length; done += 500) {
      env.run(500);
      env.drain_errlog();
    }
    env.traffic(false);
    env.wait_events_sent();
    switch (segment % 4) {
      case 0: {
        wait_answered(env);
        int h = env.book.take_handle(env.cycle(), env.mix.handle_count);
        if (h < 0) break;
        const unsigned opcodes[] = {mg::kCancel, mg::kFill, mg::kAmend};
        ReuseCase c{opcodes[env.rng() % 3], false, int(env.rng() % 23) - 6, unsigned(env.rng() % 3)};
        watch.attach(env);
        reuse_case(env, watch, unsigned(h), c, {}, unsigned(spare), false);
        env.on_request = nullptr;
        env.on_reply = nullptr;
        ++reuses;
        break;
      }
      case 1:
        closes += ninth_burst(env, forced);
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

  // Let every waiting CLOSE reach its close tick
  env.set_grant(Grant::kAlways);
  uint64_t last = env.model.last_close_tick();
  if (last >= env.now_tick()) {
    env.wait_events_sent();
    uint64_t at = env.jump_time((last + 1) * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
  }
  env.final_checks();
  env.info(format("%u reuse cases, %u closes in bursts of which %u found eight waiting, %u LEVELS reads, %" PRIu64
                  " requests, %" PRIu64 " events",
                  reuses, closes, forced, reads, env.requests_sent, env.model.events_seen()));
  if (!forced) throw Fail("no CLOSE of the bursts found eight closes waiting");
  if (!misses.empty())
    throw Fail(format("%zu of %u LEVELS reads differ from the model, the first at %s", misses.size(), reads,
                      misses[0].c_str()));
}

namespace {

// Snapshot records, the error log and the request keys across a rebuild

// A DAY order the book took while the block was in FAULT. The block rejects
// the INSERT with RECOVERING, and the book dates it as it rests.
void book_day_in_fault(Env& env, unsigned handle, unsigned bucket) {
  env.send(env.book.insert_day(handle, bucket, env.cycle()));
  BookOrder order = *env.book.find(handle);
  order.date = env.model.date();
  env.book.add(handle, order);
}

void expect_logged(Env& env, uint64_t index, unsigned code, const char* what) {
  const mg::EventRecord& r = env.model.record(index);
  if (r.possible != mg::kRejected || r.code != code || !r.logged)
    throw Fail(format("%s: ev#%" PRIu64 " %s is not logged as %s", what, index, r.event.text().c_str(),
                      mg::error_name(code)));
}

std::vector<unsigned> handles_from(const RequestLog& log, size_t first) {
  std::vector<unsigned> handles;
  for (size_t i = first; i < log.seen.size(); ++i) handles.push_back(log.seen[i].second.handle);
  return handles;
}

void wait_requests(Env& env, const RequestLog& log, size_t count, const std::string& what) {
  env.wait_until([&] { return log.seen.size() >= count && env.outstanding() == 0; }, 40000, what);
  env.run(400);
}

}  // namespace

// The pool runs dry in FAULT, so SNAP_BEGIN finds no list for the overdue
// records. Three rounds of eight CLOSEs and a ROLL keep 24 lists out.
void test_snap_misplaced(Env& env) {
  const unsigned first = 50;
  start(env, 5000, first);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  // Before the fault
  std::vector<unsigned> day_old, gtd_lost, gtd_kept, gtd_today, gtd_ahead, timed;
  for (unsigned h = 0; h < 4; ++h) {
    env.send(env.book.insert_day(h, 1, env.cycle()));
    day_old.push_back(h);
  }
  for (unsigned h = 4; h < 7; ++h) {
    env.send(env.book.insert_day(h, 2, env.cycle()));
    day_old.push_back(h);
  }
  auto gtd = [&](std::vector<unsigned>& group, unsigned from, unsigned count, unsigned date) {
    for (unsigned h = from; h < from + count; ++h) {
      env.send(env.book.insert_gtd(h, date, env.cycle()));
      group.push_back(h);
    }
  };
  gtd(gtd_lost, 10, 3, first + 1);
  gtd(gtd_kept, 20, 3, first + 2);
  gtd(gtd_today, 30, 2, first + 3);
  gtd(gtd_ahead, 40, 2, first + 4);
  uint64_t base = safe_tick(env);
  std::vector<std::pair<uint64_t, unsigned>> ticks;
  for (unsigned h = 60; h < 72; ++h) {
    uint64_t tick = base + (h < 66 ? 200 + env.rng() % 200 : 1300 + env.rng() % 200);
    insert_time(env, h, tick);
    ticks.push_back({tick, h});
  }
  std::stable_sort(ticks.begin(), ticks.end(),
                   [](const auto& a, const auto& b) { return a.first < b.first; });
  for (const auto& t : ticks) timed.push_back(t.second);
  const unsigned victim = 90;
  insert_time(env, victim, base + 5000);
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();

  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()));
  request_rebuild(env);

  // In FAULT, three rounds empty the pool. The book also rests DAY orders
  // taken in FAULT, dated first + 2 and first + 3.
  const unsigned rolled[3] = {3, 4, 0};
  std::vector<unsigned> day_previous, day_open, day_closed;
  for (unsigned round = 0; round < 3; ++round) {
    if (round == 2)
      for (unsigned h = 100; h < 102; ++h) {
        book_day_in_fault(env, h, 6);
        day_previous.push_back(h);
      }
    for (unsigned b = 0; b < 8; ++b) env.send(Event::close(b));
    env.send(Event::roll(first + round + 1, rolled[round]));
    env.wait_events_sent();
    env.run(100);
    env.drain_errlog();
  }
  for (unsigned h = 110; h < 113; ++h) {
    book_day_in_fault(env, h, 5);
    day_open.push_back(h);
  }
  for (unsigned h = 120; h < 122; ++h) {
    book_day_in_fault(env, h, 7);
    day_closed.push_back(h);
  }
  env.send(Event::close(7));
  env.wait_events_sent();
  env.run(100);
  env.drain_errlog();
  if (env.model.date() != first + 3) throw Fail(format("DATE %u after three ROLLs in FAULT", env.model.date()));
  if (env.model.expected_pool() != 0) throw Fail(format("the model leaves %" PRIu64 " pool lists", env.model.expected_pool()));
  uint32_t pool = env.read(MG_GTD_POOL);
  if (pool != 0) throw Fail(format("POOL = %u before SNAP_BEGIN, model expects 0", pool));

  wait_rebuild_ready(env, 150000);
  uint64_t begin_index = env.model.events_seen();
  auto orders = env.book.snapshot();
  send_snapshot(env);
  wait_recovered(env);
  env.run(200);
  env.drain_errlog();
  if (env.model.overdue_list()) throw Fail("the model took an overdue list from an empty pool");

  // Records of lists the fault lost are turned away, the rest are filed
  std::vector<unsigned> misplaced = day_old;
  misplaced.insert(misplaced.end(), gtd_lost.begin(), gtd_lost.end());
  unsigned rejected = 0;
  for (size_t i = 0; i < orders.size(); ++i) {
    uint64_t index = begin_index + 1 + i;
    unsigned h = orders[i].first;
    bool lost = std::find(misplaced.begin(), misplaced.end(), h) != misplaced.end();
    if (lost) {
      expect_logged(env, index, mg::kErrSnapMisplaced, "record of a lost list with the pool empty");
      env.book.remove(h, env.cycle());
      ++rejected;
    } else if (env.model.record(index).possible != mg::kEffect) {
      throw Fail(format("ev#%" PRIu64 " %s was not filed", index, env.model.record(index).event.text().c_str()));
    }
  }

  // The kept lists go first in CLOSE order, then the deferred ticks
  std::vector<unsigned> expected = gtd_kept;
  expected.insert(expected.end(), day_previous.begin(), day_previous.end());
  expected.insert(expected.end(), day_closed.begin(), day_closed.end());
  size_t near = 0;
  for (const auto& t : ticks) near += t.first < base + 1000;
  expected.insert(expected.end(), timed.begin(), timed.begin() + near);
  run_to_tick(env, base + 600);
  wait_requests(env, log, expected.size(), "the kept lists and the deferred ticks");
  expect_sequence(handles_from(log, 0), expected, "requests after the rebuild");
  for (const auto& entry : log.seen)
    if (entry.second.overdue) throw Fail(format("h=%u sent as overdue without an overdue list", entry.second.handle));

  // The rest expire at their own ticks and closes
  size_t mark = log.seen.size();
  run_to_tick(env, base + 1600);
  env.send(Event::close(0));
  env.send(Event::close(5));
  env.send(Event::roll(first + 4, 0));
  env.send(Event::close(0));
  env.wait_events_sent();
  expected.assign(timed.begin() + near, timed.end());
  expected.insert(expected.end(), gtd_today.begin(), gtd_today.end());
  expected.insert(expected.end(), day_open.begin(), day_open.end());
  expected.insert(expected.end(), gtd_ahead.begin(), gtd_ahead.end());
  wait_requests(env, log, mark + expected.size(), "the records filed for later");
  expect_sequence(handles_from(log, mark), expected, "records filed for later");
  env.final_checks();
  env.info(format("%zu snapshot records, %u rejected as SNAP_MISPLACED, %zu requests", orders.size(), rejected,
                  log.seen.size()));
}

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
  strike_known(env, 105, env.book.cancel(105, false, env.cycle()));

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

  request_rebuild(env);
  wait_rebuild_ready(env, 150000);
  env.drain_errlog();
  send_snapshot(env);
  wait_recovered(env);
  uint64_t at = env.jump_time((far + 130) * kNsPerTick + 1);
  env.run(at - env.cycle() + 2000);
  env.final_checks();
  env.info(format("%zu rejected events, CNT_ERRLOG_LOST %u", rejected.size(), lost));
}

// Overdue records whose tick lies up to two horizons behind cur
void test_rebuild_overdue_key(Env& env) {
  const uint64_t horizon = env.model.params().horizon();
  uint64_t base = 3 * horizon + 1000000 + env.rng() % 1000000;
  env.jump_time(base * kNsPerTick + 1);
  start(env, 0);
  sync_cur(env);
  uint64_t cur = env.model.cur_lo();
  env.book.timing = {2, 6, false};
  RequestLog log;
  log.attach(env);

  std::vector<std::pair<unsigned, uint64_t>> orders;
  for (unsigned h = 0; h < 12; ++h) {
    uint64_t tick = cur + 20 + env.rng() % 40;
    insert_time(env, h, tick);
    orders.push_back({h, tick});
  }
  const unsigned victim = 50;
  insert_time(env, victim, cur + 5000);
  env.wait_events_sent();
  env.run(200);

  // Orders the block never held, as after a lost list
  const uint64_t behind[] = {1, horizon - 1, horizon, horizon + 5, 2 * horizon + 3};
  std::vector<unsigned> overdue;
  for (unsigned k = 0; k < 5; ++k) {
    unsigned h = 60 + k;
    BookOrder order;
    order.gen = env.book.next_gen(h);
    order.cls = mg::kTime;
    order.expiry = expiry_in(env, cur - behind[k]);
    env.book.add(h, order);
    orders.push_back({h, cur - behind[k]});
    overdue.push_back(h);
  }

  strike_known(env, victim, env.book.cancel(victim, false, env.cycle()));
  request_rebuild(env);
  wait_rebuild_ready(env, 150000);
  send_snapshot(env);
  wait_recovered(env);
  wait_requests(env, log, overdue.size(), "the overdue records");
  env.set_time_rate(20000);
  run_to_tick(env, cur + 70);
  wait_requests(env, log, orders.size(), "every record");

  std::vector<unsigned> leading = handles_from(log, 0);
  leading.resize(std::min(leading.size(), overdue.size()));
  expect_sequence(leading, overdue, "first requests after the rebuild");
  std::string misses;
  for (const auto& entry : log.seen) {
    const mg::Request& q = entry.second;
    auto it = std::find_if(orders.begin(), orders.end(), [&](const auto& o) { return o.first == q.handle; });
    if (it == orders.end()) throw Fail(format("request for h=%u, which no record holds", q.handle));
    bool late = std::find(overdue.begin(), overdue.end(), q.handle) != overdue.end();
    uint32_t key = uint32_t(env.model.time_key(it->second, cur));
    if (q.key != key || q.overdue != unsigned(late))
      misses += format(" h=%u T=%" PRIu64 " key %u od %u, expected key %u od %d;", q.handle, it->second, q.key,
                       q.overdue, key, int(late));
  }
  if (!misses.empty()) throw Fail("request keys after the rebuild with cur " + std::to_string(cur) + ":" + misses);
  env.final_checks();
  env.info(format("cur %" PRIu64 " at the fault, %zu requests", cur, log.seen.size()));
}

namespace {

struct FollowCase {
  unsigned opcode;
  bool busy;
  bool day;
  unsigned offset;
  unsigned later;
};

// The book amends h while it holds its request and answers stale-reject
// offset cycles after the AMEND's last beat. Then comes an event for h,
// 2 * later + 2 - offset % 2 cycles after the reply.
void follow_case(Env& env, Watch& watch, unsigned h, const FollowCase& c, const std::vector<unsigned>& fillers) {
  std::string name = format("AMEND to %s%s, stale-reject %u cycles after it, then %s", c.day ? "DAY" : "TIME",
                            c.busy ? " behind 15 AMENDs" : "", c.offset, mg::opcode_name(c.opcode));
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return !watch.requests.empty(); }, 40000, format("the request for h=%u", h));
  mg::Request first = watch.requests[0].second;

  auto spacer = [&](size_t k) {
    return env.book.amend(fillers[k % fillers.size()], far_time(env, safe_tick(env) + 4000 + env.rng() % 2000));
  };
  std::vector<Event> events;
  if (c.busy)
    for (size_t k = 0; k < 15; ++k) events.push_back(spacer(k));
  BookOrder moved;
  uint64_t moved_tick = safe_tick(env) + 60;
  if (c.day) {
    moved.cls = mg::kDay;
    moved.session = 2;
  } else {
    moved = far_time(env, moved_tick);
  }
  events.push_back(env.book.amend(h, moved));
  size_t settle = events.size();
  unsigned spacers = c.offset / 2 + c.later;
  for (unsigned k = 0; k < spacers; ++k) events.push_back(spacer(15 + k));
  uint64_t follow_tick = safe_tick(env) + 80;
  Event follow = c.opcode == mg::kAmend ? env.book.amend(h, far_time(env, follow_tick))
                                        : env.book.cancel(h, c.opcode == mg::kFill, env.cycle());
  events.push_back(follow);

  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  uint64_t first_index = env.model.events_seen();
  for (const Event& e : events) env.send(e);
  uint64_t reply_at = now + 2 * settle + c.offset;
  env.inject_reply(reply_word(first, false), reply_at - env.cycle());
  env.wait_events_sent();
  env.wait_until([&] { return !watch.replies.empty(); }, 2000, format("%s: the stale-reject for h=%u", name.c_str(), h));
  uint64_t follow_index = first_index + events.size() - 1;
  const mg::EventRecord record = env.model.record(follow_index);
  uint64_t follow_at = now + 2 * events.size();
  if (watch.replies[0].first != reply_at || record.cycle != follow_at || record.cycle <= reply_at)
    throw Fail(format("%s: stale-reject at cycle %" PRIu64 " and %s at %" PRIu64 ", the test placed them at %" PRIu64
                      " and %" PRIu64,
                      name.c_str(), watch.replies[0].first, mg::opcode_name(c.opcode), record.cycle, reply_at,
                      follow_at));

  // The order the AMEND filed again is live, so the event takes effect
  if (record.possible != mg::kEffect)
    throw Fail(format("%s: the model does not apply %s", name.c_str(), record.event.text().c_str()));
  env.run(150);
  env.drain_errlog();
  if (!c.day || c.opcode == mg::kAmend) run_to_tick(env, (c.opcode == mg::kAmend ? follow_tick : moved_tick) + 2);
  size_t expect = c.opcode == mg::kAmend ? 2 : 1;
  env.wait_until([&] { return watch.requests.size() >= expect; }, 20000,
                 format("%s: the request for h=%u at its new tick", name.c_str(), h));
  env.run(100);
  if (watch.requests.size() != expect)
    throw Fail(format("%s: %zu requests for h=%u, expected %zu", name.c_str(), watch.requests.size(), h, expect));
  if (expect == 2 && (watch.requests[1].second.key != uint32_t(follow_tick) || watch.requests[1].second.gen != first.gen))
    throw Fail(format("%s: second request g=%u key=%u, expected g=%u key=%" PRIu64, name.c_str(),
                      watch.requests[1].second.gen, watch.requests[1].second.key, first.gen, follow_tick));
}

}  // namespace

void test_amend_then_stale_cancel(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
  Watch watch;
  watch.attach(env);
  std::vector<unsigned> fillers;
  for (unsigned h = 100; h < 116; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();

  unsigned handle = 1000, cases = 0;
  for (unsigned opcode : {mg::kCancel, mg::kFill, mg::kAmend})
    for (bool busy : {false, true})
      for (unsigned offset : {0u, 1u, 2u, 3u, 5u, 8u})
        for (unsigned later = 0; later < 2; ++later) {
          follow_case(env, watch, handle++, {opcode, busy, cases % 2 == 1, offset, later}, fillers);
          ++cases;
        }

  // DAY orders the events removed must not come out at the CLOSE
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.send(Event::close(2));
  env.wait_events_sent();
  env.run(2000);
  env.final_checks();
  env.info(format("%u cases", cases));
}

}  // namespace tb
