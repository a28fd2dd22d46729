// Unit test of mg_session against a C++ model of the bindings, the bucket
// history and the filing of DAY and GTD snapshot records

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_session_top.h"
#include "verilated.h"

#ifndef POOL_BITS
#define POOL_BITS 6
#endif
#ifndef SESS_BITS
#define SESS_BITS 3
#endif
#ifndef DATE_BITS
#define DATE_BITS 5
#endif
#ifndef WHEEL_SLOTS
#define WHEEL_SLOTS 448
#endif

namespace {

constexpr int kLopLink = 1;
constexpr int kLopClose = 6;
constexpr int kLopRoll = 7;
constexpr int kSrcFe = 0;
constexpr int kOpcInsert = 1;
constexpr int kOpcSnapOrder = 8;
constexpr int kClassDay = 1;
constexpr int kClassGtd = 2;
constexpr unsigned kErrNone = 0;
constexpr unsigned kErrSessionClosed = 9;
constexpr unsigned kErrDateRange = 10;
constexpr unsigned kErrSnapMisplaced = 15;

constexpr int kSessions = 1 << SESS_BITS;
constexpr int kDates = 1 << DATE_BITS;
constexpr int kPoolSize = 1 << POOL_BITS;
constexpr int kPoolBase = WHEEL_SLOTS;
constexpr int kListCount = kPoolBase + kPoolSize;
constexpr int kFreeReset = kPoolSize - kSessions - kDates;

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

constexpr int kListW = clog2(kListCount);

// Field access on Verilator signals of any width
uint32_t field(uint64_t word, int lsb, int width) {
  return static_cast<uint32_t>((word >> lsb) & ((1ull << width) - 1));
}

template <std::size_t N>
uint32_t field(const VlWide<N>& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    value |= ((wide[pos / 32] >> (pos % 32)) & 1u) << bit;
  }
  return value;
}

// What a bucket remembers of its last reopening
struct History {
  bool reopened = false;
  uint16_t reopen_date = 0;
  bool prev_valid = false;
  int prev_list = 0;
  bool prev_dated = false;
  uint16_t prev_date = 0;
};

// Model of the session manager, written from the unit's specification
struct Model {
  uint16_t date = 0;
  std::vector<bool> open;
  std::vector<int> bucket_list;
  std::vector<int> ring_list;
  std::deque<int> free_lists;
  std::vector<History> history;
  std::vector<bool> drained;
  bool overdue_valid = false;
  int overdue_list = 0;

  void reset() {
    date = 0;
    open.assign(kSessions, true);
    history.assign(kSessions, History());
    drained.assign(kSessions, false);
    overdue_valid = false;
    bucket_list.resize(kSessions);
    ring_list.resize(kDates);
    for (int bucket = 0; bucket < kSessions; bucket++) bucket_list[bucket] = kPoolBase + bucket;
    for (int slot = 0; slot < kDates; slot++) ring_list[slot] = kPoolBase + kSessions + slot;
    free_lists.clear();
    for (int entry = 0; entry < kFreeReset; entry++)
      free_lists.push_back(kPoolBase + kSessions + kDates + entry);
  }

  int closed_count() const {
    int count = 0;
    for (bool bit : open) count += bit ? 0 : 1;
    return count;
  }

  // Closed buckets take fresh lists in bucket order from the FIFO head. The
  // ROLL bucket's turn goes to the ring entry of the new date.
  void roll(uint16_t new_date, int roll_bucket) {
    for (int bucket = 0; bucket < kSessions; bucket++) {
      if (open[bucket]) continue;
      History& h = history[bucket];
      h.prev_list = bucket_list[bucket];
      h.prev_valid = !drained[bucket];
      h.prev_dated = h.reopened;
      h.prev_date = h.reopen_date;
      h.reopened = true;
      h.reopen_date = new_date;
    }
    drained.assign(kSessions, false);
    int slot = new_date & (kDates - 1);
    std::vector<int> fresh(free_lists.begin(), free_lists.begin() + closed_count());
    int taken = 0;
    for (int bucket = 0; bucket < kSessions; bucket++) {
      if (open[bucket]) continue;
      if (bucket == roll_bucket) {
        bucket_list[bucket] = ring_list[slot];
        ring_list[slot] = fresh[taken];
      } else {
        bucket_list[bucket] = fresh[taken];
      }
      taken++;
    }
    for (int pop = 0; pop < taken; pop++) free_lists.pop_front();
    open.assign(kSessions, true);
    date = new_date;
  }

  // A list back from the emitter ends its bucket's current or previous turn
  void list_returned(int list) {
    for (int bucket = 0; bucket < kSessions; bucket++) {
      History& h = history[bucket];
      if (h.prev_valid && h.prev_list == list) h.prev_valid = false;
      if (!open[bucket] && bucket_list[bucket] == list) drained[bucket] = true;
    }
  }

  bool rolled() const {
    for (const History& h : history)
      if (h.reopened) return true;
    return false;
  }

  // Expected placement of a DAY or GTD event, from doc/interface.rst
  struct Filing {
    unsigned code = kErrNone;
    int list = 0;
    uint32_t key = 0;
  };

  Filing file(int opcode, int cls, int session, uint16_t record_date) const {
    Filing f;
    int bucket = session & (kSessions - 1);
    uint16_t ahead = static_cast<uint16_t>(record_date - date);
    bool in_ring = ahead >= 1 && ahead <= kDates;
    bool past = ahead == 0 || ahead >= 0x8000;
    bool snap = opcode == kOpcSnapOrder;
    f.key = cls == kClassDay ? static_cast<uint32_t>(session) : record_date;
    if (!snap) {
      if (cls == kClassDay && !open[bucket]) {
        f.code = kErrSessionClosed;
      } else if (cls == kClassGtd && !in_ring) {
        f.code = kErrDateRange;
      } else {
        f.list = cls == kClassDay ? bucket_list[bucket] : ring_list[record_date & (kDates - 1)];
      }
      return f;
    }
    if (cls == kClassGtd && in_ring) {
      f.list = ring_list[record_date & (kDates - 1)];
      return f;
    }
    if (!past || (cls == kClassGtd && !rolled())) {
      f.code = kErrDateRange;
      return f;
    }
    auto back = [&](uint16_t value) { return static_cast<uint16_t>(date - value); };
    const History& h = history[bucket];
    bool overdue = false;
    if (!h.reopened || back(record_date) <= back(h.reopen_date)) {
      overdue = !open[bucket] && drained[bucket];
      f.list = bucket_list[bucket];
    } else if (h.prev_valid && (!h.prev_dated || back(record_date) <= back(h.prev_date))) {
      f.list = h.prev_list;
    } else {
      overdue = true;
    }
    if (overdue) {
      if (overdue_valid) {
        f.list = overdue_list;
      } else {
        f.code = kErrSnapMisplaced;
      }
    }
    return f;
  }
};

struct Inputs {
  bool iss_valid = false;
  int iss_src = kSrcFe;
  int iss_code = 0;
  uint32_t iss_list = 0;
  uint32_t iss_key = 0;
  bool ret_valid = false;
  int ret_list = 0;
  bool date_we = false;
  uint16_t date_wdata = 0;
  bool snap_begin = false;
};

// A list handed to the drain and the cycle from which it may come back
struct Drain {
  int list;
  uint64_t ready;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : context_(new VerilatedContext), rng_(seed) {
    context_->fatalOnError(false);
    top_.reset(new Vtb_session_top(context_.get()));
  }

  ~Bench() { top_->final(); }

  // Drive reset, asynchronously in the middle of a cycle. The first call
  // raises rst_n before lowering it, because a reset that starts low has no
  // falling edge.
  void reset() {
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    apply(Inputs());
    top_->eval();
    model_.reset();
    drains_.clear();
    compare("reset");
    for (int cycle = 0; cycle < 3; cycle++) clock(Inputs(), false);
    top_->rst_n = 1;
    top_->eval();
  }

  // One clock edge with the given inputs, applied to the model as well
  void clock(const Inputs& in, bool step_model = true) {
    apply(in);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    if (step_model && top_->rst_n) step(in);
    compare("cycle");
    probe_records();
    if (context_->gotError()) {
      errors_++;
      context_->gotError(false);
    }
  }

  // Front end and emitter actions
  Inputs idle() { return Inputs(); }

  Inputs close(int bucket) {
    Inputs in;
    in.iss_valid = true;
    in.iss_code = kLopClose;
    in.iss_list = bucket;
    in.iss_key = static_cast<uint32_t>(random(1 << 16));
    return in;
  }

  Inputs roll(int bucket) {
    Inputs in;
    in.iss_valid = true;
    in.iss_code = kLopRoll;
    in.iss_key = static_cast<uint16_t>(model_.date + 1);
    in.iss_list = bucket;
    return in;
  }

  Inputs snap_begin() {
    Inputs in;
    in.snap_begin = true;
    return in;
  }

  Inputs date_write(uint16_t date) {
    Inputs in;
    in.date_we = true;
    in.date_wdata = date;
    return in;
  }

  bool roll_allowed(int bucket) const {
    return !model_.open[bucket] && static_cast<int>(model_.free_lists.size()) >= model_.closed_count();
  }

  int random(int bound) { return std::uniform_int_distribution<int>(0, bound - 1)(rng_); }

  // Adds a pending return to the inputs when one is ready
  void offer_return(Inputs& in, int percent) {
    if (drains_.empty() || random(100) >= percent) return;
    int pick = random(static_cast<int>(drains_.size()));
    if (drains_[pick].ready > cycle_) return;
    in.ret_valid = true;
    in.ret_list = drains_[pick].list;
    drains_.erase(drains_.begin() + pick);
  }

  void return_all() {
    while (!drains_.empty()) {
      Inputs in;
      in.ret_valid = true;
      in.ret_list = drains_.front().list;
      drains_.pop_front();
      clock(in);
    }
  }

  int random_open() {
    std::vector<int> choices;
    for (int bucket = 0; bucket < kSessions; bucket++)
      if (model_.open[bucket]) choices.push_back(bucket);
    return choices.empty() ? -1 : choices[random(static_cast<int>(choices.size()))];
  }

  int random_closed() {
    std::vector<int> choices;
    for (int bucket = 0; bucket < kSessions; bucket++)
      if (!model_.open[bucket]) choices.push_back(bucket);
    return choices.empty() ? -1 : choices[random(static_cast<int>(choices.size()))];
  }

  const Model& model() const { return model_; }
  uint64_t probes() const { return probes_; }
  int pool_free() const { return top_->ss_pool_free; }
  int mismatches() const { return mismatches_ + errors_; }

  void fail(const char* reason) {
    std::printf("  %s\n", reason);
    mismatches_++;
  }

 private:
  void apply(const Inputs& in) {
    top_->le_iss_valid = in.iss_valid;
    top_->le_iss_src = in.iss_src;
    top_->le_iss_code = in.iss_code;
    top_->le_iss_list = in.iss_list;
    top_->le_iss_key = in.iss_key;
    top_->em_pool_ret_valid = in.ret_valid;
    top_->em_pool_ret_list = in.ret_list;
    top_->rg_date_we = in.date_we;
    top_->rg_date_wdata = in.date_wdata;
    top_->fe_snap_begin = in.snap_begin;
    top_->fe_snap_end = 0;
  }

  void step(const Inputs& in) {
    bool rolls = in.iss_valid && in.iss_code == kLopRoll;
    if (in.ret_valid && !rolls) model_.list_returned(in.ret_list);
    if (in.ret_valid && rolls) {
      // The ROLL sees the return of a closed bucket's list as already drained
      for (int bucket = 0; bucket < kSessions; bucket++) {
        History& h = model_.history[bucket];
        if (model_.open[bucket] && h.prev_valid && h.prev_list == in.ret_list) h.prev_valid = false;
        if (!model_.open[bucket] && model_.bucket_list[bucket] == in.ret_list) model_.drained[bucket] = true;
      }
    }
    if (in.snap_begin && !model_.overdue_valid && !model_.free_lists.empty()) {
      model_.overdue_valid = true;
      model_.overdue_list = model_.free_lists.front();
      model_.free_lists.pop_front();
    }
    if (in.iss_valid && in.iss_code == kLopClose) {
      int bucket = static_cast<int>(in.iss_list) & (kSessions - 1);
      model_.open[bucket] = false;
      drains_.push_back({model_.bucket_list[bucket], cycle_ + 1 + static_cast<uint64_t>(random(40))});
    }
    if (in.iss_valid && in.iss_code == kLopRoll) {
      model_.roll(static_cast<uint16_t>(in.iss_key), static_cast<int>(in.iss_list) & (kSessions - 1));
    } else if (in.date_we) {
      model_.date = in.date_wdata;
    }
    if (in.ret_valid) model_.free_lists.push_back(in.ret_list);
  }

  void compare(const char* where) {
    bool ok = true;
    for (int bucket = 0; bucket < kSessions; bucket++) {
      ok &= field(top_->ss_open, bucket, 1) == (model_.open[bucket] ? 1u : 0u);
      ok &= field(top_->ss_bucket_list, bucket * kListW, kListW) ==
            static_cast<uint32_t>(model_.bucket_list[bucket]);
    }
    for (int slot = 0; slot < kDates; slot++)
      ok &= field(top_->ss_ring_list, slot * kListW, kListW) == static_cast<uint32_t>(model_.ring_list[slot]);
    ok &= top_->ss_date == model_.date;
    ok &= top_->ss_pool_free == model_.free_lists.size();
    ok &= top_->ss_overdue_valid == model_.overdue_valid;
    for (int bucket = 0; bucket < kSessions; bucket++) {
      const History& h = model_.history[bucket];
      ok &= field(top_->ss_reopen_valid, bucket, 1) == (h.reopened ? 1u : 0u);
      uint16_t reopen_age = static_cast<uint16_t>(model_.date - h.reopen_date);
      uint16_t prev_age = static_cast<uint16_t>(model_.date - h.prev_date);
      if (h.reopened) ok &= field(top_->ss_reopen_age, bucket * 16, 16) == reopen_age;
      ok &= field(top_->ss_prev_valid, bucket, 1) == (h.prev_valid ? 1u : 0u);
      if (h.prev_valid) {
        ok &= field(top_->ss_prev_list, bucket * kListW, kListW) == static_cast<uint32_t>(h.prev_list);
        ok &= field(top_->ss_prev_dated, bucket, 1) == (h.prev_dated ? 1u : 0u);
        if (h.prev_dated) ok &= field(top_->ss_prev_age, bucket * 16, 16) == prev_age;
      }
    }
    if (!ok) {
      if (mismatches_ < 5)
        std::printf("  mismatch at %s %llu: date %u/%u pool %u/%zu\n", where,
                    static_cast<unsigned long long>(cycle_), top_->ss_date, model_.date, top_->ss_pool_free,
                    model_.free_lists.size());
      mismatches_++;
    }
  }

  // Dates near D, near the bucket's reopen dates, at the 2^15 boundary and at random
  uint16_t pick_date(int bucket) {
    const History& h = model_.history[bucket];
    int delta = random(5) - 2;
    switch (random(7)) {
      case 0: return static_cast<uint16_t>(model_.date - random(4));
      case 1: return static_cast<uint16_t>(model_.date + random(kDates + 2));
      case 2: return static_cast<uint16_t>(h.reopen_date + delta);
      case 3: return static_cast<uint16_t>(h.prev_date + delta);
      case 4: return static_cast<uint16_t>(model_.date + 0x8000 + delta);
      case 5: return static_cast<uint16_t>(model_.date - random(3 * kDates));
      default: return static_cast<uint16_t>(random(1 << 16));
    }
  }

  void probe_records() {
    if (!top_->rst_n) return;
    for (int probe = 0; probe < 6; probe++) {
      int opcode = random(5) == 0 ? kOpcInsert : kOpcSnapOrder;
      int cls = random(2) ? kClassDay : kClassGtd;
      int session = random(8);
      uint16_t record_date = pick_date(session & (kSessions - 1));
      top_->rec_opcode = opcode;
      top_->rec_class = cls;
      top_->rec_session = session;
      top_->rec_date = record_date;
      top_->eval();
      Model::Filing f = model_.file(opcode, cls, session, record_date);
      probes_++;
      bool ok = top_->rec_code == f.code;
      if (ok && f.code == kErrNone)
        ok = top_->rec_list == static_cast<uint32_t>(f.list) && top_->rec_key == f.key &&
             top_->rec_class_out == static_cast<uint32_t>(cls);
      if (!ok) {
        if (mismatches_ < 5)
          std::printf("  filing at %llu: opcode %d class %d session %d date %04x (D %04x): code %u list %u "
                      "key %u, expected code %u list %d key %u\n",
                      static_cast<unsigned long long>(cycle_), opcode, cls, session, record_date,
                      model_.date, top_->rec_code, top_->rec_list, top_->rec_key, f.code, f.list, f.key);
        mismatches_++;
      }
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_session_top> top_;
  std::mt19937 rng_;
  Model model_;
  std::deque<Drain> drains_;
  uint64_t cycle_ = 0;
  uint64_t probes_ = 0;
  int mismatches_ = 0;
  int errors_ = 0;
};

// Scenarios

// Closes every bucket, lets the lists drain back and rolls
void close_and_roll(Bench& bench) {
  for (int bucket = 0; bucket < kSessions; bucket++) bench.clock(bench.close(bucket));
  for (int cycle = 0; cycle < 50; cycle++) bench.clock(bench.idle());
  bench.return_all();
  bench.clock(bench.roll(kSessions - 1));
  for (int cycle = 0; cycle < 4; cycle++) bench.clock(bench.idle());
}

// Rolls before the drains finish, so every return comes after the ROLL
void returns_after_roll(Bench& bench) {
  for (int bucket = 0; bucket < kSessions; bucket += 2) bench.clock(bench.close(bucket));
  bench.clock(bench.roll(0));
  for (int cycle = 0; cycle < 50; cycle++) bench.clock(bench.idle());
  bench.return_all();
  bench.clock(bench.idle());
}

// Rolls three times around the ring with one bucket
void ring_wrap(Bench& bench) {
  for (int lap = 0; lap < 3 * kDates + 1; lap++) {
    int bucket = lap & (kSessions - 1);
    bench.clock(bench.close(bucket));
    bench.clock(bench.idle());
    bench.clock(bench.roll(bucket));
    Inputs in = bench.idle();
    bench.offer_return(in, 100);
    bench.clock(in);
    bench.return_all();
  }
}

// Sets the date before enable and rolls through the 16-bit wrap
void date_wrap(Bench& bench) {
  bench.clock(bench.date_write(0x1234));
  bench.clock(bench.date_write(0xFFFD));
  for (int step = 0; step < 6; step++) {
    bench.clock(bench.close(1 % kSessions));
    bench.clock(bench.roll(1 % kSessions));
    bench.return_all();
  }
}

// Holds every return until the pool runs short, then releases them
void pool_exhaustion(Bench& bench) {
  int rolls = 0;
  for (;;) {
    for (int bucket = 0; bucket < kSessions; bucket++)
      if (bench.model().open[bucket]) bench.clock(bench.close(bucket));
    int bucket = rolls & (kSessions - 1);
    if (!bench.roll_allowed(bucket)) break;
    bench.clock(bench.roll(bucket));
    rolls++;
  }
  if (rolls != kFreeReset / kSessions || bench.pool_free() != kFreeReset % kSessions)
    bench.fail("pool ran short at the wrong point");

  for (int cycle = 0; cycle < 50; cycle++) bench.clock(bench.idle());
  bench.return_all();
  if (!bench.roll_allowed(0)) bench.fail("pool did not recover");
  bench.clock(bench.roll(0));
  bench.clock(bench.idle());
}

// Lands a pool return in the same cycle as every ROLL
void return_with_roll(Bench& bench) {
  for (int round = 0; round < 2 * kDates; round++) {
    for (int bucket = 0; bucket < kSessions; bucket++)
      if (bench.model().open[bucket] && bench.random(2)) bench.clock(bench.close(bucket));
    int bucket = bench.random_closed();
    if (bucket < 0) {
      bucket = 0;
      bench.clock(bench.close(bucket));
    }
    for (int cycle = 0; cycle < 45; cycle++) bench.clock(bench.idle());
    if (!bench.roll_allowed(bucket)) bench.return_all();
    Inputs in = bench.roll(bucket);
    bench.offer_return(in, 100);
    bench.clock(in);
    bench.return_all();
  }
}

// Other operations and invalid issues must leave the bindings alone
void other_operations(Bench& bench) {
  for (int cycle = 0; cycle < 400; cycle++) {
    Inputs in;
    in.iss_valid = bench.random(2);
    in.iss_src = bench.random(4);
    in.iss_code = bench.random(16);
    in.iss_list = bench.random(kListCount);
    in.iss_key = bench.random(1 << 16);
    if (in.iss_valid && (in.iss_code == kLopClose || in.iss_code == kLopRoll)) in.iss_code = kLopLink;
    if (!in.iss_valid && bench.random(2)) in.iss_code = bench.random(2) ? kLopClose : kLopRoll;
    bench.clock(in);
  }
}

// CLOSE and ROLL with the closed list still draining. A DAY record dated
// before the ROLL belongs to that list while it waits and goes to the
// overdue list once it is back. The probes check every cycle.
void reopen_while_draining(Bench& bench) {
  int bucket = kSessions - 1;
  bench.clock(bench.snap_begin());
  for (int day = 0; day < 4; day++) {
    bench.clock(bench.close(bucket));
    for (int cycle = 0; cycle < 3; cycle++) bench.clock(bench.idle());
    bench.clock(bench.roll(bucket));
    for (int cycle = 0; cycle < 3; cycle++) bench.clock(bench.idle());
    bench.return_all();
    bench.clock(bench.idle());
  }
}

// Random traffic with resets under load
void random_soak(Bench& bench) {
  for (int cycle = 0; cycle < 20000; cycle++) {
    Inputs in = bench.idle();
    int choice = bench.random(100);
    if (choice < 8) {
      int bucket = bench.random_open();
      if (bucket >= 0) in = bench.close(bucket);
    } else if (choice < 14) {
      int bucket = bench.random_closed();
      if (bucket >= 0 && bench.roll_allowed(bucket)) in = bench.roll(bucket);
    } else if (choice < 40) {
      in.iss_valid = true;
      in.iss_code = kLopLink;
      in.iss_list = bench.random(kListCount);
      in.iss_key = bench.random(1 << 16);
    }
    bench.offer_return(in, 30);
    bench.clock(in);
    if (bench.random(5000) == 0) bench.reset();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int arg = 1; arg + 1 < argc; arg++)
    if (std::string(argv[arg]) == "--seed") seed = static_cast<uint32_t>(std::strtoul(argv[arg + 1], nullptr, 0));

  struct Scenario {
    const char* name;
    std::function<void(Bench&)> run;
  };
  const std::vector<Scenario> scenarios = {
      {"reset_values", [](Bench& bench) { bench.clock(bench.idle()); }},
      {"close_and_roll", close_and_roll},
      {"returns_after_roll", returns_after_roll},
      {"ring_wrap", ring_wrap},
      {"date_wrap", date_wrap},
      {"pool_exhaustion", pool_exhaustion},
      {"return_with_roll", return_with_roll},
      {"other_operations", other_operations},
      {"random_soak", random_soak},
      {"reopen_while_draining", reopen_while_draining},
      {"random_soak_overdue", [](Bench& bench) {
         bench.clock(bench.snap_begin());
         random_soak(bench);
       }},
  };

  int passed = 0;
  int failed = 0;
  for (const Scenario& scenario : scenarios) {
    Bench bench(seed);
    bench.reset();
    scenario.run(bench);
    if (bench.mismatches() == 0 && bench.probes() > 0) {
      passed++;
      std::printf("PASS %s\n", scenario.name);
    } else {
      failed++;
      std::printf("FAIL %s: %d mismatches or assertion failures\n", scenario.name, bench.mismatches());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
