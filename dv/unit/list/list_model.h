// List engine reference: ops executed one at a time in issue order
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

struct ListParams {
  int node_aw, l0_bits, l1_bits, l2_bits, l3_bits, pool_bits;
  int nodes, l0_slots, l1_slots, l2_slots, l3_slots, pool_size;
  int l1_base, l2_base, l3_base, pool_base, list_count, list_w;
  int wheel_bits, key_w, count_w, info_w, entry_w;
  int page_shift, super_shift, hyper_shift;
  int ptr_code_w, info_code_w, entry_code_w;

  ListParams(int node_aw, int l0, int l1, int l2, int l3, int pool);
  int level_of(unsigned list) const;
  unsigned level_base(int level) const;
  unsigned level_slots(int level) const;
  unsigned move_dest(unsigned source, uint32_t key) const;
  uint32_t compose_key(unsigned i0, unsigned i1, unsigned i2, unsigned i3, uint32_t high) const;
};

enum { LOP_NOP = 0, LOP_LINK, LOP_UNLINK, LOP_POP, LOP_MOVE, LOP_TICK, LOP_CLOSE, LOP_ROLL,
       LOP_CHECKOUT, LOP_CHECKIN, LOP_SCRUB, LOP_CLEAR, LOP_ADVANCE, LOP_PUSH };
enum { SRC_FE = 0, SRC_TE, SRC_EM, SRC_AU };
enum { RES_OK = 0, RES_STALE, RES_LIVE, RES_MISMATCH, RES_FAULT, RES_SKIP };
enum { NODE_FREE = 0, NODE_LINKED = 1, NODE_POPPED = 2 };
enum { CO_EMIT = 0, CO_CASC = 1 };
enum { WORD_NEXT = 0, WORD_PREV, WORD_INFO, WORD_ENTRY };

const char* op_name(int code);
const char* src_name(int src);
const char* res_name(int res);

struct Info {
  unsigned state = 0, list = 0, gen = 0, cls = 0;
  uint32_t key = 0;
  bool mark = false;
};

// An empty list keeps its polarity, so an emptied entry is Entry(pol).
struct Entry {
  uint32_t head = 0, tail = 0, count = 0;
  bool pol = false;
  Entry() {}
  explicit Entry(bool polarity) : pol(polarity) {}
};

enum { SCRUB_START = 0, SCRUB_NODE = 1, SCRUB_END = 2 };

// Scrubber walk as the design describes it: one list at a time, visited and
// newly linked nodes carrying the walk's mark, nodes linked since the start
// counted but not visited.
struct Walk {
  bool active = false;
  unsigned list = 0;
  int kind = SCRUB_START;
  bool mark = false;
  uint32_t next = 0, prev = 0, first = 0, count = 0;
  bool prev_valid = false, first_valid = false;
  // length at the start step and steps issued since the walk moved here
  uint32_t start_count = 0, steps = 0;
  bool started = false;
};

struct Op {
  int src = SRC_FE, code = LOP_NOP;
  uint32_t node = 0, gen = 0, list = 0, cls = 0, key = 0;
  bool pair = false, amend = false, chain = false, first = false, chk = false;
  uint32_t chk_lo = 0, chk_hi = 0;
  // back pointer the audit unit held when it issued a SCRUB node step
  uint32_t scrub_prev = 0;
  bool scrub_prev_valid = false;
};

std::string op_text(const Op& op);

struct Expect {
  Op op;
  uint64_t issue = 0;
  uint32_t node_used = 0;
  int status = RES_OK;
  bool has_node = false;
  uint32_t node = 0, gen = 0, cls = 0, key = 0;
  bool has_list = false;
  uint32_t list = 0;
  bool has_head = false, has_count = false;
  uint32_t head = 0, count = 0;
  bool push = false;
  uint32_t push_list = 0;
  bool query = false, q_any = false, live = false;
  uint32_t q_node = 0, q_gen = 0;
  bool kill = false, kill_amend = false;
  uint32_t kill_node = 0, kill_gen = 0;
  bool corrected = false;
  bool stale_key = false;
  bool has_target = false, target_wild = false;
  uint32_t target = 0;
  int target_level = 0;
  bool scrub = false, last = false, mark = false;
  bool scrub_pass = false, scrub_mismatch = false;
};

class ListModel {
 public:
  explicit ListModel(const ListParams& params);

  Expect execute(const Op& op, uint64_t cycle);
  uint32_t raw_next(uint32_t node, uint64_t read_cycle) const;
  Entry& list_entry(unsigned list);
  bool checked_out(unsigned list) const;
  bool emitter_live(uint32_t node, uint32_t gen, bool any_gen) const;
  void inject(int kind, uint32_t index, uint64_t flip);
  uint64_t flip_of(int kind, uint32_t index) const;

  const ListParams& p;
  std::vector<uint32_t> next, prev;
  std::vector<Info> info;
  std::vector<Entry> entry;
  struct CoReg {
    bool valid = false;
    unsigned list = 0;
    Entry e;
  } co[2];
  std::set<std::pair<uint32_t, uint32_t>> live;
  std::map<uint64_t, uint64_t> flips;
  bool hold_popped = true;
  std::vector<std::string> self_errors;
  uint64_t stale_moves = 0;

  // scrubber
  Walk walk;
  uint64_t walk_moved = 0;
  uint64_t scrub_passes = 0, scrub_mismatches = 0, scrub_skips = 0, scrub_stale = 0;
  uint64_t scrub_steps = 0, scrub_handovers = 0, scrub_end_steps = 0, walk_bound_errors = 0;
  uint32_t walk_most_steps = 0;
  std::vector<std::pair<unsigned, uint64_t>> passes;
  std::vector<bool> pass_handed;
  void walk_next_list();
  void walk_finish(uint64_t cycle, bool handover);

 private:
  struct RawWrite {
    uint64_t cycle;
    uint32_t node, value;
  };

  void set_next(uint32_t node, uint32_t value, uint64_t cycle);
  void set_info(uint32_t node, uint64_t cycle);
  void take_one(Entry& e, unsigned list, const Op& op);
  void scrub(const Op& op, uint64_t cycle, Expect& x);
  void notice_unlink(uint32_t node, const Info& ni, const Entry& e, uint64_t cycle);
  void notice_append(uint32_t node, unsigned list, uint64_t cycle);
  void clear_flip(int kind, uint32_t index);
  static uint64_t word_id(int kind, uint32_t index) { return (uint64_t(kind) << 32) | index; }

  std::vector<uint32_t> next_base_;
  std::vector<uint64_t> info_cycle_;
  std::deque<RawWrite> next_log_;
  bool pair_ok_ = false;
  uint64_t pair_cycle_ = ~0ull;
  bool chain_valid_[4] = {false, false, false, false};
  uint32_t chain_node_[4] = {0, 0, 0, 0};
  uint64_t chain_cycle_[4] = {0, 0, 0, 0};
};

// Arbiter rules checked from the request and grant of every cycle
struct ArbRequest {
  bool valid[4] = {false, false, false, false};
  Op op[4];
  bool urgent = false, near_full = false, hold = false, au_guard = false;
  bool casc_valid = false;
  uint32_t casc_count = 0;
};

class ArbModel {
 public:
  explicit ArbModel(const ListParams& params) : p(params) {}
  std::string check(uint64_t cycle, const ArbRequest& req, int grant);
  void note_issue(uint64_t cycle, const Expect& x);
  void reset();

  const ListParams& p;
  uint64_t ambiguous_range = 0, range_refusals = 0, contests = 0;
  uint64_t amend_turns = 0, checkin_refusals = 0;

 private:
  struct Target {
    uint64_t cycle;
    bool move, stale;
    uint32_t list;
    int level;
  };
  int range_hit(uint64_t cycle, uint32_t lo, uint32_t hi) const;
  std::set<int> choose(const ArbRequest& req, const bool* eligible, bool lock, int* rule) const;

  std::deque<Target> targets_;
  uint64_t last_cycle_ = ~0ull;
  int last_src_ = -1, last_code_ = 0;
  bool last_pair_ = false, last_lock_ = false;
  int last_contest_winner_ = -1;
  uint64_t last_contest_cycle_ = ~0ull;
};
