// Tick and cascade engine unit test against a behavioural list engine, slot
// table and emitter
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmg_tick_engine.h"
#include "verilated.h"

#ifndef L0B
#define L0B 8
#define L1B 6
#define L2B 6
#define L3B 6
#define NODE_BITS 16
#endif

namespace {

constexpr int kL0Slots = 1 << L0B;
constexpr int kL1Slots = 1 << L1B;
constexpr int kL2Slots = 1 << L2B;
constexpr int kL3Slots = 1 << L3B;
constexpr int kL1Base = kL0Slots;
constexpr int kL2Base = kL1Base + kL1Slots;
constexpr int kL3Base = kL2Base + kL2Slots;
constexpr int kWheelLists = kL3Base + kL3Slots;
constexpr int kSuperShift = L0B + L1B;
constexpr int kHyperShift = L0B + L1B + L2B;
constexpr int kWheelBits = L0B + L1B + L2B + L3B;
constexpr uint64_t kHorizon = uint64_t{1} << kWheelBits;
constexpr int kNodes = 1 << NODE_BITS;
constexpr int kEntryW = 3 * NODE_BITS + 1;
constexpr uint64_t kNsPerTick = 1000000;

constexpr int kLopLink = 1;
constexpr int kLopUnlink = 2;
constexpr int kLopMove = 4;
constexpr int kLopTick = 5;
constexpr int kLopCheckout = 8;
constexpr int kLopCheckin = 9;
constexpr int kLopAdvance = 12;
constexpr int kSrcFe = 0;
constexpr int kSrcTe = 1;
constexpr int kResOk = 0;
constexpr int kResMismatch = 3;
constexpr int kResFault = 4;
constexpr int kExecDelay = 5;
constexpr int kSbDepth = 16;
constexpr int kFnsLat = 2;

struct Op {
  uint64_t exec;
  int src;
  int code;
  int list;
  int node;
  bool chain;
  uint64_t target;
  bool fault;
};

struct Node {
  uint64_t tick = 0;
  int list = -1;
  bool live = false;
};

struct Fns {
  uint64_t due;
  bool found;
  int index;
};

int level_of(int list) {
  if (list < kL1Base) return 0;
  if (list < kL2Base) return 1;
  if (list < kL3Base) return 2;
  return 3;
}

int level_base(int level) {
  static const int bases[4] = {0, kL1Base, kL2Base, kL3Base};
  return bases[level];
}

int level_slots(int level) {
  static const int slots[4] = {kL0Slots, kL1Slots, kL2Slots, kL3Slots};
  return slots[level];
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), context_(new VerilatedContext) {
    context_->assertOn(true);
    top_.reset(new Vmg_tick_engine(context_.get()));
    lists_.resize(kWheelLists);
    visible_.assign(kWheelLists, 0);
    nodes_.resize(kNodes);
    for (int node = kNodes - 1; node >= 0; node--) free_.push_back(node);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->time_ns = time_ns_;
    drive_idle();
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
  }

  // Stimulus knobs
  double fe_rate = 0.0;
  double insert_share = 0.8;
  double refuse_rate = 0.0;
  int drain_max = 0;
  int room_limit = 1 << 30;
  uint64_t insert_span = kHorizon;
  bool enable = false;
  bool hold = false;
  double fault_rate = 0.0;

  uint64_t time_ns_ = 0;
  uint64_t cycle = 0;
  int errors = 0;
  uint64_t expired = 0;
  uint64_t inserted = 0;
  uint64_t last_tick_grant_cycle = 0;
  uint64_t last_tick_grant_target = 0;
  uint64_t last_push_cycle = 0;
  uint64_t te_grants = 0;
  uint64_t code_count[16] = {};
  uint64_t mismatches = 0;
  uint64_t faults = 0;
  uint64_t resumes = 0;

  Vmg_tick_engine* top() { return top_.get(); }

  void error(const char* what, uint64_t a = 0, uint64_t b = 0) {
    errors++;
    if (errors <= 20) {
      printf("ERROR cycle %lu: %s (%lu, %lu) cur %lu now %lu f0 %lu\n",
             static_cast<unsigned long>(cycle), what, static_cast<unsigned long>(a),
             static_cast<unsigned long>(b), static_cast<unsigned long>(top_->te_cur),
             static_cast<unsigned long>(top_->te_now_tick),
             static_cast<unsigned long>(top_->te_f0));
    }
  }

  void step() {
    uint64_t cur = top_->te_cur;
    uint64_t f0 = top_->te_f0;
    uint64_t f1 = top_->te_f1;
    uint64_t f2 = top_->te_f2;

    // Results, find-next-set and occupancy for this cycle
    drive_idle();
    drive_results();
    drive_fns();
    drive_checked_out();
    drain();
    int pending = static_cast<int>(drains_.size());
    top_->em_l0_pending = pending != 0;
    top_->em_l0_room = pending < room_limit;
    if (top_->le_res_valid && top_->le_res_status == kResFault) {
      fault_hold_begin_ = cycle + 3;
      fault_hold_end_ = fault_hold_begin_ + 20 + rng_() % 200;
    }
    bool held = hold || (cycle >= fault_hold_begin_ && cycle < fault_hold_end_);
    top_->au_hold = held;
    top_->rg_enable = enable;
    top_->au_init_done = 1;
    top_->time_ns = time_ns_;

    // Arbitration
    bool fe_take = !held && fe_rate > 0 && uniform() < fe_rate;
    bool te_grant = false;
    if (top_->te_op_valid && !fe_take && !held && uniform() >= refuse_rate) {
      te_grant = true;
      if (top_->te_op_chk && scoreboard_hit(top_->te_op_chk_lo, top_->te_op_chk_hi)) {
        te_grant = false;
      }
      if (top_->te_op_code == kLopCheckin && checked_out_ >= 0 &&
          !lists_[checked_out_].empty()) {
        te_grant = false;
      }
    }
    top_->le_te_grant = te_grant;
    top_->eval();

    // Samples taken at the edge
    if (top_->te_st_fns_req) {
      sample_fns(top_->te_st_fns_level, top_->te_st_fns_start);
    }
    if (te_grant) {
      issue_te(cur, f0);
    }
    if (fe_take) {
      issue_fe(cur, f0, f1, f2);
    }

    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle++;

    for (int list = 0; list < kWheelLists; list++) {
      visible_[list] = static_cast<int>(lists_[list].size());
    }
    execute();
    while (!scoreboard_.empty() && scoreboard_.front().first + kSbDepth <= cycle) {
      scoreboard_.pop_front();
    }
  }

  // Orders still on the wheel that should have expired
  int stranded() {
    int count = 0;
    uint64_t cur = top_->te_cur;
    for (int list = 0; list < kWheelLists; list++) {
      for (int node : lists_[list]) {
        if (nodes_[node].tick <= cur) count++;
      }
    }
    return count;
  }

  bool quiet() { return ops_.empty() && drains_.empty() && !top_->te_op_valid; }

 private:
  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }

  // The emitter takes a pushed slot some time later and expires what it holds
  void drain() {
    while (!drains_.empty() && drains_.front().done <= cycle) {
      Drain entry = drains_.front();
      for (int node : lists_[entry.list]) {
        if (nodes_[node].tick != entry.target) {
          error("drained order of another tick", nodes_[node].tick, entry.target);
        }
        if (nodes_[node].tick < last_expired_) error("expiry order", nodes_[node].tick);
        last_expired_ = nodes_[node].tick;
        nodes_[node].list = -1;
        nodes_[node].live = false;
        free_.push_back(node);
        expired++;
      }
      lists_[entry.list].clear();
      drains_.erase(drains_.begin());
    }
  }

  void drive_idle() {
    top_->le_te_grant = 0;
    top_->le_res_valid = 0;
    top_->le_res_src = 0;
    top_->le_res_code = 0;
    top_->le_res_status = 0;
    top_->le_res_head = 0;
    top_->le_res_count = 0;
    top_->st_fns_valid = 0;
    top_->st_fns_found = 0;
    top_->st_fns_index = 0;
  }

  bool scoreboard_hit(int lo, int hi) {
    for (auto& entry : scoreboard_) {
      if (entry.second.first <= hi && entry.second.second >= lo) return true;
    }
    return false;
  }

  void sample_fns(int level, int start) {
    Fns result{cycle + kFnsLat, false, 0};
    for (int slot = start; slot < level_slots(level); slot++) {
      if (visible_[level_base(level) + slot] != 0) {
        result.found = true;
        result.index = slot;
        break;
      }
    }
    fns_.push_back(result);
  }

  void drive_fns() {
    while (!fns_.empty() && fns_.front().due <= cycle) {
      if (fns_.front().due == cycle) {
        top_->st_fns_valid = 1;
        top_->st_fns_found = fns_.front().found;
        top_->st_fns_index = fns_.front().index;
      }
      fns_.pop_front();
    }
  }

  void drive_checked_out() {
    uint64_t head = 0;
    uint64_t count = 0;
    if (checked_out_ >= 0) {
      count = visible_[checked_out_];
      head = lists_[checked_out_].empty() ? 0 : lists_[checked_out_].front();
    }
    uint64_t entry = head | (count << (2 * NODE_BITS));
#if (2 * (3 * NODE_BITS + 1)) > 64
    for (auto& word : top_->st_co_entry.m_storage) word = 0;
    for (int bit = 0; bit < kEntryW; bit++) {
      if ((entry >> bit) & 1) {
        int position = kEntryW + bit;
        top_->st_co_entry.m_storage[position / 32] |= 1u << (position % 32);
      }
    }
#else
    top_->st_co_entry = entry << kEntryW;
#endif
  }

  void drive_results() {
    for (auto& result : results_) {
      if (result.first == cycle) {
        const Op& op = result.second.op;
        top_->le_res_valid = 1;
        top_->le_res_src = op.src;
        top_->le_res_code = op.code;
        top_->le_res_status = result.second.status;
        top_->le_res_head = result.second.head;
        top_->le_res_count = result.second.count;
      }
    }
    while (!results_.empty() && results_.front().first <= cycle) results_.pop_front();
  }

  void issue_te(uint64_t cur, uint64_t f0) {
    te_grants++;
    code_count[top_->te_op_code & 15]++;
    if (top_->te_op_code == kLopMove && !top_->te_op_chain) resumes++;
    Op op{cycle + kExecDelay, kSrcTe, top_->te_op_code, top_->te_op_list, top_->te_op_node,
          top_->te_op_chain != 0, 0, false};
    if (op.code == kLopTick) {
      uint64_t next = cur + 1;
      uint64_t page = next >> L0B;
      int start = static_cast<int>(next & (kL0Slots - 1));
      int final_slot = op.list;
      op.target = (page << L0B) | static_cast<uint64_t>(final_slot);
      if (final_slot < start || op.target > top_->te_now_tick) {
        error("tick target", op.target, top_->te_now_tick);
      }
      if ((page > f0)) error("tick ahead of frontier", page, f0);
      for (int slot = start; slot < final_slot; slot++) {
        if (!lists_[slot].empty()) error("tick skips an occupied slot", slot);
      }
      if (final_slot > start &&
          (!top_->te_op_chk || top_->te_op_chk_lo != start ||
           static_cast<int>(top_->te_op_chk_hi) < final_slot - 1)) {
        error("tick skip range not checked", start, final_slot);
      }
      last_tick_grant_cycle = cycle;
      last_tick_grant_target = op.target;
    }
    if (op.code == kLopMove) {
      int level = level_of(op.list);
      int lo = level_base(level - 1);
      scoreboard_.push_back({cycle, {lo, lo + level_slots(level - 1) - 1}});
      op.fault = fault_rate > 0 && uniform() < fault_rate;
    }
    ops_.push_back(op);
  }

  void issue_fe(uint64_t cur, uint64_t f0, uint64_t f1, uint64_t f2) {
    Op op{cycle + kExecDelay, kSrcFe, 0, 0, 0, false, 0, false};
    if (!free_.empty() && uniform() < insert_share) {
      uint64_t span = std::min<uint64_t>(insert_span, kHorizon - 1);
      uint64_t tick = cur + 1 + (rng_() % span);
      int list;
      if ((tick >> L0B) <= f0) {
        list = static_cast<int>(tick & (kL0Slots - 1));
      } else if ((tick >> kSuperShift) <= f1) {
        list = kL1Base + static_cast<int>((tick >> L0B) & (kL1Slots - 1));
      } else if ((tick >> kHyperShift) <= f2) {
        list = kL2Base + static_cast<int>((tick >> kSuperShift) & (kL2Slots - 1));
      } else {
        list = kL3Base + static_cast<int>((tick >> kHyperShift) & (kL3Slots - 1));
      }
      int node = free_.back();
      free_.pop_back();
      nodes_[node].tick = tick;
      nodes_[node].live = true;
      nodes_[node].list = -1;
      op.code = kLopLink;
      op.list = list;
      op.node = node;
      scoreboard_.push_back({cycle, {list, list}});
      inserted++;
    } else {
      std::vector<int> candidates;
      for (int attempt = 0; attempt < 8; attempt++) {
        int node = static_cast<int>(rng_() % kNodes);
        if (nodes_[node].live && nodes_[node].list >= 0) {
          candidates.push_back(node);
          break;
        }
      }
      if (candidates.empty()) return;
      op.code = kLopUnlink;
      op.node = candidates[0];
    }
    ops_.push_back(op);
  }

  struct Result {
    Op op;
    int status;
    int head;
    int count;
  };

  void result(const Op& op, int status, int head, int count) {
    results_.push_back({cycle, Result{op, status, head, count}});
  }

  void remove_node(int node) {
    int list = nodes_[node].list;
    if (list < 0) return;
    auto& entries = lists_[list];
    entries.erase(std::find(entries.begin(), entries.end(), node));
    nodes_[node].list = -1;
  }

  void execute() {
    while (!ops_.empty() && ops_.front().exec <= cycle) {
      Op op = ops_.front();
      ops_.pop_front();
      if (op.src == kSrcFe) {
        if (op.code == kLopLink) {
          lists_[op.list].push_back(op.node);
          nodes_[op.node].list = op.list;
        } else if (nodes_[op.node].live && nodes_[op.node].list >= 0) {
          remove_node(op.node);
          nodes_[op.node].live = false;
          free_.push_back(op.node);
        }
        result(op, kResOk, 0, 0);
        continue;
      }
      switch (op.code) {
        case kLopTick: {
          if (!lists_[op.list].empty()) {
            for (auto& drain : drains_) {
              if (drain.list == op.list) error("slot pushed twice", op.list);
            }
            uint64_t done = cycle + 1 + (drain_max ? rng_() % drain_max : 0);
            if (!drains_.empty()) done = std::max(done, drains_.back().done);
            drains_.push_back({done, op.list, op.target});
            last_push_cycle = cycle;
          }
          result(op, kResOk, 0, 0);
          break;
        }
        case kLopAdvance:
          if (!lists_[op.list].empty()) error("advance over an occupied slot", op.list);
          result(op, kResOk, 0, 0);
          break;
        case kLopCheckout:
          checked_out_ = op.list;
          result(op, kResOk, lists_[op.list].empty() ? 0 : lists_[op.list].front(),
                 static_cast<int>(lists_[op.list].size()));
          break;
        case kLopCheckin:
          if (!lists_[op.list].empty()) error("checkin of an occupied slot", op.list);
          checked_out_ = -1;
          result(op, kResOk, 0, 0);
          break;
        case kLopMove: {
          auto& entries = lists_[op.list];
          int expected = op.chain ? chain_next_ : op.node;
          if (op.fault) {
            chain_next_ = -2;
            faults++;
            result(op, kResFault, 0, static_cast<int>(entries.size()));
            break;
          }
          if (entries.empty() || entries.front() != expected) {
            chain_next_ = -2;
            mismatches++;
            result(op, kResMismatch, entries.empty() ? 0 : entries.front(),
                   static_cast<int>(entries.size()));
            break;
          }
          int node = entries.front();
          entries.pop_front();
          uint64_t tick = nodes_[node].tick;
          int level = level_of(op.list);
          int dest;
          uint64_t frontier;
          uint64_t group;
          if (level == 1) {
            dest = static_cast<int>(tick & (kL0Slots - 1));
            frontier = top_->te_f0;
            group = tick >> L0B;
          } else if (level == 2) {
            dest = kL1Base + static_cast<int>((tick >> L0B) & (kL1Slots - 1));
            frontier = top_->te_f1;
            group = tick >> kSuperShift;
          } else {
            dest = kL2Base + static_cast<int>((tick >> kSuperShift) & (kL2Slots - 1));
            frontier = top_->te_f2;
            group = tick >> kHyperShift;
          }
          if (group != frontier + 1) error("cascade of an order from another group", tick);
          lists_[dest].push_back(node);
          nodes_[node].list = dest;
          chain_next_ = entries.empty() ? -1 : entries.front();
          result(op, kResOk, entries.empty() ? 0 : entries.front(),
                 static_cast<int>(entries.size()));
          break;
        }
        default:
          error("unexpected operation", op.code);
          break;
      }
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmg_tick_engine> top_;
  std::vector<std::deque<int>> lists_;
  std::vector<int> visible_;
  std::vector<Node> nodes_;
  std::vector<int> free_;
  std::deque<Op> ops_;
  std::deque<std::pair<uint64_t, Result>> results_;
  std::deque<Fns> fns_;
  std::deque<std::pair<uint64_t, std::pair<int, int>>> scoreboard_;
  struct Drain {
    uint64_t done;
    int list;
    uint64_t target;
  };
  std::vector<Drain> drains_;
  int checked_out_ = -1;
  uint64_t fault_hold_begin_ = 0;
  uint64_t fault_hold_end_ = 0;
  int chain_next_ = -2;
  uint64_t last_expired_ = 0;
};

int passed = 0;
int failed = 0;

void check(bool ok, const char* what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", what);
  }
}

// Run until cur has caught up and nothing is in flight
uint64_t settle(Bench& bench, uint64_t limit) {
  uint64_t start = bench.cycle;
  int calm = 0;
  while (bench.cycle - start < limit && calm < 64) {
    bench.step();
    bool caught_up = bench.top()->te_cur >= bench.top()->te_now_tick;
    calm = (caught_up && bench.quiet()) ? calm + 1 : 0;
  }
  return bench.cycle - start;
}

void start(Bench& bench, uint64_t time_ns) {
  bench.time_ns_ = time_ns;
  for (int cycle = 0; cycle < 200; cycle++) bench.step();
  bench.enable = true;
  settle(bench, 10000);
}

// Idle tick latency: from the cycle time_ns crosses an edge to the TICK grant
void idle_latency(uint64_t seed) {
  Bench bench(seed);
  start(bench, uint64_t{1765000000000} * kNsPerTick + 400000);
  uint64_t worst_grant = 0;
  uint64_t worst_push = 0;
  for (int edge = 0; edge < 100; edge++) {
    uint64_t tick = bench.top()->te_now_tick + 1;
    bench.fe_rate = 0.5;
    bench.insert_span = 4;
    for (int cycle = 0; cycle < 40; cycle++) bench.step();
    bench.fe_rate = 0;
    settle(bench, 1000);
    uint64_t crossed = bench.cycle;
    bench.time_ns_ = tick * kNsPerTick;
    while (bench.last_tick_grant_target < tick && bench.cycle - crossed < 1000) bench.step();
    uint64_t grant = bench.last_tick_grant_cycle - crossed;
    for (int cycle = 0; cycle < 10; cycle++) bench.step();
    uint64_t push = bench.last_push_cycle >= crossed ? bench.last_push_cycle - crossed : 0;
    worst_grant = std::max(worst_grant, grant);
    worst_push = std::max(worst_push, push);
    settle(bench, 1000);
  }
  printf("idle tick: edge to TICK grant at most %lu cycles, to due push at most %lu cycles\n",
         static_cast<unsigned long>(worst_grant), static_cast<unsigned long>(worst_push));
  check(bench.errors == 0, "idle latency model errors");
  check(worst_grant <= 12, "idle latency edge to TICK grant");
}

// Forward step over the whole horizon on an empty wheel
void catch_up(uint64_t seed) {
  Bench bench(seed);
  uint64_t base = uint64_t{1765000000000} * kNsPerTick;
  start(bench, base);
  uint64_t from = bench.top()->te_cur;
  bench.time_ns_ = base + kHorizon * kNsPerTick;
  uint64_t begin = bench.cycle;
  uint64_t grants_before = bench.te_grants;
  while (bench.top()->te_cur < bench.top()->te_now_tick ||
         bench.top()->te_now_tick == from) {
    bench.step();
    if (bench.cycle - begin > 40000000) break;
  }
  uint64_t cycles = bench.cycle - begin;
  uint64_t pages = kHorizon >> L0B;
  uint64_t ops = bench.te_grants - grants_before;
  printf("catch-up over %lu ticks (%lu pages): %lu cycles, %.2f cycles and %.2f operations per "
         "page\n",
         static_cast<unsigned long>(kHorizon), static_cast<unsigned long>(pages),
         static_cast<unsigned long>(cycles), static_cast<double>(cycles) / pages,
         static_cast<double>(ops) / pages);
  check(bench.top()->te_cur == bench.top()->te_now_tick, "catch-up reaches now_tick");
  check(bench.errors == 0, "catch-up model errors");
}

// Random traffic, time steps, refusals, holds and faults
void random_traffic(uint64_t seed, uint64_t cycles) {
  Bench bench(seed);
  std::mt19937_64 rng(seed * 7919);
  uint64_t base = uint64_t{1765000000000} * kNsPerTick + (rng() % kNsPerTick);
  start(bench, base);
  bench.fe_rate = 0.4;
  bench.refuse_rate = 0.2;
  bench.drain_max = 60;
  bench.room_limit = 3;
  bench.fault_rate = 0.002;
  bench.insert_span = kHorizon / 2;
  uint64_t hold_until = 0;
  uint64_t span_change = 0;
  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    if (cycle >= span_change) {
      uint64_t choice = rng() % 4;
      bench.insert_span = choice == 0 ? 8 : choice == 1 ? (uint64_t{1} << (L0B + 2))
                                                        : kHorizon / (1 + (rng() % 4));
      span_change = cycle + 2000 + rng() % 20000;
    }
    uint64_t roll = rng() % 100000;
    if (roll < 1500) {
      bench.time_ns_ += rng() % (3 * kNsPerTick);
    } else if (roll < 1520) {
      bench.time_ns_ += (rng() % (uint64_t{1} << (L0B + L1B))) * kNsPerTick;
    } else if (roll < 1530) {
      bench.time_ns_ -= std::min<uint64_t>(bench.time_ns_ - base,
                                           (rng() % (4 * kL0Slots)) * kNsPerTick);
    } else if (roll < 1532) {
      hold_until = bench.cycle + 50 + rng() % 2000;
    }
    bench.hold = bench.cycle < hold_until;
    bench.step();
  }
  bench.fe_rate = 0;
  bench.hold = false;
  bench.refuse_rate = 0;
  bench.fault_rate = 0;
  uint64_t tail = settle(bench, 4 * kHorizon + 100000);
  printf("random traffic seed %lu: %lu inserted, %lu expired, settled in %lu cycles\n",
         static_cast<unsigned long>(seed), static_cast<unsigned long>(bench.inserted),
         static_cast<unsigned long>(bench.expired), static_cast<unsigned long>(tail));
  printf("  TICK %lu, ADVANCE %lu, CHECKOUT %lu, MOVE %lu (%lu unchained), CHECKIN %lu, "
         "mismatch %lu, fault %lu\n",
         static_cast<unsigned long>(bench.code_count[kLopTick]),
         static_cast<unsigned long>(bench.code_count[kLopAdvance]),
         static_cast<unsigned long>(bench.code_count[kLopCheckout]),
         static_cast<unsigned long>(bench.code_count[kLopMove]),
         static_cast<unsigned long>(bench.resumes),
         static_cast<unsigned long>(bench.code_count[kLopCheckin]),
         static_cast<unsigned long>(bench.mismatches), static_cast<unsigned long>(bench.faults));
  check(bench.code_count[kLopMove] > 0 && bench.mismatches > 0, "random traffic cascades orders");
  if (bench.top()->te_cur != bench.top()->te_now_tick) {
    printf("  stuck: cur %lu now %lu f0 %lu f1 %lu f2 %lu op %d code %d list %d pending %d\n",
           static_cast<unsigned long>(bench.top()->te_cur),
           static_cast<unsigned long>(bench.top()->te_now_tick),
           static_cast<unsigned long>(bench.top()->te_f0),
           static_cast<unsigned long>(bench.top()->te_f1),
           static_cast<unsigned long>(bench.top()->te_f2), bench.top()->te_op_valid,
           bench.top()->te_op_code, bench.top()->te_op_list, bench.top()->em_l0_pending);
  }
  check(bench.top()->te_cur == bench.top()->te_now_tick, "random traffic catches up");
  check(bench.stranded() == 0, "no order left at or before cur");
  check(bench.errors == 0, "random traffic model errors");
  check(bench.expired > 0, "random traffic expired orders");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 400000;
  int seeds = 4;
  for (int arg = 1; arg < argc; arg++) {
    unsigned long value;
    if (sscanf(argv[arg], "+seed=%lu", &value) == 1) seed = value;
    if (sscanf(argv[arg], "+cycles=%lu", &value) == 1) cycles = value;
    if (sscanf(argv[arg], "+seeds=%lu", &value) == 1) seeds = static_cast<int>(value);
  }
  idle_latency(seed);
  catch_up(seed);
  for (int run = 0; run < seeds; run++) random_traffic(seed + run, cycles);
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
