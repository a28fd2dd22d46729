#include "tb_steps.h"

#include <algorithm>
#include <cinttypes>

using mg::Event;
using mg::kNsPerTick;

namespace tb {

// Orders and events

void insert_time_paced(Env& env, unsigned handle, uint64_t tick) {
  env.send(env.book.insert_time(handle, expiry_in(env, tick), env.cycle()));
  if (env.events_queued() > 64) env.run(64);
}

BookOrder far_time(Env& env, uint64_t tick) {
  BookOrder order;
  order.cls = mg::kTime;
  order.expiry = expiry_in(env, tick);
  return order;
}

void far_orders(Env& env, unsigned first, unsigned count) {
  for (unsigned h = first; h < first + count; ++h) insert_time(env, h, safe_tick(env) + 20000 + env.rng() % 1000);
}

std::vector<unsigned> far_fillers(Env& env, unsigned first, unsigned count) {
  std::vector<unsigned> fillers;
  for (unsigned h = first; h < first + count; ++h) {
    insert_time(env, h, safe_tick(env) + 5000 + env.rng() % 2000);
    fillers.push_back(h);
  }
  env.wait_events_sent();
  return fillers;
}

uint64_t queue_behind(Env& env, const std::vector<unsigned>& fillers, const std::vector<Event>& events) {
  env.wait_events_sent();
  env.run(8);
  uint64_t now = env.cycle();
  for (unsigned h : fillers) env.send(env.book.amend(h, far_time(env, safe_tick(env) + 5000 + env.rng() % 2000)));
  for (const Event& e : events) env.send(e);
  return now + 2 * (fillers.size() + events.size());
}

const mg::EventRecord& last_record(Env& env, uint64_t expected, const char* what) {
  env.wait_events_sent();
  const mg::EventRecord& r = env.model.record(env.model.events_seen() - 1);
  if (r.cycle != expected)
    throw Fail(format("%s: last beat taken at cycle %" PRIu64 ", the test placed it at %" PRIu64, what, r.cycle, expected));
  return r;
}

TrafficMix order_mix() {
  TrafficMix mix;
  mix.insert = 40;
  mix.cancel = 15;
  mix.fill = 10;
  mix.amend = 20;
  mix.close = 1;
  mix.roll = 2;
  mix.stale = 2;
  mix.ahead_min = 2;
  mix.ahead_max = 300;
  mix.resting_target = 600;
  return mix;
}

void run_mix(Env& env, uint64_t cycles, const std::function<void(uint64_t)>& each_chunk) {
  env.traffic(true);
  uint64_t chunk = 500;
  for (uint64_t done = 0, n = 0; done < cycles; done += chunk, ++n) {
    env.run(chunk);
    if (each_chunk) each_chunk(n);
    env.drain_errlog();
  }
  env.traffic(false);
}

// Start and time

void start(Env& env, uint64_t ns_per_cycle, unsigned date) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  if (date) env.write_date(date);
  env.enable();
}

void start_exact(Env& env) {
  start(env, 20000);
  env.set_event_gap(2, 2);
  env.book.timing = {2, 2, false};
}

void start_at(Env& env, uint64_t tick, uint64_t ns_per_cycle, unsigned date) {
  env.jump_time(tick * kNsPerTick + 1);
  start(env, 0, date);
  env.set_time_rate(ns_per_cycle);
}

void run_to_tick(Env& env, uint64_t tick, uint64_t limit) {
  env.wait_until([&] { return env.now_tick() >= tick; }, limit, format("time to reach tick %" PRIu64, tick));
}

void reach_close_ticks(Env& env) {
  env.set_grant(Grant::kAlways);
  uint64_t last = env.model.last_close_tick();
  if (last >= env.now_tick()) {
    env.wait_events_sent();
    uint64_t at = env.jump_time((last + 1) * kNsPerTick + 1);
    env.run(at - env.cycle() + 100);
  }
}

void sync_cur(Env& env, uint64_t lead) {
  env.run(lead);
  for (int polls = 0; env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP; ++polls) {
    if (polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
    env.run(32);
  }
  env.read_cur_tick();
}

uint64_t freeze_time(Env& env) {
  uint64_t rate = env.time_rate();
  env.set_time_rate(0);
  env.settle_time();
  sync_cur(env, 32);
  return rate;
}

void step_to(Env& env, uint64_t tick) {
  env.set_time_rate(0);
  uint64_t at = env.jump_time(tick * kNsPerTick + 1);
  if (at > env.cycle()) env.run(at - env.cycle() + 64);
  env.quiesce();
}

// Registers and requests

void expect_reg(Env& env, uint32_t addr, uint32_t value, const char* what) {
  uint32_t got = env.read(addr);
  if (got != value) throw Fail(format("%s reads 0x%x, expected 0x%x", what, got, value));
}

void scrub_on(Env& env, bool on) {
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | (on ? MG_GTD_CTRL_SCRUB_EN : 0));
}

void wait_answered(Env& env, Port port, uint64_t limit) {
  env.wait_until(
      [&] {
        return env.outstanding() == 0 && env.book.replies_pending() == 0 &&
               (port == Port::kIgnored || !env.request_waiting());
      },
      limit, "the book to answer every request");
}

std::vector<unsigned> close_order(std::vector<std::pair<uint64_t, unsigned>> timed, uint64_t tick,
                                  const std::vector<unsigned>& day) {
  std::stable_sort(timed.begin(), timed.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  std::vector<unsigned> order;
  for (const auto& t : timed)
    if (t.first <= tick) order.push_back(t.second);
  order.insert(order.end(), day.begin(), day.end());
  for (const auto& t : timed)
    if (t.first > tick) order.push_back(t.second);
  return order;
}

void expect_sequence(const std::vector<unsigned>& seen, const std::vector<unsigned>& expected, const std::string& what) {
  if (seen == expected) return;
  size_t at = 0;
  while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) ++at;
  throw Fail(format("%s: request %zu of %zu is h=%d, expected h=%d", what.c_str(), at, expected.size(),
                    at < seen.size() ? int(seen[at]) : -1, at < expected.size() ? int(expected[at]) : -1));
}

void RequestLog::attach(Env& env) {
  env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) { seen.push_back({cycle, q}); };
}

void Watch::attach(Env& env) {
  env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) {
    if (q.handle == handle) requests.push_back({cycle, q});
  };
  env.on_reply = [this](uint64_t cycle, uint32_t data) {
    if (((data >> 8) & 0xFFFF) == handle) replies.push_back({cycle, data});
  };
}

void Watch::follow(unsigned h) {
  handle = h;
  requests.clear();
  replies.clear();
}

size_t Watch::count(unsigned gen) const {
  size_t seen = 0;
  for (const auto& q : requests)
    if (q.second.gen == gen) ++seen;
  return seen;
}

void Traffic::attach(Env& env) {
  env.on_request = [this](uint64_t cycle, const mg::Request& q, uint32_t) {
    requests[q.handle].push_back({cycle, q});
    all.push_back({cycle, q});
  };
  env.on_reply = [this](uint64_t cycle, uint32_t data) { replies[(data >> 8) & 0xFFFF].push_back({cycle, data}); };
}

size_t Traffic::count(unsigned handle) const {
  auto it = requests.find(handle);
  return it == requests.end() ? 0 : it->second.size();
}

void detach(Env& env) {
  env.on_request = nullptr;
  env.on_reply = nullptr;
  env.on_event = nullptr;
}

mg::Request held_request(Env& env, Watch& watch, unsigned h, uint64_t limit) {
  watch.follow(h);
  env.book.hold(h);
  insert_time(env, h, safe_tick(env) + 2);
  env.wait_until([&] { return !watch.requests.empty(); }, limit, format("the request for h=%u", h));
  return watch.requests[0].second;
}

void SessionStream::begin(Env& env) {
  on = true;
  Event e;
  if (next(e)) {
    env.send(e);
    ++sent;
  } else {
    on = false;
  }
}

void SessionStream::taken(Env& env, const mg::EventRecord& record) {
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

// Faults

void corrupt(Env& env, Ram ram, unsigned addr) {
  env.poke(ram, addr, env.peek(ram, addr) ^ 0x5);
  env.faults_injected = true;
}

uint64_t wait_fault(Env& env, uint64_t limit, unsigned reads, int source, int64_t hit) {
  uint64_t end = env.cycle() + limit;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS.FAULT not set within %" PRIu64 " cycles of a double-bit error", limit));
    env.run(8);
  }
  uint64_t seen = env.cycle();
  uint32_t info = 0;
  if (reads & kReadCause) {
    info = env.read(MG_GTD_FAULT_INFO);
    if (source != kAnySource && ((info >> 8) & 3) != unsigned(source))
      throw Fail(format("FAULT_INFO = 0x%x, expected cause 1 from source %d", info, source));
    if ((info & 0xFF) != 1) throw Fail(format("FAULT_INFO = 0x%x, expected cause 1", info));
  }
  env.model.enter_fault(seen, hit);
  uint64_t cur = 0;
  if (reads & kReadCur) cur = env.read_cur_tick();
  if (reads & kReadIrq) {
    uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
    if (!(irq & MG_GTD_IRQ_FAULT)) throw Fail(format("IRQ_STATUS = 0x%x without FAULT", irq));
  }
  if ((reads & kReadCur) && (reads & kReadCause))
    env.info(format("FAULT seen at cycle %" PRIu64 ", source %u, cur %" PRIu64, seen, (info >> 8) & 3, cur));
  else if (reads & kReadCur)
    env.info(format("FAULT seen at cycle %" PRIu64 ", cur %" PRIu64, seen, cur));
  return seen;
}

uint64_t strike_order(Env& env, unsigned victim, const Event& event, unsigned reads) {
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env, 4000, reads);
}

uint64_t strike_known(Env& env, unsigned victim, const Event& event, int source) {
  env.wait_events_sent();
  env.run(100);
  corrupt(env, Ram::kInfo, victim);
  env.send(event);
  env.wait_events_sent();
  return wait_fault(env, 4000, kReadCause | kReadCur, source, int64_t(env.model.events_seen() - 1));
}

// Rebuild

uint64_t request_rebuild(Env& env, Clearing check, uint32_t ctrl) {
  env.write(MG_GTD_CTRL, ctrl | MG_GTD_CTRL_REBUILD_REQ);
  uint64_t at = env.apb_access_cycle();
  env.model.rebuild_request(at);
  if (check != Clearing::kStrict) return at;
  const uint32_t clearing = MG_GTD_STATUS_FAULT | MG_GTD_STATUS_CLEARING;
  uint32_t status = 0;
  for (int polls = 0; polls < 8 && (status & clearing) != clearing; ++polls) status = env.read(MG_GTD_STATUS);
  if ((status & clearing) != clearing)
    throw Fail(format("STATUS = 0x%x after REBUILD_REQ, expected FAULT and CLEARING", status));
  if (env.read(MG_GTD_CTRL) & MG_GTD_CTRL_REBUILD_REQ) throw Fail("CTRL.REBUILD_REQ reads 1");
  return at;
}

uint64_t wait_rebuild_ready(Env& env, uint64_t limit, Clearing check, unsigned poll, const std::function<void()>& idle) {
  uint64_t end = env.cycle() + limit;
  uint32_t status;
  int odd = 0;
  while (!((status = env.read(MG_GTD_STATUS)) & MG_GTD_STATUS_REBUILD_READY)) {
    if (check == Clearing::kStrict) {
      // One poll may fall between CLEARING falling and REBUILD_READY rising
      bool clearing = (status & MG_GTD_STATUS_CLEARING) && (status & MG_GTD_STATUS_FAULT);
      odd = clearing ? 0 : odd + 1;
      if (odd > 1) throw Fail(format("STATUS = 0x%x during clearing, expected FAULT and CLEARING", status));
    } else if (check != Clearing::kUnchecked && !(status & MG_GTD_STATUS_FAULT)) {
      throw Fail(format("STATUS = 0x%x during clearing, FAULT is low", status));
    }
    if (env.cycle() >= end) throw Fail(format("STATUS.REBUILD_READY not set within %" PRIu64 " cycles of REBUILD_REQ", limit));
    if (idle) idle();
    env.run(poll);
  }
  uint64_t ready = env.apb_access_cycle();
  bool extra = status & (MG_GTD_STATUS_CLEARING | MG_GTD_STATUS_SNAPSHOT);
  if (check == Clearing::kStrict && (extra || !(status & MG_GTD_STATUS_FAULT)))
    throw Fail(format("STATUS = 0x%x with REBUILD_READY, expected FAULT without CLEARING or SNAPSHOT", status));
  if (check == Clearing::kReady && extra)
    throw Fail(format("STATUS = 0x%x with REBUILD_READY, expected neither CLEARING nor SNAPSHOT", status));
  env.model.rebuild_ready(ready);
  if (check == Clearing::kReady || check == Clearing::kStrict) {
    uint32_t irq = env.read(MG_GTD_IRQ_STATUS);
    if (!(irq & MG_GTD_IRQ_REBUILD_READY)) throw Fail(format("IRQ_STATUS = 0x%x without REBUILD_READY", irq));
  }
  return ready;
}

void send_snapshot(Env& env, Snapshot when, const std::function<void(size_t)>& live) {
  if (when == Snapshot::kAfterReplies) wait_answered(env, Port::kEmpty, 20000);
  env.send(Event::raw(mg::kSnapBegin));
  auto orders = env.book.snapshot();
  for (size_t i = 0; i < orders.size(); ++i) {
    env.send(env.book.snapshot_record(orders[i].first, orders[i].second));
    if (live) live(i);
  }
  env.send(Event::raw(mg::kSnapEnd));
}

uint64_t wait_recovered(Env& env, uint64_t limit, unsigned poll) {
  env.wait_events_sent(limit);
  uint64_t end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(poll);
  }
  return env.apb_access_cycle();
}

void rebuild(Env& env, Clearing check) {
  env.drain_errlog();
  request_rebuild(env, check);
  wait_rebuild_ready(env, 120000, check, 8);
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);
}

void expect_outcome(Env& env, uint64_t index, uint8_t possible, unsigned code, const std::string& what) {
  const mg::EventRecord& r = env.model.record(index);
  if (r.possible != possible || (possible == mg::kRejected && r.code != code))
    throw Fail(format("%s: the model takes ev#%" PRIu64 " %s as %s, the test expects %s", what.c_str(), index,
                      r.event.text().c_str(), r.possible == mg::kRejected ? mg::error_name(r.code) : "in effect",
                      possible == mg::kRejected ? mg::error_name(code) : "in effect"));
}

std::vector<LogEntry> read_log(Env& env) {
  std::vector<LogEntry> entries = env.drain_errlog();
  if (entries.size() > 17) throw Fail("the error log does not empty");
  return entries;
}

std::string log_text(const std::vector<LogEntry>& entries) {
  std::string text;
  for (const LogEntry& e : entries) text += format(" ev#%" PRIu64 " %s", e.index, mg::error_name(e.code));
  return text;
}

std::map<uint64_t, unsigned> drain_codes(Env& env) {
  std::map<uint64_t, unsigned> codes;
  for (const LogEntry& entry : env.drain_errlog()) codes[entry.index] = entry.code;
  return codes;
}

unsigned code_of(const std::map<uint64_t, unsigned>& codes, uint64_t index) {
  auto it = codes.find(index);
  return it == codes.end() ? 0 : it->second;
}

std::string spans(std::vector<int> values, int step) {
  std::sort(values.begin(), values.end());
  std::string text;
  for (size_t i = 0; i < values.size();) {
    size_t j = i;
    while (j + 1 < values.size() && values[j + 1] == values[j] + step) ++j;
    if (!text.empty()) text += ", ";
    text += std::to_string(values[i]);
    if (j > i) text += " to " + std::to_string(values[j]);
    i = j + 1;
  }
  return text.empty() ? "none" : text;
}

uint64_t newest(Env& env) {
  env.wait_events_sent();
  return env.model.events_seen() - 1;
}

uint64_t level0_tick(Env& env) {
  sync_cur(env, 0);
  uint64_t cur = env.model.cur_lo();
  if ((cur & 255) > 200) {
    run_to_tick(env, (cur | 255) + 3);
    sync_cur(env, 0);
    cur = env.model.cur_lo();
  }
  return cur + 30;
}

}  // namespace tb
