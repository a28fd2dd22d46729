// The scrubber, with faults planted straight into the RAM words

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <string>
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

// Round bound

constexpr unsigned kLists = 512;
constexpr uint64_t kPollCycles = 32;

// Covers the polls of a wait and the register read behind its last step
constexpr uint64_t kWaitSlack = 1000;

// Cycles per step in the round bound
uint64_t step_cycles(unsigned interval) { return std::max<uint64_t>(interval + 1, 7) + 64; }

// Steps in a round that meets refiles handles a second time (F), never more
// than the bound that holds for any F
uint64_t round_steps(const Env& env, uint64_t refiles) {
  uint64_t nodes = uint64_t(1) << env.options.node_aw;
  return std::min(kLists + 2 * (nodes + refiles), kLists * (2 * nodes + 1));
}

// Cycles in a round, with lost the cycles in which a guarded step can lose its slot (H)
uint64_t round_cycles(const Env& env, unsigned interval, uint64_t refiles, uint64_t lost) {
  return round_steps(env, refiles) * step_cycles(interval) + lost;
}

// Rounds with no event sent and time standing still, so F and H are 0
uint64_t quiet_limit(const Env& env, unsigned interval, uint64_t rounds = 2) {
  return rounds * round_cycles(env, interval, 0, 0) + kWaitSlack;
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

// The first list is counted within a round, unless the walk stopped at a fault
void wait_scrub_running(Env& env, unsigned interval) {
  uint64_t limit = quiet_limit(env, interval, 1), end = env.cycle() + limit;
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

// Measured rounds

struct Round {
  unsigned interval = 0;
  uint64_t begin = 0, end = 0, steps = 0, lost = 0, limit = 0, events = 0;
  // The list at which CNT_SCRUB_LISTS stood still longest
  unsigned stall = 0;
  uint64_t stall_cycles = 0;
  uint64_t cycles() const { return end - begin; }
};

// Rounds between the reads at which CNT_SCRUB_LISTS passes a multiple of 512.
// Each round is checked against the bound of the specification as it runs,
// and every event is noted for the F and H terms of that bound.
class Rounds {
 public:
  // one_list says that every order rests in one list, so that no handle can
  // be met twice in a round and F is 0 whatever the handles
  Rounds(Env& env, bool one_list) : env_(env), one_list_(one_list), used_(1u << 16) {
    env.on_event = [this](uint64_t cycle, const mg::EventRecord& record) { note(cycle, record); };
  }
  ~Rounds() { env_.on_event = nullptr; }

  // Rounds are measured again from the next multiple of 512, which the
  // block passes with the new spacing in force
  void set_interval(unsigned interval) {
    interval_ = interval;
    env_.write(MG_GTD_SCRUB_INTERVAL, interval);
    count_ = env_.read(MG_GTD_CNT_SCRUB_LISTS);
    next_ = (count_ / kLists + 1) * kLists;
    measuring_ = false;
  }

  // Sets SCRUB_EN. The first time after reset this starts round 1 at list 0,
  // which is measured from the write.
  void enable() {
    count_ = env_.read(MG_GTD_CNT_SCRUB_LISTS);
    env_.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
    if (count_ || measuring_) return;
    start(env_.apb_access_cycle(), 0);
  }

  // Measures a round from a cycle by which the test knows the walk had started
  void measure_from(uint64_t at) {
    count_ = env_.read(MG_GTD_CNT_SCRUB_LISTS);
    start(at, count_);
  }

  // Clears SCRUB_EN, and the paused round goes unmeasured
  void pause() {
    env_.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
    measuring_ = false;
  }

  // Sets SCRUB_EN again. The rest of the paused round is measured from the
  // write against the bound of a whole round.
  void resume() {
    count_ = env_.read(MG_GTD_CNT_SCRUB_LISTS);
    env_.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
    start(env_.apb_access_cycle(), count_);
  }

  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) step();
  }

  void run_until(const std::function<bool()>& done) {
    while (!done()) step();
  }

  // The list being walked, once lists 0 to position() - 1 of the round are finished
  unsigned position() const { return count_ % kLists; }
  bool measuring() const { return measuring_; }
  const std::vector<Round>& all() const { return rounds_; }

  uint64_t events(uint64_t begin, uint64_t end) const { return first_mark(end + 1) - first_mark(begin); }

  // The walk of the list with by far the most old nodes holds the count at
  // its own id in every round from after the given cycle on, which shows
  // that every list ahead of it was counted once in every round
  void expect_stall(unsigned list, uint64_t after) const {
    size_t checked = 0;
    for (const Round& r : rounds_) {
      if (r.begin <= after) continue;
      ++checked;
      if (r.stall != list)
        throw Fail(format("round ending at cycle %" PRIu64 " stood still longest at %u lists (%" PRIu64
                          " cycles), the walk of list %u should hold it at %u",
                          r.end, r.stall, r.stall_cycles, list, list));
    }
    if (!checked) throw Fail(format("no round measured after cycle %" PRIu64, after));
  }

  // Every measured round took one event every two cycles
  void expect_full_rate() const {
    for (const Round& r : rounds_)
      if (2 * r.events + 4 < r.cycles())
        throw Fail(format("%" PRIu64 " events in a round of %" PRIu64 " cycles, below the full event rate", r.events,
                          r.cycles()));
  }

  // The longest round at each interval, against its own bound
  void metrics(const std::string& name) const {
    for (unsigned interval : {0u, 3u, 20u, 64u}) {
      const Round* worst = nullptr;
      for (const Round& r : rounds_)
        if (r.interval == interval && (!worst || r.cycles() > worst->cycles())) worst = &r;
      if (worst) env_.metric(format("%s_interval%u", name.c_str(), interval), double(worst->cycles()), double(worst->limit));
    }
  }

  // Events from next, if set, keep the queue full so that one is taken every
  // two cycles. real_time moves time_ns at 10^6 ns in 600,000 cycles.
  std::function<bool(Event&)> next;
  bool real_time = false;

 private:
  struct Mark {
    uint64_t cycle, ops, refiles;
  };

  // An AMEND and an INSERT that reuses a handle take two list slots, and
  // either can file a handle ahead of the walk once more
  void note(uint64_t cycle, const mg::EventRecord& record) {
    uint64_t ops = 1, refiles = 0;
    unsigned opcode = record.event.framing ? 0 : record.event.opcode();
    if (opcode == mg::kAmend) ops = 2, refiles = 1;
    if (opcode == mg::kInsert) {
      unsigned handle = record.event.handle();
      if (used_[handle]) ops = 2, refiles = 1;
      used_[handle] = true;
    }
    uint64_t total_ops = marks_.empty() ? 0 : marks_.back().ops;
    uint64_t total_refiles = marks_.empty() ? 0 : marks_.back().refiles;
    marks_.push_back({cycle, total_ops + ops, total_refiles + refiles});
  }

  size_t first_mark(uint64_t cycle) const {
    return size_t(std::lower_bound(marks_.begin(), marks_.end(), cycle,
                                   [](const Mark& m, uint64_t c) { return m.cycle < c; }) -
                  marks_.begin());
  }

  uint64_t ops_before(size_t index) const { return index ? marks_[index - 1].ops : 0; }
  uint64_t refiles_before(size_t index) const { return index ? marks_[index - 1].refiles : 0; }

  // The bound of a round from begin to now. H is taken at its largest: every
  // list slot of an event that can issue in the round (its last beat up to
  // 64 cycles before the start), every tick cur can have processed, every
  // first request of a due list sent, and the 255 due lists that LEVELS can
  // still hold unsent at the end.
  Round bound(uint64_t begin) const {
    Round r;
    r.interval = interval_;
    r.begin = begin;
    r.end = env_.cycle();
    size_t from = first_mark(begin > 64 ? begin - 64 : 0), to = marks_.size();
    uint64_t refiles = one_list_ ? 0 : refiles_before(to) - refiles_before(from);
    r.steps = round_steps(env_, refiles);
    r.lost = ops_before(to) - ops_before(from) + (env_.now_tick() - cur_at_begin_) +
             (env_.requests_sent - requests_at_begin_) + 255;
    r.limit = round_cycles(env_, interval_, refiles, r.lost);
    return r;
  }

  void start(uint64_t at, uint32_t count) {
    measuring_ = true;
    begin_ = last_info_ = run_begin_ = at;
    run_count_ = count;
    stall_ = {0, 0};
    // Before the first enable cur follows now_tick without processing ticks
    cur_at_begin_ = env_.model.enabled() ? env_.model.cur_lo() : env_.now_tick();
    requests_at_begin_ = env_.requests_sent;
    next_ = (count / kLists + 1) * kLists;
  }

  void poll() {
    uint32_t count = env_.read(MG_GTD_CNT_SCRUB_LISTS);
    uint64_t at = env_.apb_access_cycle();
    if (count < count_) throw Fail(format("CNT_SCRUB_LISTS fell from %u to %u", count_, count));
    count_ = count;
    if (count >= next_ + kLists) throw Fail(format("CNT_SCRUB_LISTS passed %u and %u between two reads", next_, next_ + kLists));
    if (count != run_count_) {
      if (at - run_begin_ > stall_.second) stall_ = {run_count_ % kLists, at - run_begin_};
      run_count_ = count;
      run_begin_ = at;
    }
    if (count >= next_) {
      if (measuring_) {
        Round r = bound(begin_);
        r.end = at;
        r.events = events(begin_, at);
        r.stall = stall_.first;
        r.stall_cycles = stall_.second;
        rounds_.push_back(r);
        env_.info(format("round to %u lists at SCRUB_INTERVAL %u: %" PRIu64 " cycles, bound %" PRIu64 " (%" PRIu64
                         " steps, H at most %" PRIu64 "), longest at list %u for %" PRIu64 " cycles",
                         next_, interval_, r.cycles(), r.limit, r.steps, r.lost, r.stall, r.stall_cycles));
        if (r.cycles() > r.limit)
          throw Fail(format("round to %u lists took %" PRIu64 " cycles, the bound is %" PRIu64, next_, r.cycles(), r.limit));
      }
      start(at, count);
    } else if (measuring_) {
      Round r = bound(begin_);
      if (r.cycles() > r.limit)
        throw Fail(format("round to %u lists unfinished after %" PRIu64 " cycles (%u of %u lists), the bound is %" PRIu64
                          " (%" PRIu64 " steps, H at most %" PRIu64 ")",
                          next_, r.cycles(), position(), kLists, r.limit, r.steps, r.lost));
      if (at - last_info_ >= 200000) {
        env_.info(format("round to %u lists: %u of %u lists finished after %" PRIu64 " cycles", next_, position(),
                         kLists, r.cycles()));
        last_info_ = at;
      }
    }
  }

  void step() {
    if (next) {
      Event e;
      while (env_.events_queued() < 32 && next(e)) env_.send(e);
    }
    if (real_time) {
      env_.set_time_rate(phase_ == 2 ? 1 : 2);
      phase_ = (phase_ + 1) % 3;
    }
    env_.step();
    if (++since_poll_ < kPollCycles) return;
    since_poll_ = 0;
    poll();
    if (++polls_ % 32 == 0 && (env_.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT))
      throw Fail(format("FAULT with the scrubber running, FAULT_INFO = 0x%x", env_.read(MG_GTD_FAULT_INFO)));
    if (polls_ % 64 == 0) env_.drain_errlog();
  }

  Env& env_;
  bool one_list_;
  unsigned interval_ = 64;
  uint32_t count_ = 0, next_ = kLists;
  bool measuring_ = false;
  uint64_t begin_ = 0, last_info_ = 0, cur_at_begin_ = 0, requests_at_begin_ = 0;
  uint32_t run_count_ = 0;
  uint64_t run_begin_ = 0;
  std::pair<unsigned, uint64_t> stall_{0, 0};
  uint64_t since_poll_ = 0, polls_ = 0;
  unsigned phase_ = 0;
  std::vector<bool> used_;
  std::vector<Mark> marks_;
  std::vector<Round> rounds_;
};

// Orders of one list kept near a target by cancels and fills, with fresh
// handles while they last
class OneListFeed {
 public:
  OneListFeed(Env& env, size_t target, std::function<Event(unsigned)> insert)
      : env_(env), target_(target), insert_(std::move(insert)) {}

  bool next(Event& e) {
    if (!extra.empty()) {
      e = extra.front();
      extra.pop_front();
      last_extra = sent++;
      return true;
    }
    if (resting.size() < target_) {
      int handle = env_.book.take_handle(env_.cycle(), 1u << 16);
      if (handle < 0) return false;
      e = insert_(unsigned(handle));
      resting.push_back(unsigned(handle));
    } else {
      size_t pick = env_.rng() % resting.size();
      unsigned victim = resting[pick];
      resting[pick] = resting.back();
      resting.pop_back();
      e = env_.book.cancel(victim, env_.rng() % 2, env_.cycle());
    }
    ++sent;
    return true;
  }

  // Sends an event ahead of the feed and runs until it has taken effect.
  // Every event of the test comes from the feed, so its index in the model
  // is its place in the feed.
  void take(Rounds& rounds, const Event& e) {
    extra.push_back(e);
    rounds.run_until([&] { return extra.empty(); });
    uint64_t index = last_extra;
    rounds.run_until([&] { return env_.model.events_seen() > index; });
    rounds.run(env_.model.params().latency_max + 16);
  }

  void retarget(std::function<Event(unsigned)> insert, size_t target) {
    insert_ = std::move(insert);
    target_ = target;
    resting.clear();
  }

  std::vector<unsigned> resting;
  // Events sent ahead of the feed, in order
  std::deque<Event> extra;
  uint64_t sent = 0, last_extra = 0;

 private:
  Env& env_;
  size_t target_;
  std::function<Event(unsigned)> insert_;
};

// Interval and timing of a handover: the checkout starts during the walk of
// the list, or a little before the walk reaches it
struct Handover {
  unsigned interval;
  bool ahead;
};

Handover handover_of(uint64_t seed) {
  static const Handover table[6] = {{3, false}, {64, true}, {64, false}, {0, true}, {0, false}, {3, true}};
  return table[seed % 6];
}

// Runs until the walk reaches the list, or for an early checkout until it
// is within lead_cycles of it (each list ahead holding no order, so one step)
void wait_for_walk(Env& env, Rounds& rounds, unsigned list, const Handover& h, uint64_t lead_cycles) {
  bool ahead = h.ahead;
  unsigned lead = unsigned(lead_cycles / std::max(h.interval + 1, 7u)) + 8;
  if (lead > kLists / 2) lead = kLists / 2;
  rounds.run_until([&] {
    unsigned distance = (list + kLists - rounds.position()) % kLists;
    return rounds.measuring() && (ahead ? distance >= 1 && distance <= lead : distance == 0);
  });
  env.info(format("walk at list %u, checkout of list %u %s", rounds.position(), list,
                  ahead ? "before the walk reaches it" : "during its walk"));
}

// Lets every queued event take effect, so that each resting order is linked
void settle(Env& env, Rounds& rounds) {
  auto next = rounds.next;
  rounds.next = nullptr;
  env.wait_events_sent();
  rounds.run(env.model.params().latency_max + 16);
  rounds.next = next;
}

// A checkout meant for the middle of a walk must find the walk still on the
// list while more of its old orders rest there than steps can have visited.
// Orders resting when the walk was first seen on the list, less those of
// the last 64 events, were in it when the walk started.
struct WalkStart {
  uint64_t cycle = 0;
  std::vector<unsigned> resting;
};

void expect_walk_on(Env& env, unsigned position, unsigned list, const Handover& h, const WalkStart& start,
                    const std::vector<unsigned>& resting, const char* what) {
  if (h.ahead) return;
  std::vector<unsigned> before = start.resting, now = resting;
  std::sort(before.begin(), before.end());
  std::sort(now.begin(), now.end());
  std::vector<unsigned> old;
  std::set_intersection(before.begin(), before.end(), now.begin(), now.end(), std::back_inserter(old));
  uint64_t present = old.size() > 64 ? old.size() - 64 : 0;
  uint64_t visited = (env.cycle() - start.cycle + kPollCycles) / std::max(h.interval + 1, 7u) + 2;
  if (present <= visited) {
    env.info(format("%" PRIu64 " old orders still rest in list %u, which a walk can have passed before %s", present,
                    list, what));
    return;
  }
  if (position != list)
    throw Fail(format("the walk had left list %u for list %u before %s, with at least %" PRIu64
                      " old orders still in it and at most %" PRIu64 " steps since it started",
                      list, position, what, present, visited));
}

// The rounds that end after a cycle
size_t rounds_after(const Rounds& rounds, uint64_t cycle) {
  size_t n = 0;
  for (const Round& r : rounds.all()) n += r.end > cycle;
  return n;
}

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
  wait_audit_fault(env, 2, quiet_limit(env, interval), count ? "a planted count mismatch" : "a planted back pointer");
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
  wait_scrub_lists(env, 2 * l.list_count, quiet_limit(env, interval, 3), "two rounds over every list");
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
  wait_audit_fault(env, 1, quiet_limit(env, interval), "a double-bit error in a next word");
  if (!env.read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE = 0 after the scrubber met a double-bit error");
  rebuild_and_look(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  release(env, r);
  env.final_checks();
}

// Scrubbing beside full-rate traffic with drains, cascades and a time step.
// Every phase must also see a whole round within the bound.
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
  Rounds rounds(env, false);
  uint32_t before = 0;
  for (unsigned interval : {0u, 3u, 0u, 20u}) {
    rounds.set_interval(interval);
    rounds.enable();
    size_t first = rounds.all().size();
    env.traffic(true);
    for (int chunk = 0; chunk < 200; ++chunk) {
      rounds.run(500);
      env.drain_errlog();
      if (chunk % 20 == 0 && (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT))
        throw Fail(format("FAULT under traffic, FAULT_INFO = 0x%x", env.read(MG_GTD_FAULT_INFO)));
    }
    uint32_t after = scrub_lists(env);
    env.info(format("SCRUB_INTERVAL %u: %u lists checked in 100,000 cycles", interval, after - before));
    if (after <= before) throw Fail(format("CNT_SCRUB_LISTS stays at %u under traffic with SCRUB_INTERVAL %u", after, interval));
    rounds.run_until([&] { return rounds.all().size() > first; });
    before = scrub_lists(env);
    if (interval == 3) {
      // A forward step across a superpage, so cascades run at the block's own pace
      env.traffic(false);
      env.wait_events_sent();
      uint64_t cur = env.model.cur_hi(env.committed_cycle());
      uint64_t super = uint64_t(1) << layout().super_shift;
      uint64_t at = env.jump_time(((cur / super + 1) * super + 40) * kNsPerTick);
      rounds.run(at - env.cycle());
    }
  }
  env.traffic(false);
  rounds.metrics("scrub_round_cycles");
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

  // Both events of a change take one list slot each and file only fresh
  // handles, so F is 0 and H grows by two cycles a change
  auto limit = [&](uint64_t rounds, uint64_t since) {
    return rounds * round_cycles(env, interval, 0, 0) + 2 * (changes - since) + kWaitSlack;
  };
  scrub(env, true, interval);
  uint64_t round_start = env.cycle(), since = 0, worst = 0, worst_limit = 0;
  wait_scrub_running(env, interval);
  for (unsigned round = 1; round <= 2; ++round) {
    uint32_t target = round * l.list_count, done;
    while ((done = scrub_lists(env)) < target) {
      if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)
        throw Fail(format("FAULT in round %u of the long list, FAULT_INFO = 0x%x", round, env.read(MG_GTD_FAULT_INFO)));
      if (env.cycle() - round_start > limit(1, since))
        throw Fail(format("round %u unfinished after %" PRIu64 " cycles (%u of %u lists), the bound is %" PRIu64
                          " cycles",
                          round, env.cycle() - round_start, done - (round - 1) * l.list_count, l.list_count,
                          limit(1, since)));
      while (env.cycle() < next_change) env.run(std::min<uint64_t>(100, next_change - env.cycle()));
      change();
    }
    uint64_t took = env.cycle() - round_start;
    if (took > worst) worst = took, worst_limit = limit(1, since);
    env.info(format("round %u over %u lists and a %u-order list took %" PRIu64 " cycles, bound %" PRIu64 ", %" PRIu64
                    " changes to the list so far",
                    round, l.list_count, orders, took, limit(1, since), changes));
    round_start = env.cycle();
    since = changes;
  }
  env.metric("scrub_round_cycles", double(worst), double(worst_limit));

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
  uint64_t planted = env.cycle(), planted_changes = changes;
  env.info(format("count of list %u planted one above its length at cycle %" PRIu64, list, planted));

  // STATUS is polled every 16 cycles, so every change the block rejected in
  // FAULT is recent enough for the model to leave open
  for (;;) {
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) break;
    if (env.cycle() - planted > limit(2, planted_changes))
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

// Full-rate inserts into one list, whose walk must end at its old nodes
void test_scrub_round_inserts(Env& env) {
  const Layout& l = layout();
  const size_t target = 400;
  const unsigned bucket = 5, kind = unsigned(env.options.seed % 3);
  static const char* const kinds[3] = {"DAY bucket 5", "one level 0 tick", "one level 1 tick"};

  // cur 10 ticks into the fifth page of a level 1 period, time standing still
  uint64_t super = uint64_t(1) << l.super_shift;
  uint64_t base = (env.now_tick() / super + 1) * super + (4u << l.page_shift) + 10;
  start_at(env, base, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  env.set_event_gap(2, 2);
  uint64_t tick = kind == 1 ? base + 100 : base + 3000;
  OneListFeed feed(env, target, [&](unsigned h) {
    return kind == 0 ? env.book.insert_day(h, bucket, env.cycle()) : env.book.insert_time(h, expiry_in(env, tick), env.cycle());
  });
  Rounds rounds(env, true);
  rounds.next = [&](Event& e) { return feed.next(e); };
  rounds.run_until([&] { return feed.resting.size() == target; });
  settle(env, rounds);
  unsigned list = list_of(env, feed.resting.front());
  env.info(format("orders of %s in list %u", kinds[kind], list));

  for (unsigned interval : {0u, 3u, 64u}) {
    rounds.set_interval(interval);
    if (interval == 0) rounds.enable();
    size_t first = rounds.all().size();
    rounds.run_until([&] { return rounds.all().size() >= first + 2; });
  }
  rounds.next = nullptr;
  env.wait_events_sent();
  rounds.expect_full_rate();
  rounds.expect_stall(list, 0);
  rounds.metrics("scrub_round_cycles");

  // Every resting order expires in insertion order
  size_t requested = 0;
  env.on_request = [&](uint64_t, const mg::Request&, uint32_t) { ++requested; };
  if (kind == 0) {
    env.send(Event::close(bucket));
    env.quiesce();
  } else {
    step_to(env, tick + 1);
  }
  if (requested != feed.resting.size())
    throw Fail(format("%zu requests for %zu resting orders", requested, feed.resting.size()));
  env.on_request = nullptr;
  env.final_checks();
}

// A cascade checks out the level 1 list being walked while inserts keep
// feeding its page. Level 0 holds the 256 ticks after cur, so with cur two
// ticks before a page only the last tick of the page is filed at level 1.
void test_scrub_round_cascade(Env& env) {
  const Layout& l = layout();
  const size_t target = 1500;
  const Handover h = handover_of(env.options.seed);
  const uint64_t page = uint64_t(1) << l.page_shift, super = uint64_t(1) << l.super_shift;

  // The page starts in the middle of a level 1 period, so no upper level cascades
  uint64_t boundary = (env.now_tick() / super + 1) * super + 8 * page, tick = boundary + page - 1;
  start_at(env, boundary - 2, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  env.set_event_gap(2, 2);
  OneListFeed feed(env, target, [&](unsigned handle) { return env.book.insert_time(handle, expiry_in(env, tick), env.cycle()); });
  // One order of the tick that no event touches shows when the cascade has moved it
  unsigned probe = unsigned(env.book.take_handle(env.cycle(), 1u << 16));
  feed.extra.push_back(env.book.insert_time(probe, expiry_in(env, tick), env.cycle()));
  // A DAY bucket that no event touches, whose walk is the longest once the
  // tick has moved down to level 0
  const unsigned bucket = 3;
  std::vector<unsigned> day;
  for (unsigned k = 0; k < 2000; ++k) {
    day.push_back(unsigned(env.book.take_handle(env.cycle(), 1u << 16)));
    feed.extra.push_back(env.book.insert_day(day.back(), bucket, env.cycle()));
  }
  Rounds rounds(env, false);
  rounds.next = [&](Event& e) { return feed.next(e); };
  rounds.run_until([&] { return feed.resting.size() == target; });
  settle(env, rounds);
  unsigned list = list_of(env, probe), day_list = list_of(env, day.front());
  env.info(format("tick %" PRIu64 " in level 1 list %u, bucket %u in list %u, SCRUB_INTERVAL %u", tick, list, bucket,
                  day_list, h.interval));
  auto moved = [&] {
    uint64_t info = clean_data(env, Ram::kInfo, probe);
    return field(info, l.state_lsb, l.state_w) != l.linked || field(info, l.list_lsb, l.list_w) != list;
  };

  rounds.set_interval(h.interval);
  rounds.enable();
  // time_ns reaches each tick edge lead_ns after it starts moving, 256 cycles
  // after the jump is committed
  const uint64_t lead_ns = 2000, lead_cycles = Env::kLookahead + lead_ns * 3 / 5;
  wait_for_walk(env, rounds, list, h, lead_cycles);
  WalkStart walk{env.cycle(), feed.resting};
  if (!h.ahead) rounds.run(env.rng() % (target * std::max(h.interval + 1, 7u) / 16));

  // The last tick before the page or the page itself moves the tick down,
  // each edge crossed at the real rate. The walk is judged where the last
  // read before the edge found it, because the handover moves it on.
  uint64_t edge = 0;
  for (uint64_t t = boundary - 1; !edge; ++t) {
    if (t > boundary) throw Fail(format("tick %" PRIu64 " still in list %u after cur reached tick %" PRIu64, tick, list, boundary));
    env.jump_time(t * kNsPerTick - lead_ns);
    rounds.real_time = true;
    rounds.run_until([&] { return env.now_tick() >= t; });
    uint64_t crossed = env.cycle();
    unsigned position = rounds.position();
    std::vector<unsigned> resting = feed.resting;
    rounds.run(300);
    if (moved()) edge = crossed;
    env.info(format("tick %" PRIu64 " at cycle %" PRIu64 " with the walk at list %u, tick %" PRIu64 " %s", t, crossed,
                    position, tick, edge ? "moved down" : "still at level 1"));
    if (edge) expect_walk_on(env, position, list, h, walk, resting, "the cascade");
  }

  // The round of the cascade and the one after it
  rounds.run_until([&] { return rounds_after(rounds, edge) >= 2; });
  settle(env, rounds);
  rounds.next = nullptr;
  rounds.expect_full_rate();
  rounds.expect_stall(day_list, edge);
  rounds.metrics("scrub_round_cycles");
  step_to(env, boundary + page + 1);
  env.send(Event::close(bucket));
  env.final_checks();
}

// A CLOSE drains the bucket list being walked. The list comes back from the
// pool for a later date, is filled again and must pass the next walk.
void test_scrub_round_drain(Env& env) {
  const size_t target = 1500, refill = 1000;
  const unsigned bucket = 2, other = 6;
  const Handover h = handover_of(env.options.seed);
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  env.set_event_gap(2, 2);
  OneListFeed feed(env, target, [&](unsigned handle) { return env.book.insert_day(handle, bucket, env.cycle()); });
  Rounds rounds(env, false);
  rounds.next = [&](Event& e) { return feed.next(e); };
  rounds.run_until([&] { return feed.resting.size() == target; });
  settle(env, rounds);
  unsigned list = list_of(env, feed.resting.front());
  env.info(format("bucket %u in list %u, SCRUB_INTERVAL %u", bucket, list, h.interval));

  rounds.set_interval(h.interval);
  rounds.enable();
  // A drain starts within 64 cycles of its CLOSE and runs at about one order
  // every two cycles, so an early CLOSE goes ahead of the walk by that much
  wait_for_walk(env, rounds, list, h, 64 + 32);
  WalkStart walk{env.cycle(), feed.resting};
  if (!h.ahead) rounds.run(env.rng() % (target * std::max(h.interval + 1, 7u) / 16));

  // The CLOSE goes behind the queued events, and the feed moves to another bucket
  size_t closed = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (q.cls == mg::kDay && q.key == bucket) ++closed;
  };
  size_t day_orders = feed.resting.size();
  std::vector<unsigned> in_bucket = feed.resting;
  feed.retarget([&](unsigned handle) { return env.book.insert_day(handle, other, env.cycle()); }, target / 5);
  feed.extra.push_back(Event::close(bucket));
  rounds.run_until([&] { return feed.extra.empty(); });
  uint64_t index = feed.last_extra;
  rounds.run_until([&] { return env.model.events_seen() > index; });
  uint64_t close_at = env.model.record(index).cycle;
  env.info(format("CLOSE %u taken at cycle %" PRIu64 " with the walk at list %u", bucket, close_at, rounds.position()));
  expect_walk_on(env, rounds.position(), list, h, walk, in_bucket, "the CLOSE");
  rounds.run_until([&] { return closed >= day_orders; });

  // Each ROLL takes a pool list for its new date, and the CLOSE after it
  // gives one back. A GTD probe shows which list the new date took.
  unsigned date = 0;
  for (int rolls = 0;; ++rolls) {
    if (rolls == 40) throw Fail(format("list %u was not bound again in 40 ROLLs", list));
    feed.take(rounds, Event::roll((env.model.date() + 1) & 0xFFFF, bucket));
    date = (env.model.date() + 32) & 0xFFFF;
    int probe = env.book.take_handle(env.cycle(), 1u << 16);
    if (probe < 0) throw Fail("no handle for a GTD probe");
    feed.take(rounds, env.book.insert_gtd(unsigned(probe), date, env.cycle()));
    if (list_of(env, unsigned(probe)) == list) break;
    feed.take(rounds, Event::close(bucket));
  }
  env.info(format("list %u bound again to date %u", list, date));
  for (size_t k = 0; k < refill; ++k) {
    int handle = env.book.take_handle(env.cycle(), 1u << 16);
    if (handle < 0) throw Fail("no handle to fill the list again");
    feed.extra.push_back(env.book.insert_gtd(unsigned(handle), date, env.cycle()));
  }
  rounds.run_until([&] { return feed.extra.empty(); });
  rounds.run(env.model.params().latency_max + 64);
  uint64_t filled = env.cycle();

  // A whole round from a start after the refill
  rounds.run_until([&] {
    for (const Round& r : rounds.all())
      if (r.begin > filled) return true;
    return false;
  });
  bool measured = false;
  for (const Round& r : rounds.all()) measured = measured || (r.begin <= close_at && r.end >= close_at);
  if (!measured) throw Fail("no round measured across the CLOSE");
  rounds.next = nullptr;
  env.wait_events_sent();
  rounds.expect_full_rate();
  rounds.expect_stall(list, filled);
  rounds.metrics("scrub_round_cycles");
  if (closed != day_orders) throw Fail(format("%zu requests for the %zu orders of the CLOSE", closed, day_orders));
  env.on_request = nullptr;
  env.send(Event::close(other));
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
  wait_scrub_lists(env, l.list_count + 50, quiet_limit(env, interval), "a round with SCRUB_EN set");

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
  wait_audit_fault(env, 2, quiet_limit(env, interval), "SCRUB_EN set again over a planted count mismatch");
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
  wait_scrub_lists(env, resumed + l.list_count, quiet_limit(env, interval), "a round after SNAP_END");
  release(env, r);
  mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches != 1) throw Fail(format("CNT_SCRUB_MISMATCH = %u after the rebuild, expected 1", mismatches));
  env.clear_counters();
  env.final_checks();
}

namespace {

// Full-rate events, most of them AMENDs of far TIME orders, beside DAY
// inserts and cancels that hold the buckets near a level. One bucket at a
// time is closed and drained with the grant high, and a ROLL reopens it
// once its last request is out, so a drain runs nearly all the time.
class GuardedFeed {
 public:
  GuardedFeed(Env& env, std::vector<unsigned> far, unsigned amend_share, size_t day_target)
      : far_(std::move(far)), env_(env), amend_share_(amend_share), day_target_(day_target), date_(env.model.date()) {}

  bool next(Event& e) {
    if (draining_ < 0) {
      int fullest = -1;
      for (unsigned k = 0; k < kBuckets; ++k)
        if (open_[k] && (fullest < 0 || day_[k].size() > day_[fullest].size())) fullest = int(k);
      if (fullest >= 0 && day_[fullest].size() >= kCloseAt) {
        draining_ = fullest;
        expected_ = day_[fullest].size();
        drained_ = 0;
        day_[fullest].clear();
        open_[fullest] = false;
        ++closes;
        e = Event::close(unsigned(fullest));
        return true;
      }
    } else if (drained_ >= expected_) {
      date_ = (date_ + 1) & 0xFFFF;
      e = Event::roll(date_, unsigned(draining_));
      open_[draining_] = true;
      draining_ = -1;
      return true;
    }

    if (env_.rng() % 100 >= amend_share_) {
      size_t resting = 0;
      for (const auto& list : day_) resting += list.size();
      if (resting < day_target_ && insert(e)) return true;
      if (resting >= day_target_ && cancel(e)) return true;
    }
    unsigned handle = far_[env_.rng() % far_.size()];
    e = env_.book.amend(handle, far_time(env_, safe_tick(env_) + 5000 + env_.rng() % 2000));
    return true;
  }

  void on_request(const mg::Request& q) {
    if (draining_ >= 0 && q.cls == mg::kDay && q.key == unsigned(draining_)) ++drained_;
  }

  size_t closes = 0;

 private:
  static constexpr unsigned kBuckets = 8;
  static constexpr size_t kCloseAt = 100;

  bool insert(Event& e) {
    int emptiest = -1;
    for (unsigned k = 0; k < kBuckets; ++k)
      if (open_[k] && (emptiest < 0 || day_[k].size() < day_[emptiest].size())) emptiest = int(k);
    if (emptiest < 0) return false;
    int handle = env_.book.take_handle(env_.cycle(), 1u << 16);
    if (handle < 0) return false;
    e = env_.book.insert_day(unsigned(handle), unsigned(emptiest), env_.cycle());
    day_[emptiest].push_back(unsigned(handle));
    return true;
  }

  bool cancel(Event& e) {
    unsigned k = unsigned(env_.rng() % kBuckets);
    for (unsigned tries = 0; tries < kBuckets && (!open_[k] || day_[k].empty()); ++tries) k = (k + 1) % kBuckets;
    if (!open_[k] || day_[k].empty()) return false;
    std::vector<unsigned>& list = day_[k];
    size_t pick = env_.rng() % list.size();
    unsigned victim = list[pick];
    list[pick] = list.back();
    list.pop_back();
    e = env_.book.cancel(victim, env_.rng() % 2, env_.cycle());
    return true;
  }

  std::vector<unsigned> far_;
  Env& env_;
  unsigned amend_share_;
  size_t day_target_;
  unsigned date_;
  std::vector<unsigned> day_[kBuckets];
  bool open_[kBuckets] = {true, true, true, true, true, true, true, true};
  int draining_ = -1;
  size_t expected_ = 0, drained_ = 0;
};

// Step spacing measured over lists that hold no order
struct Spacing {
  uint64_t cycle = 0;
  unsigned position = 0;
};

}  // namespace

// Steps wait behind drains that take the whole background share of an
// amend-heavy stream at the full rate, until each one is guarded
void test_scrub_guarded(Env& env) {
  static const unsigned shares[3] = {70, 80, 60}, intervals[3] = {0, 3, 20};
  const unsigned amend_share = shares[env.options.seed % 3], interval = intervals[env.options.seed / 3 % 3];
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  env.set_event_gap(2, 2);
  env.set_grant(Grant::kAlways);
  std::vector<unsigned> far;
  for (unsigned handle = 1; handle <= 600; ++handle) {
    insert_time_paced(env, handle, safe_tick(env) + 5000 + env.rng() % 2000);
    far.push_back(handle);
  }
  env.wait_events_sent();

  GuardedFeed feed(env, far, amend_share, 1600);
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { feed.on_request(q); };
  Rounds rounds(env, false);
  rounds.next = [&](Event& e) { return feed.next(e); };
  rounds.set_interval(interval);
  rounds.run(30000);
  size_t closes_before = feed.closes;
  uint64_t enabled = env.cycle();
  rounds.enable();
  rounds.run_until([&] { return rounds.all().size() >= 2; });
  size_t closes = feed.closes - closes_before;
  env.info(format("amend share %u %%, SCRUB_INTERVAL %u: %zu drains in %" PRIu64 " cycles of two rounds", amend_share,
                  interval, closes, env.cycle() - enabled));
  if (closes < 4) throw Fail(format("only %zu drains ran beside two rounds", closes));
  rounds.expect_full_rate();
  rounds.metrics("scrub_round_cycles");

  rounds.next = nullptr;
  settle(env, rounds);
  env.on_request = nullptr;
  uint32_t mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches) throw Fail(format("CNT_SCRUB_MISMATCH = %u after rounds beside drains", mismatches));
  for (unsigned k = 0; k < 8; ++k)
    if (env.model.bucket_open(k)) env.send(Event::close(k));
  env.final_checks();
}

// SCRUB_EN set during the init pass takes effect at INIT_DONE, and round k
// ends at 512k lists
void test_scrub_enable_in_init(Env& env) {
  static const unsigned intervals[3] = {64, 0, 3};
  const unsigned interval = intervals[env.options.seed % 3], bucket = 4;
  const size_t orders = 1200;
  // Odd seeds write at a random cycle of the init pass. Seeds 0 mod 4 start
  // the first transfer in the first cycle after rst_n rises, and seeds 2 mod
  // 4 two cycles later. The block holds apb_pready low past the second
  // access cycle of a transfer that starts in either of the first two.
  const uint64_t delay = env.options.seed % 2 ? 2 + env.rng() % 50000 : env.options.seed % 4 ? 2 : 0;
  env.set_time_rate(0);
  env.reset_dut();
  env.run(delay);
  env.write(MG_GTD_SCRUB_INTERVAL, interval);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_SCRUB_EN);
  uint64_t written = env.apb_access_cycle();

  // CNT_SCRUB_LISTS is read ahead of STATUS, so a STATUS without INIT_DONE
  // covers the count read before it
  unsigned polls = 0;
  uint64_t done_at = 0;
  for (;;) {
    uint32_t count = scrub_lists(env);
    uint32_t status = env.read(MG_GTD_STATUS);
    if (status & MG_GTD_STATUS_INIT_DONE) {
      done_at = env.apb_access_cycle();
      break;
    }
    if (count) throw Fail(format("CNT_SCRUB_LISTS = %u before STATUS.INIT_DONE", count));
    if (env.cycle() > Env::kInitLimit) throw Fail("STATUS.INIT_DONE not set within the initialization limit");
    ++polls;
    env.run(32);
  }
  if (!polls) throw Fail(format("SCRUB_EN written at cycle %" PRIu64 ", after the init pass", written));
  expect_reg(env, MG_GTD_CTRL, MG_GTD_CTRL_SCRUB_EN, "CTRL after the init pass");
  env.info(format("SCRUB_EN written at cycle %" PRIu64 ", INIT_DONE seen at cycle %" PRIu64 ", SCRUB_INTERVAL %u",
                  written, done_at, interval));

  // Round 1 over empty lists, with the block not yet enabled
  Rounds rounds(env, false);
  rounds.set_interval(interval);
  rounds.measure_from(done_at);
  rounds.run_until([&] { return rounds.all().size() >= 1; });

  // A long list whose walk holds the count at its own id in the later rounds
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  rounds.run(16);
  env.set_event_gap(2, 2);
  std::vector<unsigned> day;
  rounds.next = [&](Event& e) {
    if (day.size() == orders) return false;
    day.push_back(unsigned(day.size()) + 1);
    e = env.book.insert_day(day.back(), bucket, env.cycle());
    return true;
  };
  rounds.run_until([&] { return day.size() == orders; });
  rounds.next = nullptr;
  settle(env, rounds);
  uint64_t filled = env.cycle();
  unsigned list = list_of(env, day.front());
  env.info(format("bucket %u in list %u", bucket, list));
  rounds.run_until([&] {
    size_t later = 0;
    for (const Round& r : rounds.all()) later += r.begin > filled;
    return later >= 2;
  });
  rounds.expect_stall(list, filled);
  rounds.metrics("scrub_round_cycles");

  size_t requested = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { requested += q.cls == mg::kDay; };
  env.send(Event::close(bucket));
  env.quiesce();
  env.on_request = nullptr;
  if (requested != orders) throw Fail(format("%zu requests for the %zu orders of bucket %u", requested, orders, bucket));
  env.final_checks();
}

// A walk paused inside a long DAY list while nodes around its place and the
// tail are cancelled and new ones linked. In two variants a CLOSE drains the
// list while the walk is paused, and the walk is resumed after or during the
// drain.
void test_scrub_cancel_paused(Env& env) {
  const unsigned interval = 64, bucket = 1, landmark = 6;
  const size_t orders = 600, landmark_orders = 300;
  const unsigned variant = unsigned(env.options.seed % 3);
  static const char* const variants[3] = {"cancels and inserts", "a drain that ends before the resume",
                                          "a drain under way at the resume"};
  start(env, 0);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  std::vector<unsigned> walked, other;
  unsigned handle = 1;
  for (size_t k = 0; k < orders + landmark_orders; ++k) {
    bool mine = k < orders;
    env.send(env.book.insert_day(handle, mine ? bucket : landmark, env.cycle()));
    (mine ? walked : other).push_back(handle++);
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent();
  env.run(200);
  env.drain_errlog();
  unsigned list = list_of(env, walked.front()), mark = list_of(env, other.front());
  unsigned quiet = std::min(list, mark);
  if (quiet < 64) throw Fail(format("lists %u and %u leave too few empty lists to time the steps", list, mark));
  env.info(format("%s: bucket %u in list %u, bucket %u in list %u", variants[variant], bucket, list, landmark, mark));

  // Step spacing over the empty lists ahead of both
  Rounds rounds(env, false);
  rounds.set_interval(interval);
  rounds.enable();
  Spacing from, to;
  rounds.run_until([&] { return rounds.position() >= 8; });
  from = {env.cycle(), rounds.position()};
  rounds.run_until([&] { return rounds.position() >= quiet; });
  to = {env.cycle(), rounds.position()};
  double spacing = double(to.cycle - from.cycle) / double(to.position - from.position);
  env.info(format("%.2f cycles a step over lists %u to %u", spacing, from.position, to.position));

  // The list ahead ended half a poll before the read that finds the walk on
  // this list, on average. The entry step follows one spacing later and
  // node k one spacing after node k - 1.
  rounds.run_until([&] { return rounds.position() == list; });
  double ended = double(env.cycle()) - kPollCycles / 2.0;
  rounds.run(uint64_t(spacing * double(orders / 4 + env.rng() % (orders / 2) + 2)));
  rounds.pause();
  uint64_t paused = env.apb_access_cycle();
  uint32_t held = scrub_lists(env);
  if (held % kLists != list) throw Fail(format("CNT_SCRUB_LISTS = %u at the pause, the walk should stand on list %u", held, list));
  long last = long((double(paused) - ended) / spacing) - 2;
  last = std::max(0L, std::min(long(orders) - 8, last));
  env.info(format("walk paused at cycle %" PRIu64 " near node %ld of list %u (h=%u)", paused, last, list, walked[last]));

  // The last node visited, its neighbours and the tail go, and new nodes come
  std::vector<unsigned> gone;
  for (long k = std::max(0L, last - 2); k <= last + 2; ++k) gone.push_back(walked[k]);
  gone.push_back(walked.back());
  for (unsigned h : gone) env.send(env.book.cancel(h, env.rng() % 2, env.cycle()));
  std::vector<unsigned> survivors;
  for (unsigned h : walked)
    if (std::find(gone.begin(), gone.end(), h) == gone.end()) survivors.push_back(h);
  for (unsigned k = 0; k < 4; ++k) {
    env.send(env.book.insert_day(handle, bucket, env.cycle()));
    survivors.push_back(handle++);
  }
  env.wait_events_sent();
  rounds.run(2000);

  std::vector<unsigned> drained;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) {
    if (q.cls == mg::kDay && q.key == bucket) drained.push_back(q.handle);
  };
  if (variant) {
    env.send(Event::close(bucket));
    size_t wanted = variant == 1 ? survivors.size() : survivors.size() / 3;
    rounds.run_until([&] { return drained.size() >= wanted; });
    rounds.run(variant == 1 ? env.model.params().latency_max + 200 : 0);
  }
  uint32_t now = scrub_lists(env);
  if (now != held && !(variant && now == held + 1))
    throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u with SCRUB_EN clear", held, now));
  if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) throw Fail("FAULT with the walk paused");

  rounds.resume();
  uint64_t resumed = env.cycle();
  env.info(format("walk resumed at cycle %" PRIu64 " with %zu of %zu requests of list %u sent, CNT_SCRUB_LISTS %u at the "
                  "pause and %u at the resume",
                  resumed, drained.size(), variant ? survivors.size() : size_t(0), list, held, now));
  rounds.run_until([&] { return rounds_after(rounds, resumed) >= 3; });
  rounds.expect_stall(variant ? mark : list, resumed);
  rounds.metrics("scrub_round_cycles");

  // Requests of the list in insertion order of the survivors, and then of the landmark
  if (!variant) env.send(Event::close(bucket));
  env.quiesce();
  expect_sequence(drained, survivors, format("requests of bucket %u", bucket));
  size_t requested = 0;
  env.on_request = [&](uint64_t, const mg::Request& q, uint32_t) { requested += q.cls == mg::kDay && q.key == landmark; };
  env.send(Event::close(landmark));
  env.quiesce();
  env.on_request = nullptr;
  if (requested != other.size())
    throw Fail(format("%zu requests for the %zu orders of bucket %u", requested, other.size(), landmark));
  env.final_checks();
}

namespace {

// Step spacing and round starts

uint64_t step_spacing(unsigned interval) { return std::max<uint64_t>(interval + 1, 7); }

struct ScrubSample {
  uint64_t cycle;
  uint32_t count;
};

// Reads CNT_SCRUB_LISTS back to back until it reaches target
std::vector<ScrubSample> poll_scrub(Env& env, uint32_t target, uint64_t limit, const char* what) {
  std::vector<ScrubSample> samples;
  uint64_t end = env.cycle() + limit;
  for (;;) {
    uint32_t count = scrub_lists(env);
    samples.push_back({env.apb_access_cycle(), count});
    if (count >= target) return samples;
    if (env.cycle() >= end)
      throw Fail(format("CNT_SCRUB_LISTS = %u after %" PRIu64 " cycles waiting for %s (%u)", count, limit, what, target));
  }
}

// Every list finished between two reads was finished by a step of its own,
// so n lists counted between reads a and b need (n - 1) step gaps inside
// b - a - 1 cycles. We try every pair of count changes, which also holds the
// whole round to 511 gaps.
void check_spacing(const std::vector<ScrubSample>& samples, uint64_t spacing, const std::string& what) {
  struct Change {
    uint64_t before_cycle, after_cycle;
    uint32_t before, after;
  };
  std::vector<Change> changes;
  for (size_t k = 1; k < samples.size(); ++k) {
    if (samples[k].count < samples[k - 1].count)
      throw Fail(format("%s: CNT_SCRUB_LISTS fell from %u to %u", what.c_str(), samples[k - 1].count, samples[k].count));
    if (samples[k].count != samples[k - 1].count)
      changes.push_back({samples[k - 1].cycle, samples[k].cycle, samples[k - 1].count, samples[k].count});
  }
  for (size_t p = 0; p < changes.size(); ++p)
    for (size_t q = p; q < changes.size(); ++q) {
      uint64_t lists = changes[q].after - changes[p].before;
      uint64_t window = changes[q].after_cycle - changes[p].before_cycle;
      if ((lists - 1) * spacing > window - 1)
        throw Fail(format("%s: %" PRIu64 " lists finished between the reads at cycles %" PRIu64 " and %" PRIu64
                          " (CNT_SCRUB_LISTS %u to %u), steps at least %" PRIu64 " cycles apart need %" PRIu64,
                          what.c_str(), lists, changes[p].before_cycle, changes[q].after_cycle, changes[p].before,
                          changes[q].after, spacing, (lists - 1) * spacing + 1));
    }
}

// Counts that stood for at least threshold cycles while CNT_SCRUB_LISTS rose
// to until. A long list holds the count at the number of lists the round
// finished ahead of it.
std::vector<uint32_t> long_counts(Env& env, uint32_t until, uint64_t threshold, uint64_t limit, const char* what) {
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> seen;
  uint64_t end = env.cycle() + limit;
  for (;;) {
    uint32_t count = scrub_lists(env);
    uint64_t at = env.apb_access_cycle();
    auto it = seen.find(count);
    if (it == seen.end()) seen[count] = {at, at};
    else it->second.second = at;
    if (count >= until) break;
    if (env.cycle() >= end)
      throw Fail(format("CNT_SCRUB_LISTS = %u after %" PRIu64 " cycles waiting for %s (%u)", count, limit, what, until));
    env.run(13);
  }
  std::vector<uint32_t> values;
  for (const auto& entry : seen)
    if (entry.second.second - entry.second.first >= threshold) values.push_back(entry.first);
  return values;
}

std::string list_text(const std::vector<uint32_t>& values) {
  std::string text;
  for (uint32_t v : values) text += (text.empty() ? "" : " ") + std::to_string(v);
  return text.empty() ? "none" : text;
}

}  // namespace

// On an idle, empty block every list is one step, so CNT_SCRUB_LISTS shows
// every step. Steps must keep max(SCRUB_INTERVAL + 1, 7) cycles apart, and a
// round of 512 steps must end within 512 x (spacing + 64) cycles because
// nothing else wants the list slots. SCRUB_INTERVAL is written with its
// reserved bits set, which must change neither the value read nor the pace.
// A last interval above 4,096 is measured over 40 lists only.
void test_scrub_step_spacing(Env& env) {
  static const unsigned kIntervals[3][3] = {{0, 6, 64}, {3, 7, 150}, {5, 8, 33}};
  const unsigned* intervals = kIntervals[env.options.seed % 3];
  start(env, 0);
  for (int phase = 0; phase < 3; ++phase) {
    const unsigned interval = intervals[phase];
    const uint64_t spacing = step_spacing(interval);

    // New interval with the scrubber paused
    scrub_on(env, false);
    env.run(300);
    uint32_t junk = uint32_t(env.rng() % 0xFFFF + 1) << 16;
    env.write(MG_GTD_SCRUB_INTERVAL, junk | interval);
    if (env.last_slverr()) throw Fail("PSLVERR on a write of SCRUB_INTERVAL");
    expect_reg(env, MG_GTD_SCRUB_INTERVAL, interval, "SCRUB_INTERVAL written with reserved bits set");
    uint32_t paused = scrub_lists(env);
    env.run(200);
    if (scrub_lists(env) != paused) throw Fail("CNT_SCRUB_LISTS moves with SCRUB_EN clear");
    scrub_on(env, true);

    // Two whole rounds from the next round boundary
    const uint64_t round_limit = kLists * (spacing + 64);
    uint32_t first = (paused / kLists + 1) * kLists;
    if (first - paused < 3) first += kLists;
    poll_scrub(env, first, 2 * round_limit + 1000, "the next round boundary");
    std::vector<ScrubSample> samples = poll_scrub(env, first + 2 * kLists, 2 * round_limit + 1000, "two rounds");
    std::string what = format("SCRUB_INTERVAL %u", interval);
    check_spacing(samples, spacing, what);

    uint64_t starts[3] = {0, 0, 0};
    for (int r = 0; r < 3; ++r)
      starts[r] = std::find_if(samples.begin(), samples.end(),
                               [&](const ScrubSample& s) { return s.count >= first + r * kLists; })->cycle;
    for (int r = 0; r < 2; ++r) {
      uint64_t cycles = starts[r + 1] - starts[r];
      if (cycles > round_limit + 3)
        throw Fail(format("%s: a round of an idle block took %" PRIu64 " cycles, the bound is %" PRIu64, what.c_str(),
                          cycles, round_limit));
      if (cycles + 3 < (kLists - 1) * spacing)
        throw Fail(format("%s: a round of an idle block took %" PRIu64 " cycles, below %" PRIu64, what.c_str(), cycles,
                          (kLists - 1) * spacing));
      env.info(format("%s: round of %" PRIu64 " cycles, %.2f per step", what.c_str(), cycles, double(cycles) / kLists));
    }
  }

  // A wide interval over part of a round, so every bit of the field counts
  const unsigned wide = 0x1000 + unsigned(env.rng() % 0x100);
  const uint32_t part = 40;
  scrub_on(env, false);
  env.run(300);
  env.write(MG_GTD_SCRUB_INTERVAL, wide);
  uint32_t from = scrub_lists(env) + 2;
  scrub_on(env, true);
  poll_scrub(env, from, 4 * (wide + 65), "the first lists at the wide interval");
  std::vector<ScrubSample> samples = poll_scrub(env, from + part, (part + 2) * (wide + 65), "lists at the wide interval");
  std::string what = format("SCRUB_INTERVAL %u", wide);
  check_spacing(samples, wide + 1, what);
  uint64_t cycles = samples.back().cycle - samples.front().cycle;
  if (cycles > (part + 1) * (wide + 1 + 64))
    throw Fail(format("%s: %u lists of an idle block took %" PRIu64 " cycles", what.c_str(), part, cycles));
  env.info(format("%s: %u lists in %" PRIu64 " cycles", what.c_str(), part, cycles));
  scrub_on(env, false);
  env.final_checks();
}

// A DAY list of 1,200 orders holds CNT_SCRUB_LISTS still at its place in the
// round, which gives the walk position at the ports. A COUNTER_CLEAR in
// mid-round zeroes the count and leaves the walk where it is. After a rebuild
// the walk starts again at list 0, so the long list comes X lists after
// SNAP_END, where X is its place in the rounds after reset.
void test_scrub_round_restart(Env& env) {
  const unsigned bucket = 1 + unsigned(env.options.seed % 7);
  const unsigned orders = 1200;
  const uint64_t spacing = step_spacing(0);
  const uint64_t threshold = orders * spacing / 2;
  const uint64_t round_limit = (kLists + 2 * orders) * (spacing + 64);
  start(env, 0);
  far_orders(env, 2000, 8);
  for (unsigned h = 0; h < orders; ++h) {
    env.send(env.book.insert_day(h, bucket, env.cycle()));
    if (env.events_queued() > 64) env.run(64);
  }
  env.wait_events_sent();
  env.run(300);
  env.write(MG_GTD_SCRUB_INTERVAL, 0);
  scrub_on(env, true);

  // Place of the long list in the first two rounds
  std::vector<uint32_t> found = long_counts(env, 2 * kLists + 1, threshold, 3 * round_limit, "two rounds");
  if (found.size() != 2 || found[1] != found[0] + kLists || found[0] >= kLists)
    throw Fail(format("the %u-order list held CNT_SCRUB_LISTS at %s in the first two rounds", orders,
                      list_text(found).c_str()));
  const uint32_t place = found[0];
  if (place < 3) throw Fail(format("the long list is list %u of its round, too close to list 0 for this test", place));
  env.info(format("the long list of bucket %u is list %u of a round", bucket, place));

  // Counter clear in mid-round
  std::vector<uint32_t> candidates;
  if (env.options.seed % 2) {
    uint32_t target = 2 * kLists + place;
    poll_scrub(env, target, 2 * round_limit, "the long list in round 3");
    env.run(200);
    uint32_t count = scrub_lists(env);
    if (count != target) throw Fail(format("CNT_SCRUB_LISTS = %u 200 cycles into the long list, expected %u", count, target));
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_COUNTER_CLEAR);
    candidates.push_back(0);
    env.info("COUNTER_CLEAR while the walk is on the long list");
  } else {
    uint32_t position = (place + 100 + uint32_t(env.rng() % 250)) % kLists;
    if (position >= kLists - 2 || position < 3) position = 5;
    poll_scrub(env, 2 * kLists + position, 2 * round_limit, "the clear position in round 3");
    uint32_t count = scrub_lists(env);
    env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN | MG_GTD_CTRL_COUNTER_CLEAR);
    // One list can finish between the read and the clear, and one in the
    // clear's own cycle may land on either side of it
    for (int d = -2; d <= 1; ++d) candidates.push_back(uint32_t(int(place + 2 * kLists) - int(count) + d) % kLists);
    env.info(format("COUNTER_CLEAR at CNT_SCRUB_LISTS %u, the walk on list %u", count, count % kLists));
  }
  uint32_t highest = *std::max_element(candidates.begin(), candidates.end());
  found = long_counts(env, highest + kLists + 1, threshold, 3 * round_limit, "two rounds after COUNTER_CLEAR");
  bool clear_ok = found.size() == 2 && found[1] == found[0] + kLists &&
                  std::find(candidates.begin(), candidates.end(), found[0]) != candidates.end();
  if (!clear_ok)
    throw Fail(format("after COUNTER_CLEAR the long list held CNT_SCRUB_LISTS at %s, expected one of %s and 512 more",
                      list_text(found).c_str(), list_text(candidates).c_str()));
  const uint32_t stall = found[1];

  // Fault while the walk is on the long list, then a rebuild
  uint32_t target = stall + kLists;
  poll_scrub(env, target, 2 * round_limit, "the long list before the fault");
  strike_known(env, 2003, env.book.cancel(2003, false, env.cycle()), kFrontEnd);
  uint32_t at_fault = scrub_lists(env);
  if (at_fault != target)
    throw Fail(format("CNT_SCRUB_LISTS = %u in FAULT, the walk was on the long list at %u", at_fault, target));
  env.drain_errlog();
  request_rebuild(env, Clearing::kReady, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  wait_rebuild_ready(env, 200000, Clearing::kReady, 8);
  uint32_t ready = scrub_lists(env);
  if (ready != at_fault) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u in FAULT", at_fault, ready));
  send_snapshot(env, Snapshot::kAfterReplies);
  wait_recovered(env, 400000, 8);

  found = long_counts(env, at_fault + place + kLists + 40, threshold, 3 * round_limit, "two rounds after SNAP_END");
  if (found.size() != 2 || found[0] != at_fault + place || found[1] != found[0] + kLists)
    throw Fail(format("after SNAP_END at CNT_SCRUB_LISTS %u the long list held the count at %s, expected %u and %u "
                      "(list %u of rounds from list 0)",
                      at_fault, list_text(found).c_str(), at_fault + place, at_fault + place + kLists, place));
  scrub_on(env, false);
  env.final_checks();
}

}  // namespace tb
