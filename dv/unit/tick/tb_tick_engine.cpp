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
#ifndef SESS_B
#define SESS_B 3
#define POOL_B 6
#define DATE_B 5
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
constexpr int kSessions = 1 << SESS_B;
constexpr int kPoolLists = 1 << POOL_B;
constexpr int kDates = 1 << DATE_B;

// A waiting close holds a pool list that no ring date holds
constexpr size_t kCloseMax = kPoolLists - kDates;
constexpr int kListBits = [] {
  int bits = 0;
  while ((1 << bits) < kWheelLists + kPoolLists) bits++;
  return bits;
}();

constexpr int kLopLink = 1;
constexpr int kLopUnlink = 2;
constexpr int kLopMove = 4;
constexpr int kLopTick = 5;
constexpr int kLopClose = 6;
constexpr int kLopPush = 13;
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
constexpr int kClassTime = 0;
constexpr int kClassDay = 1;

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
  bool kept = false;
};

// A CLOSE as the tick engine must serve it. A late one is due at once,
// behind every close already due, so it is ordered as a close at cur.
struct Close {
  uint64_t tick;
  bool late;
  int list;
  uint64_t issued;
  uint64_t order = 0;
};

// A list pushed onto the due queue, in execute order
struct Due {
  bool close;
  int list;
  uint64_t tick;
  uint64_t cur;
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
    for (int bucket = 0; bucket < kSessions; bucket++) bucket_list_[bucket] = next_pool_list();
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
  uint64_t insert_min = 1;
  size_t resting_target = 0;
  bool first_priority = false;
  bool real_rate = false;
  bool enable = false;
  bool hold = false;
  double fault_rate = 0.0;
  double close_share = 0.0;
  uint64_t close_span = 64;
  bool refuse_push = false;
  uint64_t push_at = ~uint64_t{0};
  uint64_t trace_from = getenv("TB_TRACE") ? strtoull(getenv("TB_TRACE"), nullptr, 0) : ~uint64_t{0};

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
  uint64_t closes_issued = 0;
  uint64_t closes_late = 0;
  uint64_t push_grants = 0;
  uint64_t push_after_close = 0;
  uint64_t worst_push_wait = 0;
  std::vector<Due> due_log;
  std::vector<Due> push_log;
  std::vector<Close> close_log;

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
    int pending = 0;
    for (auto& entry : drains_) pending += entry.list < kL1Base ? 1 : 0;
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
    if (real_rate) {
      real_phase_ += 5;
      time_ns_ += real_phase_ / 3;
      real_phase_ %= 3;
    }
    top_->time_ns = time_ns_;

    // Arbitration. CLOSE takes effect in every audit state, and the front end
    // is never granted in the cycle after a CLOSE.
    bool bubble = close_cycle_ + 1 == cycle;
    bool close_wanted = !bubble && open_bucket() >= 0 &&
                        (!close_requests_.empty() ||
                         (close_share > 0 && fe_rate > 0 && closes_.size() < kCloseMax &&
                          uniform() < close_share * fe_rate));
    bool fe_take = close_wanted || (!bubble && !insert_requests_.empty()) ||
                   (!bubble && !held && fe_rate > 0 && uniform() < fe_rate);
    if (first_priority && top_->te_op_valid && top_->te_op_first && !held) fe_take = false;

    // A PUSH planned for this cycle is granted even beside a CLOSE. The top
    // never pairs the two, as the issue bus carries one operation a cycle, but
    // the close queue takes a pop in the cycle of a take and the bench drives
    // that pairing on purpose.
    bool planned = top_->te_op_valid && top_->te_op_code == kLopPush && cycle == push_at &&
                   (!fe_take || close_wanted) && !held;
    bool te_grant = false;
    if (top_->te_op_valid && (!fe_take || planned) && !held &&
        (planned || uniform() >= refuse_rate)) {
      te_grant = true;
      if (top_->te_op_chk && scoreboard_hit(top_->te_op_chk_lo, top_->te_op_chk_hi)) {
        te_grant = false;
      }
      if (top_->te_op_code == kLopCheckin && checked_out_ >= 0 &&
          !lists_[checked_out_].empty()) {
        te_grant = false;
      }
      if (top_->te_op_code == kLopPush && refuse_push && !planned) te_grant = false;
    }
    top_->le_te_grant = te_grant;
    if (te_grant) {
      top_->le_iss_valid = 1;
      top_->le_iss_src = kSrcTe;
      top_->le_iss_code = top_->te_op_code;
      top_->le_iss_list = top_->te_op_list;
    }
    if (fe_take && close_wanted) {
      issue_close(cur);
    }
    top_->eval();

    // Samples taken at the edge
    if (top_->te_st_fns_req) {
      sample_fns(top_->te_st_fns_level, top_->te_st_fns_start);
    }
    if (te_grant) {
      issue_te(cur, f0);
    }
    if (cycle >= trace_from && cycle < trace_from + 200) {
      printf("%lu: valid %d code %d list %d grant %d close %d cur %lu\n",
             static_cast<unsigned long>(cycle), top_->te_op_valid, top_->te_op_code,
             top_->te_op_list, te_grant, fe_take && close_wanted,
             static_cast<unsigned long>(cur));
    }
    if (fe_take && !close_wanted) {
      issue_fe(cur, f0, f1, f2);
    }

    context_->time(cycle);
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle++;

    for (int list = 0; list < kWheelLists; list++) {
      visible_[list] = static_cast<int>(lists_[list].size());
    }
    execute();
    rebind();
    track_due(top_->te_cur);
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

  // Directed stimulus, issued at the next front-end slot
  void close_at(uint64_t tick, bool late) { close_requests_.push_back({tick, late, 0, 0}); }
  void insert_at(uint64_t tick) { insert_requests_.push_back(tick); }
  size_t closes_waiting() const { return closes_.size(); }
  uint64_t max_close_tick() const {
    uint64_t tick = 0;
    for (auto& close : closes_) tick = std::max(tick, close.tick);
    return tick;
  }

 private:
  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }

  // The emitter takes a pushed slot some time later and expires what it holds
  void drain() {
    while (!drains_.empty() && drains_.front().done <= cycle) {
      Drain entry = drains_.front();
      if (entry.list >= kWheelLists) {
        drains_.erase(drains_.begin());
        continue;
      }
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

  int next_pool_list() { return kWheelLists + static_cast<int>(pool_next_++ % kPoolLists); }

  void drive_buckets() {
    uint64_t words[8] = {};
    for (int bucket = 0; bucket < kSessions; bucket++) {
      for (int bit = 0; bit < kListBits; bit++) {
        if ((bucket_list_[bucket] >> bit) & 1) {
          int position = bucket * kListBits + bit;
          words[position / 64] |= uint64_t{1} << (position % 64);
        }
      }
    }
#if (SESS_B == 3)
    for (int word = 0; word < 3; word++) {
      top_->ss_bucket_list[word] = static_cast<uint32_t>(words[word / 2] >> (32 * (word % 2)));
    }
#else
    top_->ss_bucket_list = words[0];
#endif
  }

  // The session manager rebinds a closed bucket at a ROLL, never in the cycle
  // after its CLOSE.
  void rebind() {
    while (!rebinds_.empty() && rebinds_.front().first <= cycle) {
      int bucket = rebinds_.front().second;
      bucket_list_[bucket] = next_pool_list();
      reopen_[bucket] = cycle + 2;
      rebinds_.pop_front();
    }
  }

  // A bucket closes again only after the ROLL that rebinds it, and never in
  // the cycle right after that ROLL
  int open_bucket() {
    int offset = static_cast<int>(rng_() % kSessions);
    for (int index = 0; index < kSessions; index++) {
      int bucket = (offset + index) % kSessions;
      if (reopen_[bucket] <= cycle) return bucket;
    }
    return -1;
  }

  // The close due first: the least order tick, ties in stream order
  size_t head_index() const {
    size_t head = 0;
    for (size_t index = 1; index < closes_.size(); index++) {
      if (closes_[index].order < closes_[head].order) head = index;
    }
    return head;
  }

  const Close& head() const { return closes_[head_index()]; }

  bool head_due(uint64_t cur) const { return !closes_.empty() && head().order <= cur; }

  void track_due(uint64_t cur) {
    if (head_due(cur) && due_since_ == 0) due_since_ = cycle;
  }

  void issue_close(uint64_t cur) {
    Close close{0, false, 0, cycle};
    if (!close_requests_.empty()) {
      close = close_requests_.front();
      close_requests_.pop_front();
      close.issued = cycle;
    } else {
      close.late = uniform() < 0.3;
      close.tick = close.late ? cur - std::min<uint64_t>(cur, rng_() % 8)
                              : cur + 1 + rng_() % std::max<uint64_t>(close_span, 1);
    }
    if (!close.late && close.tick <= cur) close.late = true;
    if (close.late) closes_late++;
    close.order = close.late ? cur : close.tick;
    close_cycle_ = cycle;
    int bucket = open_bucket();
    reopen_[bucket] = ~uint64_t{0};
    close.list = bucket_list_[bucket];
    closes_.push_back(close);
    close_log.push_back(close);
    rebinds_.push_back({cycle + 2 + rng_() % 4, bucket});
    closes_issued++;
    top_->le_iss_valid = 1;
    top_->le_iss_src = kSrcFe;
    top_->le_iss_code = kLopClose;
    top_->le_iss_list = bucket;
    top_->le_iss_key = close.tick & (kHorizon - 1);
    top_->le_iss_class = close.late ? kClassDay : kClassTime;
  }

  void drive_idle() {
    top_->le_iss_valid = 0;
    top_->le_iss_src = 0;
    top_->le_iss_code = 0;
    top_->le_iss_list = 0;
    top_->le_iss_key = 0;
    top_->le_iss_class = 0;
    drive_buckets();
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
      if (head_due(cur)) error("TICK while a close is due", op.target, head().tick);
      if (!closes_.empty() && op.target > head().order) {
        error("TICK past a waiting close tick", op.target, head().order);
      }
      last_tick_grant_cycle = cycle;
      last_tick_grant_target = op.target;
    }
    if (op.code == kLopPush) {
      if (closes_.empty()) {
        error("PUSH without a waiting close", op.list);
      } else {
        size_t index = head_index();
        const Close& close = closes_[index];
        if (!head_due(cur)) error("PUSH of a close not yet due", close.tick, cur);
        if (op.list != close.list) error("PUSH of another list", op.list, close.list);
        push_log.push_back({true, op.list, close.tick, cur});
        closes_.erase(closes_.begin() + static_cast<long>(index));
      }
      if (due_since_ != 0) worst_push_wait = std::max(worst_push_wait, cycle - due_since_);
      due_since_ = 0;
      push_grants++;
      if (close_cycle_ + 1 == cycle) push_after_close++;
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
    bool directed = !insert_requests_.empty();
    bool room = resting_target == 0 || kNodes - free_.size() < resting_target;
    if (!free_.empty() && (directed || (room && uniform() < insert_share))) {
      uint64_t span = std::min<uint64_t>(insert_span, kHorizon - 1);
      uint64_t tick = cur + insert_min + (rng_() % span);
      if (directed) {
        tick = insert_requests_.front();
        insert_requests_.pop_front();
        if (tick <= cur || tick - cur >= kHorizon) {
          error("directed insert out of range", tick, cur);
          return;
        }
      }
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
      nodes_[node].kept = directed;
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
        if (nodes_[node].live && nodes_[node].list >= 0 && !nodes_[node].kept) {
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
            due_log.push_back({false, op.list, op.target, 0});
            last_push_cycle = cycle;
          }
          result(op, kResOk, 0, 0);
          break;
        }
        case kLopPush: {
          uint64_t done = cycle + 1 + (drain_max ? rng_() % drain_max : 0);
          if (!drains_.empty()) done = std::max(done, drains_.back().done);
          drains_.push_back({done, op.list, 0});
          due_log.push_back({true, op.list, 0, 0});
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
  int bucket_list_[kSessions] = {};
  uint64_t reopen_[kSessions] = {};
  uint64_t pool_next_ = 0;
  std::deque<Close> closes_;
  std::deque<Close> close_requests_;
  std::deque<uint64_t> insert_requests_;
  std::deque<std::pair<uint64_t, int>> rebinds_;
  uint64_t due_since_ = 0;
  uint64_t real_phase_ = 0;
  uint64_t close_cycle_ = ~uint64_t{0} - 1;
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

// Run until cur has caught up and nothing is in flight, and done() holds too,
// for 64 cycles. step advances the bench by one cycle.
template <typename Step, typename Done>
uint64_t settle(Bench& bench, uint64_t limit, Step step, Done done) {
  uint64_t start = bench.cycle;
  int calm = 0;
  while (bench.cycle - start < limit && calm < 64) {
    step();
    bool caught_up = bench.top()->te_cur >= bench.top()->te_now_tick;
    calm = (caught_up && bench.quiet() && done()) ? calm + 1 : 0;
  }
  return bench.cycle - start;
}

uint64_t settle(Bench& bench, uint64_t limit) {
  return settle(bench, limit, [&] { bench.step(); }, [] { return true; });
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

constexpr uint64_t kBaseTick = uint64_t{1765000000000} >> (L0B + L1B) << (L0B + L1B);

void run(Bench& bench, int cycles) {
  for (int cycle = 0; cycle < cycles; cycle++) bench.step();
}

// Start with cur at a given tick, mid-tick in time
uint64_t start_at(Bench& bench, uint64_t tick) {
  start(bench, tick * kNsPerTick + 400000);
  return bench.top()->te_cur;
}

// A CLOSE with its close tick ahead holds cur there until its PUSH issues
void close_hold(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 100);
  uint64_t close = cur + 5;
  bench.refuse_push = true;
  bench.close_at(close, false);
  run(bench, 20);
  bench.time_ns_ = (cur + 20) * kNsPerTick;
  run(bench, 3000);
  check(bench.top()->te_cur == close, "a waiting close holds cur at its close tick");
  check(bench.closes_waiting() == 1, "the held close is still waiting");
  bench.refuse_push = false;
  settle(bench, 10000);
  check(bench.top()->te_cur == cur + 20, "cur moves on after the PUSH");
  check(bench.push_log.size() == 1 && bench.push_log[0].cur == close,
        "the PUSH issues with cur at the close tick");
  check(bench.errors == 0, "close hold model errors");
}

// A late CLOSE pushes at once, and so does a close time of 0
void close_late(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 300);
  bench.close_at(cur - 2, true);
  run(bench, 100);
  bench.close_at(0, true);
  run(bench, 100);
  printf("late close: due to PUSH grant at most %lu cycles\n",
         static_cast<unsigned long>(bench.worst_push_wait));
  check(bench.push_grants == 2, "late closes push");
  check(bench.worst_push_wait <= 12, "late close pushes at once");
  check(bench.top()->te_cur == cur, "late closes leave cur alone");
  check(bench.errors == 0, "late close model errors");
}

// Closes of a directed case as the tick engine must serve them: the issued
// closes sorted by order tick, ties in stream order
std::vector<Close> expected_closes(const Bench& bench) {
  std::vector<Close> closes = bench.close_log;
  std::stable_sort(closes.begin(), closes.end(),
                   [](const Close& a, const Close& b) { return a.order < b.order; });
  return closes;
}

// Each close pushed in the expected order, with cur at its order tick
bool closes_in_order(const Bench& bench) {
  std::vector<Close> closes = expected_closes(bench);
  if (bench.push_log.size() != closes.size()) return false;
  for (size_t index = 0; index < closes.size(); index++) {
    if (bench.push_log[index].list != closes[index].list) return false;
    if (bench.push_log[index].cur != closes[index].order) return false;
  }
  return true;
}

// Due lists in execute order, a close as its order tick plus a half so that
// it sorts right after the slot of that tick
std::vector<double> due_places(const Bench& bench, uint64_t base) {
  std::vector<double> places;
  size_t pushed = 0;
  for (const Due& due : bench.due_log) {
    if (due.close) {
      uint64_t at = pushed < bench.push_log.size() ? bench.push_log[pushed].cur : 0;
      places.push_back(static_cast<double>(at - base) + 0.5);
      pushed++;
    } else {
      places.push_back(static_cast<double>(due.tick - base));
    }
  }
  return places;
}

void print_places(const char* name, const std::vector<double>& places) {
  printf("%s:", name);
  for (double place : places) {
    if (place != static_cast<uint64_t>(place)) {
      printf(" close@%lu", static_cast<unsigned long>(place));
    } else {
      printf(" %lu", static_cast<unsigned long>(place));
    }
  }
  printf("\n");
}

// Offsets of the defect cases, scaled down where the horizon is short
constexpr uint64_t kFar = kHorizon >= 1024 ? 400 : kHorizon * 3 / 4;
constexpr uint64_t kNear = kFar / 2;

// Waiting closes leave in close tick order, and a late one at once
void close_order(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 600);
  const uint64_t ticks[] = {cur + 50, cur + 20, cur - 1, cur + 60, cur + 20};
  for (size_t index = 0; index < std::min<size_t>(5, kCloseMax); index++) {
    bench.close_at(ticks[index], ticks[index] < cur);
  }
  run(bench, 100);
  check(bench.push_grants == 1 && bench.push_log[0].tick == cur - 1,
        "a late close behind waiting ones pushes at once");
  bench.time_ns_ = (cur + 100) * kNsPerTick;
  settle(bench, 20000);
  check(closes_in_order(bench), "closes in close tick order, ties in stream order");
  check(bench.closes_waiting() == 0, "every close pushed");
  check(bench.errors == 0, "close order model errors");
}

// As many closes as the pool allows all wait, none is forced due early, and
// they leave in close tick order
void close_many(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 900);
  for (size_t index = 0; index < kCloseMax; index++) {
    bench.close_at(cur + 40 + 3 * ((kCloseMax - index) / 2), false);
  }
  run(bench, 400);
  check(bench.closes_waiting() == kCloseMax, "the queue holds every close the pool allows");
  check(bench.push_grants == 0 && bench.top()->te_cur == cur, "no close is forced due");
  bench.time_ns_ = (cur + 60 + 3 * kCloseMax) * kNsPerTick;
  settle(bench, 100000);
  check(closes_in_order(bench), "a full queue leaves in close tick order");
  check(bench.errors == 0, "close many model errors");
}

// A PUSH granted in the cycle after a CLOSE issues pops the head while the
// new entry is inserted
void close_push_during_insert(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 1500);
  bench.refuse_push = true;
  bench.close_at(cur - 3, true);
  run(bench, 40);
  check(bench.push_grants == 0, "the late PUSH is held back");
  bench.close_at(cur + 5, false);
  bench.close_at(cur - 1, true);
  bench.refuse_push = false;
  run(bench, 100);
  check(bench.push_after_close >= 1, "a PUSH grant meets an insert");
  check(bench.push_grants == 2, "both late closes push at once");
  bench.time_ns_ = (cur + 10) * kNsPerTick;
  settle(bench, 10000);
  check(closes_in_order(bench), "closes in order around the insert");
  check(bench.errors == 0, "close insert model errors");
}

// Case A: a late CLOSE behind a waiting one pushes at once
void close_late_behind_waiting(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 2000);
  bench.insert_at(cur + 10);
  bench.insert_at(cur + kFar - 100);
  run(bench, 20);
  bench.close_at(cur + kFar, false);
  bench.close_at(0, true);
  run(bench, 3000);
  printf("late close behind a waiting one: due to PUSH grant %lu cycles\n",
         static_cast<unsigned long>(bench.worst_push_wait));
  check(bench.push_grants == 1 && bench.push_log[0].cur == cur,
        "the late close pushes while the other waits");
  check(bench.worst_push_wait <= 12, "the late close pushes within the usual latency");
  bench.time_ns_ = (cur + kFar + 1) * kNsPerTick;
  settle(bench, 50000);
  std::vector<double> places = due_places(bench, cur);
  print_places("case A", places);
  const std::vector<double> expected = {0.5, 10, static_cast<double>(kFar - 100), kFar + 0.5};
  check(places == expected, "late close, then the two slots, then the waiting close");
  check(bench.errors == 0, "case A model errors");
}

// Case B: a waiting close with an earlier close tick goes ahead
void close_earlier_behind_later(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 2500);
  bench.insert_at(cur + kFar - 100);
  run(bench, 20);
  bench.close_at(cur + kFar, false);
  bench.close_at(cur + 50, false);
  run(bench, 100);
  bench.time_ns_ = (cur + kFar + 10) * kNsPerTick;
  settle(bench, 50000);
  std::vector<double> places = due_places(bench, cur);
  print_places("case B", places);
  const std::vector<double> expected = {50.5, static_cast<double>(kFar - 100), kFar + 0.5};
  check(places == expected, "close of the earlier tick, the slot, then the later close");
  check(bench.errors == 0, "case B model errors");
}

// Case C: more closes wait than there are buckets, and none is forced due
void close_more_than_buckets(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 3000);
  bench.insert_at(cur + 10);
  bench.insert_at(cur + kNear);
  bench.insert_at(cur + kNear + 10);
  run(bench, 20);
  for (int bucket = 0; bucket < kSessions; bucket++) bench.close_at(cur + kNear, false);
  run(bench, 20);
  bench.close_at(cur + kNear + 20, false);
  run(bench, 200);
  check(bench.push_grants == 0, "no close is pushed before its close tick");
  bench.time_ns_ = (cur + kNear + 30) * kNsPerTick;
  settle(bench, 50000);
  std::vector<double> places = due_places(bench, cur);
  print_places("case C", places);
  std::vector<double> expected = {10, static_cast<double>(kNear)};
  for (int bucket = 0; bucket < kSessions; bucket++) expected.push_back(kNear + 0.5);
  expected.push_back(static_cast<double>(kNear + 10));
  expected.push_back(kNear + 20.5);
  check(places == expected, "every close at its own close tick");
  check(closes_in_order(bench), "equal close ticks in stream order");
  check(bench.errors == 0, "case C model errors");
}

// Under a defer closes are still queued, and they leave by the same rule
// afterwards
void close_defer(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 1200);
  bench.hold = true;
  bench.close_at(cur + 8, false);
  bench.close_at(cur + 3, false);
  bench.close_at(cur - 5, true);
  bench.time_ns_ = (cur + 10) * kNsPerTick;
  run(bench, 2000);
  check(bench.push_grants == 0 && bench.top()->te_cur == cur, "nothing issues under a defer");
  check(bench.closes_waiting() == 3, "closes are queued under a defer");
  bench.hold = false;
  settle(bench, 10000);
  check(closes_in_order(bench), "deferred closes leave by close tick, the late one first");
  check(bench.top()->te_cur == cur + 10, "deferred ticks follow");
  check(bench.errors == 0, "close defer model errors");
}

// Closes as the rule orders them, kept apart from the bench's own list: by
// close tick, a late one at cur, equal ticks in stream order
struct CloseRule {
  struct Entry {
    int list;
    uint64_t order;
  };
  std::vector<Entry> queue;
  std::vector<Entry> entered;

  void enter(int list, uint64_t tick, bool late, uint64_t cur) {
    Entry entry{list, late || tick <= cur ? cur : tick};
    auto behind = std::upper_bound(
        queue.begin(), queue.end(), entry.order,
        [](uint64_t order, const Entry& other) { return order < other.order; });
    queue.insert(behind, entry);
    entered.push_back(entry);
  }

  bool due(uint64_t cur) const { return !queue.empty() && queue.front().order <= cur; }

  std::vector<Entry> leaving() const {
    std::vector<Entry> order = entered;
    std::stable_sort(order.begin(), order.end(),
                     [](const Entry& a, const Entry& b) { return a.order < b.order; });
    return order;
  }
};

// Steps the bench and holds every cycle's outputs against the rule
class RuleWatch {
 public:
  explicit RuleWatch(Bench& bench) : bench_(bench) {}

  int faults = 0;
  uint64_t release = ~uint64_t{0};
  uint64_t worst_wait = 0;
  CloseRule rule;
  std::vector<CloseRule::Entry> granted;
  std::vector<uint64_t> grant_cycles;

  void request(uint64_t tick, bool late) {
    requests_.push_back({tick, late});
    bench_.close_at(tick, late);
  }

  size_t requests_left() const { return requests_.size(); }

  void step() {
    Vmg_tick_engine* top = bench_.top();
    uint64_t cur = top->te_cur;
    bool offered = top->te_op_valid != 0;
    int code = top->te_op_code;
    int list = top->te_op_list;

    // Outputs against the rule
    if (!rule.queue.empty() && cur > rule.queue.front().order) {
      fault("cur past the least close tick", cur, rule.queue.front().order);
    }
    if (offered && code == kLopPush) {
      if (!rule.due(cur)) {
        fault("PUSH offered with no close due", list, cur);
      } else if (list != rule.queue.front().list) {
        fault("PUSH offered of a list behind the head", list, rule.queue.front().list);
      }
    }
    if (offered && code == kLopTick && !rule.queue.empty()) {
      uint64_t target = ((cur + 1) >> L0B << L0B) | static_cast<uint64_t>(list);
      if (rule.due(cur)) {
        fault("TICK offered while a close is due", target, cur);
      } else if (target > rule.queue.front().order) {
        fault("TICK offered past the least close tick", target, rule.queue.front().order);
      }
    }

    uint64_t cycle = bench_.cycle;
    uint64_t issued = bench_.closes_issued;
    uint64_t pushed = bench_.push_grants;
    bench_.step();

    // A grant leaves the head before a CLOSE of the same cycle enters
    if (bench_.push_grants != pushed) {
      if (rule.queue.empty()) {
        fault("PUSH granted with the queue empty", list, cycle);
      } else {
        if (list != rule.queue.front().list) {
          fault("PUSH granted of a list behind the head", list, rule.queue.front().list);
        }
        granted.push_back({list, cur});
        rule.queue.erase(rule.queue.begin());
      }
      grant_cycles.push_back(cycle);
      if (cycle >= release && due_from_ != ~uint64_t{0}) {
        worst_wait = std::max(worst_wait, cycle - std::max(due_from_, release));
      }
      due_from_ = ~uint64_t{0};
    }
    if (bench_.closes_issued != issued) {
      if (requests_.empty()) {
        fault("CLOSE issued that was never requested", cycle);
      } else {
        int close_list = bench_.close_log.back().list;
        for (auto& entry : rule.queue) {
          if (entry.list == close_list) fault("CLOSE of a list already queued", close_list);
        }
        rule.enter(close_list, requests_.front().first, requests_.front().second, cur);
        requests_.pop_front();
      }
    }
    if (rule.due(bench_.top()->te_cur) && due_from_ == ~uint64_t{0}) due_from_ = bench_.cycle;
  }

  void run(int cycles) {
    for (int cycle = 0; cycle < cycles; cycle++) step();
  }

 private:
  void fault(const char* what, uint64_t a, uint64_t b = 0) {
    faults++;
    if (faults <= 5) {
      printf("  cycle %lu: %s (%lu, %lu)\n", static_cast<unsigned long>(bench_.cycle), what,
             static_cast<unsigned long>(a), static_cast<unsigned long>(b));
    }
  }

  Bench& bench_;
  std::deque<std::pair<uint64_t, bool>> requests_;
  uint64_t due_from_ = ~uint64_t{0};
};

enum BesideKind { kAhead, kTail, kLateClose, kAtCur, kTie, kNearlyFull, kBesideKinds };

const char* const kBesideNames[kBesideKinds] = {
    "waiting, ahead of every waiting close", "waiting, behind every waiting close",
    "late", "at cur, the due head's tick", "tied with the least waiting tick",
    "waiting, into a queue one short of full"};

// One CLOSE issued with its PUSH grant of the due head offset by the given
// number of cycles. The queue takes the CLOSE a cycle after its issue and pops
// a cycle after the grant, so offset 0 pops in the take cycle, 1 in the shift
// cycle and 2 and 3 while the head and its flags settle.
uint64_t close_beside_push(uint64_t seed, int kind, int offset) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 4000);
  RuleWatch watch(bench);
  char name[160];
  auto label = [&](const char* what) {
    snprintf(name, sizeof name, "CLOSE %s, PUSH grant %+d: %s", kBesideNames[kind], offset, what);
    return name;
  };
  bench.refuse_push = true;

  // Orders in the slots around the close ticks
  const uint64_t orders[] = {3, 6, 7, 10, 11, 14, 18, 19};
  for (uint64_t order : orders) bench.insert_at(cur + order);

  // Queue ahead of the new close, due ones at its head
  std::vector<std::pair<uint64_t, bool>> queued;
  if (kind == kNearlyFull) {
    queued.push_back({cur - 2, true});
    for (uint64_t index = 0; index + 2 < kCloseMax; index++) {
      queued.push_back({cur + 8 + (index * 5) % 13, false});
    }
  } else {
    queued = {{cur - 2, true}, {cur, false}, {cur + 10, false}, {cur + 14, false}};
    queued.resize(std::min(queued.size(), kCloseMax - 1));
  }
  for (auto& close : queued) watch.request(close.first, close.second);
  for (int cycle = 0; cycle < 2000 && watch.requests_left() != 0; cycle++) watch.step();
  watch.run(40);
  bool ready = watch.rule.queue.size() == queued.size() && bench.top()->te_op_valid &&
               bench.top()->te_op_code == kLopPush && watch.grant_cycles.empty();
  check(ready, label("queue filled and its due head's PUSH offered"));

  // The coincidence
  uint64_t issue = bench.cycle + 2;
  bench.push_at = issue + offset;
  while (bench.cycle < issue) watch.step();
  const uint64_t ticks[kBesideKinds] = {cur + 6, cur + 18, 0, cur, cur + 10, cur + 12};
  watch.request(ticks[kind], kind == kLateClose);
  uint64_t issued = bench.closes_issued;
  watch.step();
  bool issued_now = bench.closes_issued == issued + 1;
  while (bench.cycle <= bench.push_at) watch.step();
  bool granted_now = std::find(watch.grant_cycles.begin(), watch.grant_cycles.end(),
                               bench.push_at) != watch.grant_cycles.end();
  check(issued_now && granted_now, label("CLOSE and PUSH grant in their planned cycles"));

  // Due closes, then the waiting ones as time moves on
  watch.release = bench.cycle;
  bench.refuse_push = false;
  watch.run(60);
  auto catch_up_to = [&](uint64_t tick) {
    bench.time_ns_ = tick * kNsPerTick + 400000;
    settle(bench, 50000, [&] { watch.step(); }, [&] { return watch.rule.queue.empty(); });
  };
  catch_up_to(cur + 25);

  // A full queue afterwards. A stale entry left by the coincidence would take
  // a place, and the last of these inserts would find the queue full, which
  // the tick checker asserts against.
  for (uint64_t index = 0; index < kCloseMax; index++) {
    watch.request(cur + 26 + (index * 7) % 15, false);
  }
  for (int cycle = 0; cycle < 2000 && watch.requests_left() != 0; cycle++) watch.step();
  catch_up_to(cur + 50);

  // Leaving order, each close once, with cur at its close tick
  std::vector<CloseRule::Entry> leaving = watch.rule.leaving();
  bool in_order = watch.requests_left() == 0 && watch.granted.size() == leaving.size() &&
                  bench.closes_waiting() == 0;
  for (size_t index = 0; in_order && index < leaving.size(); index++) {
    in_order = watch.granted[index].list == leaving[index].list &&
               watch.granted[index].order == leaving[index].order;
  }
  check(in_order, label("close lists leave in rule order, each once, at their close ticks"));

  // Every slot and close at its tick, a close right after its slot
  std::vector<double> expected;
  for (uint64_t order : orders) expected.push_back(static_cast<double>(order));
  for (auto& entry : leaving) expected.push_back(static_cast<double>(entry.order - cur) + 0.5);
  std::sort(expected.begin(), expected.end());
  std::vector<double> places = due_places(bench, cur);
  if (places != expected) print_places("  due", places);
  check(places == expected, label("slots and close lists interleave by tick"));

  check(watch.faults == 0, label("outputs follow the rule cycle by cycle"));
  check(watch.worst_wait <= 12, label("a due head pushes at once"));
  check(bench.top()->te_cur == bench.top()->te_now_tick && bench.errors == 0,
        label("catch-up and bench model errors"));
  return watch.worst_wait;
}

void close_beside_push_all(uint64_t seed) {
  for (int kind = 0; kind < kBesideKinds; kind++) {
    uint64_t worst = 0;
    for (int offset = -1; offset <= 4; offset++) {
      worst = std::max(worst, close_beside_push(seed + offset + 1, kind, offset));
    }
    printf("CLOSE %s, PUSH grant -1 to +4 cycles from its issue: due to PUSH grant at most %lu "
           "cycles\n",
           kBesideNames[kind], static_cast<unsigned long>(worst));
  }
}

// A TICK that skips empty slots stops at the close tick
void close_skip(uint64_t seed) {
  Bench bench(seed);
  uint64_t cur = start_at(bench, kBaseTick + 10);
  uint64_t close = cur + 30;
  bench.refuse_push = true;
  bench.close_at(close, false);
  run(bench, 20);
  uint64_t ticks = bench.code_count[kLopTick];
  bench.time_ns_ = (cur + 100) * kNsPerTick + 1000;
  run(bench, 500);
  check(bench.top()->te_cur == close, "the skip stops at the close tick");
  check(bench.code_count[kLopTick] == ticks + 1, "one TICK skips to the close tick");
  bench.refuse_push = false;
  settle(bench, 10000);
  check(bench.top()->te_cur == cur + 100, "the rest of the skip follows");
  check(bench.errors == 0, "close skip model errors");
}

// Catch-up from cur 1000 to now 2000 with a close at 1950
void close_catch_up(uint64_t seed) {
  Bench bench(seed);
  uint64_t base = kBaseTick;
  uint64_t cur = start_at(bench, base + 1000);
  const uint64_t orders[] = {1001, 1500, 1949, 1950, 1951, 1990, 2000};
  for (uint64_t tick : orders) bench.insert_at(base + tick);
  bench.close_at(base + 1950, false);
  run(bench, 50);
  bench.time_ns_ = (base + 2000) * kNsPerTick + 1000;
  settle(bench, 50000);
  size_t close_index = bench.due_log.size();
  for (size_t index = 0; index < bench.due_log.size(); index++) {
    if (bench.due_log[index].close) close_index = index;
  }
  bool ok = close_index == 4 && bench.due_log.size() == 8;
  for (size_t index = 0; ok && index < bench.due_log.size(); index++) {
    if (index == close_index) continue;
    uint64_t tick = bench.due_log[index].tick - base;
    ok = index < close_index ? tick <= 1950 : tick > 1950;
  }
  printf("catch-up with a close:");
  for (auto& due : bench.due_log) {
    if (due.close) {
      printf(" close");
    } else {
      printf(" %lu", static_cast<unsigned long>(due.tick - base));
    }
  }
  printf("\n");
  check(cur == base + 1000 && ok, "slots up to the close tick, the close, then the rest");
  check(bench.top()->te_cur == base + 2000, "catch-up with a close reaches now_tick");
  check(bench.errors == 0, "close catch-up model errors");
}

// The first TICK of a page, of a level 1 period and of a level 2 period,
// with time at the real rate (600,000 cycles a tick) through every cascade
// the boundary needs and the boundary page's orders in an upper slot. Time
// jumps to just before each of those cascades, and the cascade has to end
// before the edge of the boundary tick.
struct Boundary {
  std::vector<uint64_t> cascades;
  uint64_t grant;
  uint64_t push;
};

bool boundary(uint64_t seed, int level, bool traffic, int orders, Boundary& out) {
  const uint64_t page = uint64_t{1} << L0B;
  const uint64_t super = uint64_t{1} << kSuperShift;
  const uint64_t hyper = uint64_t{1} << kHyperShift;
  const uint64_t base = (kBaseTick >> kHyperShift << kHyperShift) + 4 * hyper;
  const uint64_t edge = base + (level < 2 ? 5 * super : 0) + (level < 1 ? 7 * page : 0);
  const uint64_t cycles_per_tick = 600000;

  // Ticks whose TICK starts a cascade the boundary needs, oldest first
  std::vector<uint64_t> points;
  if (level == 2) points.push_back(edge - super - page - 1);
  if (level >= 1) points.push_back(edge - page - 1);
  points.push_back(edge - 1);

  Bench bench(seed);
  bench.first_priority = true;
  bench.insert_min = 30;
  bench.insert_span = 3000;
  bench.resting_target = orders + 4000;
  start_at(bench, points[0] - 2);
  for (int index = 0; index < orders; index++) bench.insert_at(edge + index % page);
  run(bench, orders + 200);

  out = Boundary{{}, 0, 0};
  bench.real_rate = true;
  for (size_t index = 0; index < points.size(); index++) {
    uint64_t point = points[index];
    int done_level = level - static_cast<int>(index);
    uint64_t goal = edge >> (done_level == 2 ? kHyperShift : done_level == 1 ? kSuperShift : L0B);
    bench.fe_rate = 0;
    bench.time_ns_ = point * kNsPerTick - 20000;
    while (bench.top()->te_cur + 1 < point && bench.time_ns_ < point * kNsPerTick) bench.step();
    bench.fe_rate = traffic ? 0.5 : 0.0;
    while (bench.time_ns_ < point * kNsPerTick) bench.step();
    uint64_t crossed = bench.cycle;
    auto reached = [&] {
      uint64_t frontier = done_level == 2   ? bench.top()->te_f2
                          : done_level == 1 ? bench.top()->te_f1
                                            : bench.top()->te_f0;
      return frontier >= goal;
    };
    while (!reached() && bench.cycle - crossed < 2 * cycles_per_tick) bench.step();
    if (!reached()) {
      printf("  cascade for the edge of tick %lu not done: cur %lu f0 %lu f1 %lu f2 %lu goal %lu\n",
             static_cast<unsigned long>(point), static_cast<unsigned long>(bench.top()->te_cur),
             static_cast<unsigned long>(bench.top()->te_f0),
             static_cast<unsigned long>(bench.top()->te_f1),
             static_cast<unsigned long>(bench.top()->te_f2), static_cast<unsigned long>(goal));
      return false;
    }
    out.cascades.push_back(bench.cycle - crossed);
  }

  while (bench.time_ns_ < edge * kNsPerTick) bench.step();
  uint64_t crossed = bench.cycle;
  while (bench.last_tick_grant_target < edge && bench.cycle - crossed < 1000) bench.step();
  out.grant = bench.last_tick_grant_cycle - crossed;
  while (bench.last_push_cycle < crossed && bench.cycle - crossed < 1000) bench.step();
  out.push = bench.last_push_cycle - crossed;
  bench.fe_rate = 0;
  bench.real_rate = false;
  return bench.errors == 0 && bench.last_push_cycle >= crossed;
}

void boundaries(uint64_t seed) {
  const char* names[3] = {"page", "level 1 period", "level 2 period"};
  const int orders = 4000;
  int first = getenv("TB_BOUNDARY") ? atoi(getenv("TB_BOUNDARY")) : 0;
  for (int level = first; level < 3; level++) {
    for (int traffic = 0; traffic < 2; traffic++) {
      Boundary result;
      bool ok = boundary(seed + level, level, traffic != 0, orders, result);
      printf("first tick of a %s, %d orders, %s: cascades end", names[level], orders,
             traffic ? "full-rate traffic" : "idle");
      for (uint64_t cycles : result.cascades) printf(" %lu", static_cast<unsigned long>(cycles));
      printf(" cycles after their tick edges, edge to TICK grant %lu cycles, to due push %lu "
             "cycles\n",
             static_cast<unsigned long>(result.grant), static_cast<unsigned long>(result.push));
      check(ok, "boundary cascades end within a tick and the boundary slot is pushed");
      check(result.grant <= 12, "boundary edge to TICK grant");
    }
  }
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
  bench.close_share = 0.02;
  bench.close_span = std::min<uint64_t>(64, kHorizon / 2);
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
  if (bench.errors) printf("  cycle %lu\n", static_cast<unsigned long>(bench.cycle));
  if (bench.closes_waiting() != 0) {
    uint64_t last = std::max(bench.max_close_tick(), bench.top()->te_cur) + 1;
    bench.time_ns_ = std::max(bench.time_ns_, last * kNsPerTick);
    tail += settle(bench, 4 * kHorizon + 100000);
  }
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
  printf("  CLOSE %lu (%lu late), PUSH %lu, worst due to PUSH grant %lu cycles\n",
         static_cast<unsigned long>(bench.closes_issued),
         static_cast<unsigned long>(bench.closes_late),
         static_cast<unsigned long>(bench.push_grants),
         static_cast<unsigned long>(bench.worst_push_wait));
  check(bench.closes_issued > 0 && bench.closes_waiting() == 0, "random traffic pushes every close");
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
  close_order(seed);
  close_many(seed);
  close_push_during_insert(seed);
  close_late_behind_waiting(seed);
  close_earlier_behind_later(seed);
  close_more_than_buckets(seed);
  close_defer(seed);
  close_beside_push_all(seed);
  if (kWheelBits >= 20) {
    close_hold(seed);
    close_late(seed);
    close_skip(seed);
    close_catch_up(seed);
    boundaries(seed);
  }
  for (int run = 0; run < seeds; run++) random_traffic(seed + run, cycles);
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
