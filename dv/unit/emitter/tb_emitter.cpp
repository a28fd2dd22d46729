// Emitter unit test against a behavioural list engine and book
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmg_emitter.h"
#include "verilated.h"

// Sizes, as in mg_defs.vh
static const int NODE_COUNT = 1 << TB_NODE_AW;
static const int L0_SLOTS = 1 << TB_L0_BITS;
static const int WHEEL_BITS = TB_L0_BITS + TB_L1_BITS + TB_L2_BITS + TB_L3_BITS;
static const int LIST_L1_BASE = L0_SLOTS;
static const int LIST_POOL_BASE =
    L0_SLOTS + (1 << TB_L1_BITS) + (1 << TB_L2_BITS) + (1 << TB_L3_BITS);
static const int POOL_SIZE = 1 << TB_POOL_BITS;
static const int LIST_COUNT = LIST_POOL_BASE + POOL_SIZE;
static const int DUE_DEPTH = 1 << (TB_POOL_BITS + 1);
static const int DUE_L0_LIMIT = DUE_DEPTH - POOL_SIZE - 1;
static const int WINDOW = 1 << TB_WIN_BITS;
static const int KEY_W = WHEEL_BITS > 16 ? WHEEL_BITS : 16;

enum { LOP_UNLINK = 2, LOP_POP = 3, LOP_TICK = 5, LOP_CLOSE = 6, LOP_CHECKOUT = 8, LOP_CHECKIN = 9 };
enum { LOP_CANCEL_FE = 100, LOP_AMEND_FE = 101, LOP_INSERT_FE = 102 };
enum { RES_OK = 0, RES_STALE = 1, RES_LIVE = 2, RES_MISMATCH = 3, RES_FAULT = 4 };
enum { SRC_FE = 0, SRC_TE = 1, SRC_EM = 2 };
enum { NODE_FREE = 0, NODE_LINKED = 1, NODE_POPPED = 2 };
enum { CLASS_TIME = 0, CLASS_DAY = 1, CLASS_GTD = 2 };

static uint64_t mask(int bits) { return bits >= 64 ? ~0ull : ((1ull << bits) - 1); }

static bool trace = std::getenv("TB_TRACE") != nullptr;
static bool port_hash = std::getenv("TB_PORT_HASH") != nullptr;

// One bit of a port, narrow or wide
template <class T>
static bool port_bit(const T& value, int i) {
  return (value >> i) & 1;
}
template <std::size_t N>
static bool port_bit(const VlWide<N>& value, int i) {
  return (value[i / 32] >> (i % 32)) & 1;
}

struct Node {
  int next = -1;
  int prev = -1;
  int state = NODE_FREE;
  int list = -1;
  int gen = 0;
  int cls = 0;
  uint32_t key = 0;
  uint32_t req_key = 0;
};

struct List {
  int head = -1;
  int tail = -1;
  int count = 0;
  bool out = false;
};

struct Op {
  int src = SRC_EM;
  int code = 0;
  int node = 0;
  int gen = 0;
  int list = 0;
  bool chain = false;
  bool first = false;
  int expect = -1;
  int new_list = -1;
  uint64_t ready = 0;
  uint64_t issue = 0;
  bool fault = false;
  int event = -1;
};

// A book event: last beat, P5 of its operation, settle pulse
struct Event {
  uint64_t arrived = 0;
  bool driven = false;
  bool executed = false;
  uint64_t executed_at = 0;
  uint64_t settled_at = 0;
  int status = -1;
};

struct Reply {
  uint64_t due;
  int tag;
  int handle;
  int gen;
  bool accept;
  bool bogus;
};

struct PopRecord {
  int node;
  int gen;
  bool killed;
  bool drop_expected;
};

// A request as it rises on the port
struct Commit {
  uint64_t cycle;
  int handle;
  int gen;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmg_emitter> top;
  std::mt19937_64 rng;
  uint64_t cyc = 0;
  std::string name;
  int errors = 0;

  // List engine state
  std::vector<Node> nodes;
  std::vector<List> lists;
  std::deque<Op> pipe;
  // order shown at P4 for the POP that reaches P5 next
  int s4_node = -1;
  int s4_gen = 0;
  std::deque<Op> side;
  int pop_raw = -1;
  double mismatch_rate = 0.0;
  int fault_on_em_op = -1;
  int em_ops = 0;

  // Book state
  std::map<int, int> resting;
  std::vector<Reply> replies;
  std::map<int, bool> force_verdict;
  int latency = 10;
  bool random_latency = false;
  bool book_paused = false;

  // Book events. Each last beat is driven in its own cycle, and the settle
  // pulses follow in order, settle_lag cycles after P5 at the earliest.
  std::vector<Event> events;
  size_t next_arrival = 0;
  size_t next_settle = 0;
  uint64_t settle_lag = 1;

  int new_event() {
    events.push_back(Event());
    return (int)events.size() - 1;
  }

  // Environment
  std::function<bool(uint64_t)> tready = [](uint64_t) { return true; };
  std::function<bool(uint64_t)> grant_ok = [](uint64_t) { return true; };
  bool hold = false;
  bool snap = false;
  uint64_t cur = 1000;
  int reused_slot = -1;

  // Observations
  std::deque<PopRecord> pops;
  std::vector<std::pair<int, int>> sent;
  std::map<int, std::pair<int, int>> outstanding;
  std::map<int, bool> amended_popped;
  std::vector<std::pair<int, int>> unlinks;
  std::vector<uint64_t> unlink_cycles;
  std::vector<int> checkouts;
  std::vector<std::pair<int, int>> pop_log;
  std::vector<uint64_t> pop_cycles;
  std::vector<Commit> commits;
  std::set<int> killed_log;
  std::vector<int> pool_returns;
  std::vector<uint64_t> pool_return_cycles;
  std::map<int, uint64_t> committed_at;
  std::set<std::pair<int, int>> expect_unlink;
  int expected_drops = 0;
  int expected_protocol = 0;
  int valid_replies = 0;
  int cnt_request = 0, cnt_accept = 0, cnt_stale = 0, cnt_protocol = 0, cnt_dropped = 0;
  int em_grants = 0;
  uint64_t last_handshake = 0;
  uint64_t first_tvalid = 0;
  bool held_valid = false;
  uint64_t held_data = 0;
  uint64_t outputs_hash = 1469598103934665603ull;

  // Every output, every cycle, for comparing two builds of the design
  void hash_word(uint64_t value) {
    for (int i = 0; i < 8; i++) {
      outputs_hash ^= (value >> (8 * i)) & 0xff;
      outputs_hash *= 1099511628211ull;
    }
  }

  void hash_outputs() {
    hash_word(top->m_exp_tvalid);
    hash_word(top->m_exp_tdata);
    hash_word(top->m_exp_tlast);
    hash_word(top->s_rsp_tready);
    hash_word(top->em_op_valid);
    hash_word(top->em_op_code);
    hash_word(top->em_op_node);
    hash_word(top->em_op_gen);
    hash_word(top->em_op_list);
    hash_word(top->em_op_chain);
    hash_word(top->em_op_first);
    hash_word(top->em_q_live);
    hash_word(top->em_pool_ret_valid);
    hash_word(top->em_pool_ret_list);
    hash_word(top->em_l0_pending);
    hash_word(top->em_l0_room);
    for (int s = 0; s < L0_SLOTS; s++) hash_word(port_bit(top->em_l0_queued, s));
    hash_word(top->em_cnt_request);
    hash_word(top->em_cnt_accept);
    hash_word(top->em_cnt_stale_reject);
    hash_word(top->em_cnt_protocol);
    hash_word(top->em_cnt_dropped);
    hash_word(top->em_win_level);
    hash_word(top->em_due_level);
  }

  explicit Bench(const std::string& test_name, uint64_t seed = 1) : rng(seed), name(test_name) {
    ctx.reset(new VerilatedContext);
    ctx->fatalOnError(false);
    top.reset(new Vmg_emitter(ctx.get()));
    nodes.resize(NODE_COUNT);
    lists.resize(LIST_COUNT);
    top->clk = 0;
    top->rst_n = 0;
    clear_inputs();
    top->eval();
    for (int i = 0; i < 3; i++) clock();
    top->rst_n = 1;
    top->eval();
    for (int i = 0; i < 2; i++) step();
  }

  void fail(const char* fmt, ...) {
    if (errors < 10) {
      va_list ap;
      va_start(ap, fmt);
      std::fprintf(stderr, "%s: cycle %llu: ", name.c_str(), (unsigned long long)cyc);
      std::vfprintf(stderr, fmt, ap);
      std::fprintf(stderr, "\n");
      va_end(ap);
    }
    errors++;
  }

  void expect(bool ok, const char* what) {
    if (!ok) fail("%s", what);
  }

  // Orders and lists
  int tick_key(uint64_t tick) { return (int)(tick & mask(WHEEL_BITS)); }

  void link(int node, int list) {
    Node& n = nodes[node];
    List& l = lists[list];
    n.state = NODE_LINKED;
    n.list = list;
    n.next = -1;
    n.prev = l.tail;
    if (l.tail >= 0) nodes[l.tail].next = node;
    else l.head = node;
    l.tail = node;
    l.count++;
  }

  void unlink(int node) {
    Node& n = nodes[node];
    List& l = lists[n.list];
    if (n.prev >= 0) nodes[n.prev].next = n.next;
    else l.head = n.next;
    if (n.next >= 0) nodes[n.next].prev = n.prev;
    else l.tail = n.prev;
    l.count--;
    n.state = NODE_FREE;
    n.list = -1;
  }

  void add_time(int node, int gen, int list, uint64_t tick) {
    Node& n = nodes[node];
    n.gen = gen;
    n.cls = CLASS_TIME;
    n.key = tick_key(tick);
    n.req_key = (uint32_t)tick;
    link(node, list);
    resting[node] = gen;
  }

  void add_day(int node, int gen, int list, int session) {
    Node& n = nodes[node];
    n.gen = gen;
    n.cls = CLASS_DAY;
    n.key = session;
    n.req_key = session;
    link(node, list);
    resting[node] = gen;
  }

  void add_gtd(int node, int gen, int list, int date) {
    Node& n = nodes[node];
    n.gen = gen;
    n.cls = CLASS_GTD;
    n.key = date;
    n.req_key = date;
    link(node, list);
    resting[node] = gen;
  }

  // Book events and due pushes, issued through the arbiter like the front end
  void push_due(int list, uint64_t delay = 0) {
    Op op;
    op.src = list >= LIST_POOL_BASE ? SRC_FE : SRC_TE;
    op.code = list >= LIST_POOL_BASE ? LOP_CLOSE : LOP_TICK;
    op.list = list;
    op.ready = cyc + delay;
    side.push_back(op);
  }

  bool cancel(int node, int gen, uint64_t delay = 0) {
    auto it = resting.find(node);
    if (it == resting.end() || it->second != gen) return false;
    resting.erase(it);
    Op op;
    op.src = SRC_FE;
    op.code = LOP_CANCEL_FE;
    op.node = node;
    op.gen = gen;
    op.ready = cyc + delay;
    op.event = new_event();
    side.push_back(op);
    return true;
  }

  bool amend(int node, int gen, int new_list, uint64_t delay = 0) {
    auto it = resting.find(node);
    if (it == resting.end() || it->second != gen) return false;
    Op op;
    op.src = SRC_FE;
    op.code = LOP_AMEND_FE;
    op.node = node;
    op.gen = gen;
    op.new_list = new_list;
    op.ready = cyc + delay;
    op.event = new_event();
    side.push_back(op);
    return true;
  }

  // An event as the block sees it, whatever the book holds
  int raw_event(int code, int node, int gen, int new_list, uint64_t delay) {
    Op op;
    op.src = SRC_FE;
    op.code = code;
    op.node = node;
    op.gen = gen;
    op.new_list = new_list;
    op.ready = cyc + delay;
    op.event = new_event();
    side.push_back(op);
    return op.event;
  }

  // Answer the waiting request of a handle in the next cycle
  bool answer_now(int handle, bool accept) {
    for (auto& r : replies)
      if (r.handle == handle && !r.bogus) {
        r.due = cyc;
        r.accept = accept;
        return true;
      }
    return false;
  }

  // Ports
  void clear_inputs() {
    top->m_exp_tready = 0;
    top->s_rsp_tvalid = 0;
    top->s_rsp_tdata = 0;
    top->le_em_grant = 0;
    top->le_res_valid = 0;
    top->le_res_src = 0;
    top->le_res_code = 0;
    top->le_res_status = 0;
    top->le_res_node = 0;
    top->le_res_gen = 0;
    top->le_res_class = 0;
    top->le_res_key = 0;
    top->le_res_list = 0;
    top->le_res_head = 0;
    top->le_res_count = 0;
    top->le_em_order_s4 = 0;
    top->le_due_push = 0;
    top->le_due_list = 0;
    top->le_q_valid = 0;
    top->le_q_node = 0;
    top->le_q_gen = 0;
    top->le_q_any_gen = 0;
    top->le_kill_valid = 0;
    top->le_kill_node = 0;
    top->le_kill_gen = 0;
    top->le_kill_amend = 0;
    top->te_cur = cur;
    top->au_hold = hold;
    top->fe_snap_begin = snap;
    top->s_evt_tvalid = 0;
    top->s_evt_tready = 1;
    top->s_evt_tlast = 0;
    top->fe_evt_settled = 0;
    top->le_fe_grant = 0;
    top->fe_op_arrived = 0;
    top->fe_reuse_node = 0;
    top->fe_reused = reused_slot >= 0;
    top->fe_reused_slot = reused_slot >= 0 ? reused_slot : 0;
    reused_slot = -1;
  }

  // The window's entry for an INSERT that reuses the handle, or -1
  int reuse_lookup(int node, int& gen) {
    top->fe_reuse_node = node;
    top->eval();
    gen = top->em_reuse_gen;
    return top->em_reuse_hit ? top->em_reuse_slot : -1;
  }

  void clock() {
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    ctx->timeInc(1);
  }

  bool query(int node, int gen, bool any_gen) {
    top->le_q_valid = 1;
    top->le_q_node = node;
    top->le_q_gen = gen;
    top->le_q_any_gen = any_gen;
    top->eval();
    return top->em_q_live;
  }

  bool committed_or_sent(int node, int gen) {
    for (auto& o : outstanding)
      if (o.second.first == node && o.second.second == gen) return true;
    uint64_t d = top->m_exp_tdata;
    return top->m_exp_tvalid && (int)((d >> 8) & 0xffff) == node && (int)((d >> 24) & 0xff) == gen;
  }

  void kill(int node, int gen, bool amend_kill) {
    top->le_kill_valid = 1;
    top->le_kill_node = node;
    top->le_kill_gen = gen;
    top->le_kill_amend = amend_kill;
    bool found = false;
    killed_log.insert(node);
    for (auto& p : pops) {
      if (p.node == node && p.gen == gen && !p.killed) {
        p.killed = true;
        found = true;
        if (!committed_or_sent(node, gen)) {
          p.drop_expected = true;
          expected_drops++;
        }
        break;
      }
    }
    if (amend_kill && (found || committed_or_sent(node, gen))) amended_popped[node] = true;
  }

  void result(const Op& op, int status) {
    top->le_res_valid = 1;
    top->le_res_src = op.src;
    top->le_res_code = op.code >= 100 ? LOP_UNLINK : op.code;
    top->le_res_status = status;
    top->le_res_list = op.list;
  }

  void list_result(int list) {
    const List& l = lists[list];
    top->le_res_head = l.head >= 0 ? l.head : (int)(rng() & (NODE_COUNT - 1));
    top->le_res_count = l.count;
  }

  // P5 of one operation
  void execute(const Op& op) {
    execute_op(op);
    if (op.event >= 0) {
      Event& e = events[op.event];
      e.executed = true;
      e.executed_at = cyc;
      e.status = top->le_res_status;
    }
  }

  void execute_op(const Op& op) {
    if (op.fault) {
      result(op, RES_FAULT);
      return;
    }
    switch (op.code) {
      case LOP_TICK:
      case LOP_CLOSE:
        result(op, RES_OK);
        top->le_due_push = 1;
        top->le_due_list = op.list;
        break;
      case LOP_CHECKOUT: {
        List& l = lists[op.list];
        if (l.out) fail("CHECKOUT of list %d that is already out", op.list);
        l.out = true;
        checkouts.push_back(op.list);
        result(op, RES_OK);
        list_result(op.list);
        break;
      }
      case LOP_CHECKIN: {
        List& l = lists[op.list];
        if (!l.out) fail("CHECKIN of list %d that is not out", op.list);
        if (l.count != 0) fail("CHECKIN of list %d with %d orders", op.list, l.count);
        l.out = false;
        result(op, RES_OK);
        break;
      }
      case LOP_POP: {
        List& l = lists[op.list];
        if (!l.out) fail("POP of list %d that is not out", op.list);
        std::uniform_real_distribution<double> u(0, 1);
        bool corrected = u(rng) < mismatch_rate;
        if (l.count == 0 || l.head != op.expect || corrected) {
          result(op, RES_MISMATCH);
          list_result(op.list);
          break;
        }
        int node = l.head;
        Node& n = nodes[node];
        if (node != s4_node || n.gen != s4_gen)
          fail("POP of %d/%d at P5 showed %d/%d at P4", node, n.gen, s4_node, s4_gen);
        unlink(node);
        n.state = NODE_POPPED;
        result(op, RES_OK);
        top->le_res_node = node;
        top->le_res_gen = n.gen;
        top->le_res_class = n.cls;
        top->le_res_key = n.key;
        list_result(op.list);
        pops.push_back({node, n.gen, false, false});
        pop_log.push_back({node, op.list});
        pop_cycles.push_back(cyc);
        break;
      }
      case LOP_UNLINK:
      case LOP_CANCEL_FE: {
        Node& n = nodes[op.node];
        if (op.code == LOP_UNLINK) {
          unlinks.push_back({op.node, op.gen});
          unlink_cycles.push_back(cyc);
        }
        if (n.state == NODE_LINKED && n.gen == op.gen) {
          unlink(op.node);
          result(op, RES_OK);
        } else if (op.code == LOP_CANCEL_FE && n.state == NODE_POPPED && n.gen == op.gen &&
                   query(op.node, op.gen, false)) {
          // Only a front-end UNLINK looks up a popped order, the emitter's finds it stale
          kill(op.node, op.gen, false);
          result(op, RES_OK);
        } else {
          result(op, RES_STALE);
        }
        break;
      }
      case LOP_AMEND_FE: {
        Node& n = nodes[op.node];
        bool live = n.state == NODE_POPPED && n.gen == op.gen && query(op.node, op.gen, false);
        if (n.state == NODE_LINKED && n.gen == op.gen) {
          unlink(op.node);
          link(op.node, op.new_list);
          result(op, RES_OK);
        } else if (live) {
          kill(op.node, op.gen, true);
          link(op.node, op.new_list);
          result(op, RES_OK);
        } else {
          result(op, RES_STALE);
        }
        break;
      }
      case LOP_INSERT_FE: {
        result(op, query(op.node, 0, true) ? RES_LIVE : RES_OK);
        break;
      }
    }
  }

  // Book replies, one per cycle
  void drive_reply() {
    if (book_paused || replies.empty()) return;
    size_t best = replies.size();
    for (size_t i = 0; i < replies.size(); i++)
      if (replies[i].due <= cyc && (best == replies.size() || replies[i].due < replies[best].due))
        best = i;
    if (best == replies.size()) return;
    Reply r = replies[best];
    replies.erase(replies.begin() + best);
    uint32_t d = (r.tag & 31) | ((r.accept ? 1u : 0u) << 5) | ((uint32_t)(r.handle & 0xffff) << 8) |
                 ((uint32_t)(r.gen & 0xff) << 24);
    top->s_rsp_tvalid = 1;
    top->s_rsp_tdata = d;
    if (r.bogus) return;
    auto it = outstanding.find(r.tag);
    if (it == outstanding.end()) return;
    outstanding.erase(it);
    valid_replies++;
    if (r.accept && amended_popped.count(r.handle) && !hold) expect_unlink.insert({r.handle, r.gen});
  }

  void on_request() {
    uint64_t d = top->m_exp_tdata;
    int tag = d & 31;
    int cls = (d >> 5) & 3;
    int overdue = (d >> 7) & 1;
    int handle = (d >> 8) & 0xffff;
    int gen = (d >> 24) & 0xff;
    uint32_t key = (uint32_t)(d >> 32);
    if (tag != (int)(sent.size() & 31)) fail("tag %d after %zu requests", tag, sent.size());
    if (outstanding.count(tag)) fail("tag %d sent while outstanding", tag);
    if (overdue) fail("overdue bit set");
    if (!top->m_exp_tlast) fail("tlast low");
    while (!pops.empty() && !(pops.front().node == handle && pops.front().gen == gen) &&
           pops.front().drop_expected)
      pops.pop_front();
    if (pops.empty() || pops.front().node != handle || pops.front().gen != gen) {
      fail("request for %d/%d out of pop order, next popped %d/%d of %zu", handle, gen,
           pops.empty() ? -1 : pops.front().node, pops.empty() ? -1 : pops.front().gen,
           pops.size());
    } else {
      pops.pop_front();
    }
    if (handle < NODE_COUNT) {
      const Node& n = nodes[handle];
      if (cls != n.cls || key != n.req_key)
        fail("request %d class %d key %08x, expected class %d key %08x", handle, cls, key, n.cls,
             n.req_key);
    }
    sent.push_back({handle, gen});
    outstanding[tag] = {handle, gen};
    bool accept = resting.count(handle) && resting[handle] == gen;
    if (force_verdict.count(handle)) accept = force_verdict[handle];
    if (accept) resting.erase(handle);
    int lat = random_latency ? 1 + (int)(rng() % latency) : latency;
    replies.push_back({cyc + lat, tag, handle, gen, accept, false});
    last_handshake = cyc;
  }

  // Lists that the specification keeps on the due queue: from the oldest
  // checked-out list that is still out or has a popped order neither
  // committed nor killed, every later checkout
  std::vector<int> unretired() {
    std::vector<int> keep;
    for (int list : checkouts) {
      bool open = lists[list].out;
      for (auto& p : pop_log)
        if (p.second == list && !committed_at.count(p.first) && !killed_log.count(p.first))
          open = true;
      if (open || !keep.empty()) keep.push_back(list);
    }
    return keep;
  }

  void bogus_reply(int tag, int handle, int gen, uint64_t delay = 0) {
    replies.push_back({cyc + delay, tag, handle, gen, true, true});
    expected_protocol++;
  }

  // One clock cycle
  void step() {
    clear_inputs();
    top->m_exp_tready = tready(cyc);
    drive_reply();

    while (!pipe.empty() && pipe.front().issue + 5 < cyc) pipe.pop_front();
    if (!pipe.empty() && pipe.front().issue + 5 == cyc) {
      Op op = pipe.front();
      pipe.pop_front();
      execute(op);
    }

    // P4 of the next POP, the list head as it will be popped
    s4_node = -1;
    s4_gen = 0;
    if (!pipe.empty() && pipe.front().issue + 4 == cyc && pipe.front().code == LOP_POP) {
      const List& l = lists[pipe.front().list];
      if (l.count > 0) {
        s4_node = l.head;
        s4_gen = nodes[l.head].gen;
        top->le_em_order_s4 = ((uint32_t)s4_gen << TB_NODE_AW) | (uint32_t)s4_node;
      }
    }

    // Event beats and settles
    if (next_arrival < events.size()) {
      top->s_evt_tvalid = 1;
      top->s_evt_tlast = 1;
      events[next_arrival].arrived = cyc;
      events[next_arrival].driven = true;
      next_arrival++;
    }
    if (next_settle < next_arrival) {
      Event& e = events[next_settle];
      if (e.executed && e.executed_at + settle_lag <= cyc && e.arrived < cyc) {
        top->fe_evt_settled = 1;
        e.settled_at = cyc;
        next_settle++;
      }
    }
    top->eval();

    // Arbiter: waiting book events first, then the emitter
    bool granted = false;
    if (!hold) {
      for (auto it = side.begin(); it != side.end(); ++it) {
        if (it->ready <= cyc) {
          Op op = *it;
          side.erase(it);
          op.issue = cyc;
          // A front-end grant carries the TLAST beats ahead of its event,
          // one per event here
          if (op.src == SRC_FE) {
            top->le_fe_grant = 1;
            top->fe_op_arrived = op.event >= 0 ? (op.event & 0xFF) : (next_settle & 0xFF);
          }
          pipe.push_back(op);
          granted = true;
          break;
        }
      }
      if (!granted && top->em_op_valid && grant_ok(cyc)) {
        top->le_em_grant = 1;
        Op op;
        op.src = SRC_EM;
        op.code = top->em_op_code;
        op.node = top->em_op_node;
        op.gen = top->em_op_gen;
        op.list = top->em_op_list;
        op.chain = top->em_op_chain;
        op.first = top->em_op_first;
        op.issue = cyc;
        op.fault = (em_ops == fault_on_em_op);
        em_ops++;
        if (op.code == LOP_POP) {
          op.expect = op.chain ? pop_raw : op.node;
          int raw = (op.expect >= 0 && op.expect < NODE_COUNT) ? nodes[op.expect].next : -1;
          pop_raw = raw >= 0 ? raw : (int)(rng() & (NODE_COUNT - 1));
        }
        pipe.push_back(op);
        em_grants++;
      }
    }
    top->eval();

    if (trace) {
      if (top->le_res_valid)
        std::printf("%llu res src %d code %d status %d node %d count %d\n", (unsigned long long)cyc,
                    top->le_res_src, top->le_res_code, top->le_res_status, top->le_res_node,
                    top->le_res_count);
      if (top->le_kill_valid)
        std::printf("%llu kill %d amend %d\n", (unsigned long long)cyc, top->le_kill_node,
                    top->le_kill_amend);
      if (top->em_cnt_dropped) std::printf("%llu dropped\n", (unsigned long long)cyc);
      if (top->m_exp_tvalid && top->m_exp_tready)
        std::printf("%llu request %d\n", (unsigned long long)cyc,
                    (int)((top->m_exp_tdata >> 8) & 0xffff));
    }
    if (top->m_exp_tvalid && first_tvalid == 0) first_tvalid = cyc;
    if (port_hash) hash_outputs();

    // A request, once valid, stays valid and unchanged until its handshake
    if (held_valid && (!top->m_exp_tvalid || (uint64_t)top->m_exp_tdata != held_data))
      fail("committed request withdrawn or changed");
    if (top->m_exp_tvalid && !held_valid) {
      uint64_t d = top->m_exp_tdata;
      commits.push_back({cyc, (int)((d >> 8) & 0xffff), (int)((d >> 24) & 0xff)});
    }
    held_valid = top->m_exp_tvalid && !top->m_exp_tready;
    held_data = top->m_exp_tdata;
    if (top->m_exp_tvalid) {
      int handle = (int)((top->m_exp_tdata >> 8) & 0xffff);
      if (!committed_at.count(handle)) committed_at[handle] = cyc;
    }
    if (top->m_exp_tvalid && top->m_exp_tready) on_request();
    if (top->em_pool_ret_valid) {
      pool_returns.push_back(top->em_pool_ret_list);
      pool_return_cycles.push_back(cyc);
    }
    cnt_request += top->em_cnt_request;
    cnt_accept += top->em_cnt_accept;
    cnt_stale += top->em_cnt_stale_reject;
    cnt_protocol += top->em_cnt_protocol;
    cnt_dropped += top->em_cnt_dropped;
    if (top->em_win_level > WINDOW) fail("window level %d", top->em_win_level);
    for (auto& u : unlinks) expect_unlink.erase(u);

    clock();
    cyc++;
    if (ctx->gotError()) fail("assertion failed in the bound checker");
    ctx->gotError(false);
    ctx->gotFinish(false);
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) step();
  }

  bool run_until(std::function<bool()> done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    return done();
  }

  int sent_count(int handle, int gen) {
    int n = 0;
    for (auto& s : sent) n += s.first == handle && s.second == gen;
    return n;
  }

  // Rises of the order's requests up to the given cycle
  int commit_count(int handle, int gen, uint64_t until) {
    int n = 0;
    for (auto& c : commits) n += c.handle == handle && c.gen == gen && c.cycle <= until;
    return n;
  }

  bool quiet() {
    return pipe.empty() && side.empty() && replies.empty() && next_settle == events.size() &&
           !top->m_exp_tvalid &&
           top->em_win_level == 0 && top->em_due_level == 0 && !top->em_op_valid;
  }

  // Common end-of-test checks
  void finish() {
    run(20);
    expect(cnt_request == (int)sent.size(), "request count");
    expect(cnt_accept + cnt_stale == valid_replies, "accept and stale-reject count");
    expect(cnt_protocol == expected_protocol, "protocol error count");
    expect(cnt_dropped == expected_drops, "dropped count");
    expect(expect_unlink.empty(), "missing UNLINK");
    if (cnt_dropped != expected_drops)
      fail("dropped %d, expected %d", cnt_dropped, expected_drops);
    if (cnt_protocol != expected_protocol)
      fail("protocol %d, expected %d", cnt_protocol, expected_protocol);
  }
};

static int passed = 0;
static int failed = 0;

static void report(Bench& b) {
  if (port_hash) std::printf("HASH %s %016llx\n", b.name.c_str(), (unsigned long long)b.outputs_hash);
  if (b.errors == 0) {
    passed++;
    std::printf("PASS %s\n", b.name.c_str());
  } else {
    failed++;
    std::printf("FAIL %s (%d errors)\n", b.name.c_str(), b.errors);
  }
}

static int h(int i) { return i % NODE_COUNT; }

// Lists are sent in queue order, orders in list order, with the right keys
static void test_drain_order() {
  Bench b("drain_order");
  int l0a = 5 % L0_SLOTS, l0b = 6 % L0_SLOTS, pool_a = LIST_POOL_BASE + 3 % POOL_SIZE;
  int pool_b = LIST_POOL_BASE + 5 % POOL_SIZE;
  int total = NODE_COUNT < 64 ? NODE_COUNT : 64;
  int per = total / 4;
  b.cur = (5ull << WHEEL_BITS) + 3;
  for (int i = 0; i < per; i++) b.add_time(h(i), i & 0xff, l0a, b.cur - 7 + (i % 8));
  for (int i = per; i < 2 * per; i++) b.add_day(h(i), 7, pool_a, i % 8);
  for (int i = 2 * per; i < 3 * per; i++) b.add_gtd(h(i), 9, pool_b, 0xfff0 + (i % 16));
  b.push_due(l0a);
  b.push_due(pool_a);
  b.push_due(l0b);
  b.push_due(pool_b);
  b.run(8);
  b.expect(b.top->em_l0_pending, "l0 pending while level 0 lists wait");
  b.run_until([&] { return b.quiet() && b.pool_returns.size() == 2; }, 20000);
  b.expect((int)b.sent.size() == 3 * per, "every order requested");
  b.expect(b.checkouts == std::vector<int>({l0a, pool_a, l0b, pool_b}), "checkout order");
  b.expect(b.pool_returns == std::vector<int>({pool_a, pool_b}), "pool returns");
  b.expect(!b.top->em_l0_pending, "l0 pending cleared");
  for (int i = 0; i < 3 * per && i < (int)b.sent.size(); i++)
    if (b.sent[i].first != h(i)) {
      b.fail("request %d is handle %d", i, b.sent[i].first);
      break;
    }
  b.finish();
  report(b);
}

// First request after a due push on an idle emitter
static void test_first_latency() {
  Bench b("first_latency");
  b.add_time(h(1), 3, 2 % L0_SLOTS, b.cur);
  b.run(5);
  uint64_t start = b.cyc;
  b.push_due(2 % L0_SLOTS);
  b.run_until([&] { return b.first_tvalid != 0; }, 200);
  uint64_t push_at = start + 5;
  uint64_t lat = b.first_tvalid - push_at;
  std::printf("  first request %llu cycles after the due push\n", (unsigned long long)lat);
  b.expect(b.first_tvalid != 0 && lat <= 14, "first request within 14 cycles of the push");
  b.run_until([&] { return b.quiet(); }, 2000);
  b.finish();
  report(b);
}

// Drain of every handle in one pool list, grant one in two, replies at 56 cycles
static void test_drain_rate(const char* name, bool em_grant_one_in_two) {
  Bench b(name);
  int pool = LIST_POOL_BASE + 1;
  for (int i = 0; i < NODE_COUNT; i++) b.add_day(i, i & 0xff, pool, 2);
  b.tready = [](uint64_t c) { return (c & 1) == 0; };
  if (em_grant_one_in_two) b.grant_ok = [](uint64_t c) { return (c & 1) == 1; };
  b.latency = 56;
  uint64_t start = b.cyc + 5;
  b.push_due(pool);
  b.run_until([&] { return (int)b.sent.size() == NODE_COUNT; }, 400000);
  uint64_t took = b.last_handshake - start;
  std::printf("  %d orders in %llu cycles\n", NODE_COUNT, (unsigned long long)took);
  b.expect((int)b.sent.size() == NODE_COUNT, "every order requested");
  if (NODE_COUNT == 65536) b.expect(took <= 140000, "drain within 140,000 cycles");
  else b.expect(took <= (uint64_t)NODE_COUNT * 2 + 200, "drain near one order every two cycles");
  b.run_until([&] { return b.quiet(); }, 5000);
  b.expect(b.pool_returns.size() == 1, "pool return after the drain");
  b.finish();
  report(b);
}

// Injected mismatches and cancels of the next heads at every distance
static void test_mismatch(uint64_t seed) {
  Bench b("mismatch_" + std::to_string(seed), seed);
  int l0 = 9 % L0_SLOTS;
  int n = NODE_COUNT < 400 ? NODE_COUNT : 400;
  for (int i = 0; i < n; i++) b.add_time(i, 1, l0, b.cur - (i % 3));
  b.mismatch_rate = 0.08;
  b.latency = 30;
  b.random_latency = true;
  b.tready = [&b](uint64_t) { return (b.rng() % 3) != 0; };
  b.push_due(l0);
  std::set<int> cancelled;
  for (int round = 0; round < 4000 && !b.quiet(); round++) {
    if (b.lists[l0].count > 2 && b.rng() % 6 == 0) {
      List& l = b.lists[l0];
      int pick = l.head;
      int hops = b.rng() % 3;
      for (int k = 0; k < hops && b.nodes[pick].next >= 0; k++) pick = b.nodes[pick].next;
      if (b.cancel(pick, 1, b.rng() % 4)) cancelled.insert(pick);
    }
    b.step();
  }
  b.run_until([&] { return b.quiet(); }, 20000);
  std::set<int> seen;
  for (auto& s : b.sent) {
    if (seen.count(s.first)) b.fail("handle %d requested twice", s.first);
    seen.insert(s.first);
  }
  for (int i = 0; i < n; i++)
    if (!seen.count(i) && !cancelled.count(i)) b.fail("handle %d never requested", i);
  b.expect(b.lists[l0].count == 0 && !b.lists[l0].out, "list drained and checked in");
  b.finish();
  report(b);
}

// Kill of prefetched, committed and sent requests, amend with accept and stale-reject
static void test_kills() {
  Bench b("kills");
  int l0 = 3 % L0_SLOTS;
  int relink = LIST_L1_BASE + 1;
  for (int i = 0; i < 8; i++) b.add_time(h(i), 2, l0, b.cur);
  bool ready = false;
  b.tready = [&ready](uint64_t) { return ready; };
  b.latency = 60;
  b.push_due(l0);
  b.run_until([&] { return b.top->m_exp_tvalid; }, 200);
  b.run(20);

  // h0 is committed on the port, h1 to h4 wait in the prefetch queue. The
  // book has already applied the late events when h1, h4 and h5 reach it.
  b.cancel(h(0), 2);
  b.cancel(h(2), 2);
  b.amend(h(3), 2, relink);
  b.cancel(h(1), 2, 40);
  b.amend(h(4), 2, relink, 40);
  b.amend(h(5), 2, relink, 40);
  b.force_verdict[h(5)] = false;
  b.run(12);
  b.expect(b.top->m_exp_tvalid, "committed request stays valid");
  b.expect(b.expected_drops == 2, "two prefetched requests dropped");
  ready = true;
  b.run_until([&] { return b.quiet(); }, 2000);

  b.expect(b.sent.size() == 6, "six requests sent");
  b.expect(b.nodes[h(3)].state == NODE_LINKED && b.nodes[h(3)].list == relink,
           "amended prefetched order relinked");
  bool unlinked4 = false, unlinked5 = false;
  for (auto& u : b.unlinks) {
    unlinked4 |= u.first == h(4);
    unlinked5 |= u.first == h(5);
  }
  b.expect(unlinked4, "UNLINK after an accept of an amended request");
  b.expect(!unlinked5, "no UNLINK after a stale-reject");
  b.expect(b.nodes[h(4)].state == NODE_FREE, "accepted amended order unlinked");
  b.expect(b.nodes[h(5)].state == NODE_LINKED, "rejected amended order stays linked");
  b.expect(b.cnt_stale == 3, "stale-rejects for h0, h1 and h5");
  b.finish();
  report(b);
}

// An accepted amended request whose UNLINK is held back by the arbiter is
// found by its handle until the front end reports its own UNLINK for it.
static void test_reuse_lookup() {
  Bench b("reuse_lookup");
  int l0 = 5 % L0_SLOTS;
  int relink = LIST_L1_BASE + 2;
  b.add_time(h(20), 3, l0, b.cur);
  b.add_time(h(21), 4, l0, b.cur);
  b.latency = 200;
  b.push_due(l0);
  b.run_until([&] { return b.sent.size() == 2; }, 400);
  b.raw_event(LOP_AMEND_FE, h(20), 3, relink, 0);
  b.raw_event(LOP_AMEND_FE, h(21), 4, relink, 0);
  b.run(20);
  int slot20 = -1, slot21 = -1, gen = 0;
  for (auto& o : b.outstanding) {
    if (o.second.first == h(20)) slot20 = o.first % WINDOW;
    if (o.second.first == h(21)) slot21 = o.first % WINDOW;
  }
  b.expect(slot20 >= 0 && slot21 >= 0, "both amended requests outstanding");
  b.expect(b.reuse_lookup(h(20), gen) < 0, "no entry before the accept");

  b.grant_ok = [](uint64_t) { return false; };
  b.answer_now(h(20), true);
  b.answer_now(h(21), true);
  b.run(4);
  b.expect(b.reuse_lookup(h(20), gen) == slot20 && gen == 3, "h20 found with its slot and generation");
  b.expect(b.reuse_lookup(h(21), gen) == slot21 && gen == 4, "h21 found with its slot and generation");
  b.expect(b.reuse_lookup(h(22), gen) < 0, "no entry for another handle");

  b.reused_slot = slot20;
  b.run(2);
  b.expect(b.reuse_lookup(h(20), gen) < 0, "h20 left out once the front end has unlinked it");
  b.expect(b.reuse_lookup(h(21), gen) == slot21, "h21 still found");

  b.grant_ok = [](uint64_t) { return true; };
  b.run_until([&] { return b.quiet(); }, 2000);
  b.expect(b.reuse_lookup(h(21), gen) < 0, "h21 left out after the emitter's UNLINK");
  b.expect(b.nodes[h(20)].state == NODE_FREE && b.nodes[h(21)].state == NODE_FREE,
           "the emitter still unlinks both refiled orders");
  b.finish();
  report(b);
}

// Replies that match no request are counted and dropped
static void test_protocol() {
  Bench b("protocol");
  int pool = LIST_POOL_BASE;
  for (int i = 0; i < 6; i++) b.add_day(h(i), 4, pool, 1);
  b.book_paused = true;
  b.push_due(pool);
  b.run_until([&] { return b.sent.size() == 6; }, 500);
  b.bogus_reply(20, h(0), 4);
  b.bogus_reply(0, h(1), 4);
  b.bogus_reply(1, h(1), 5);
  b.run(2);
  b.book_paused = false;
  b.run_until([&] { return b.quiet(); }, 500);
  b.bogus_reply(0, h(0), 4);
  b.run(10);
  b.expect(b.cnt_accept == 6, "genuine replies still accepted");
  b.finish();
  report(b);
}

// Many requests, random reply order and grants, tags wrap many times
static void test_tag_reuse(uint64_t seed) {
  Bench b("tag_reuse_" + std::to_string(seed), seed);
  int lists_used = 6;
  int n = NODE_COUNT < 600 ? NODE_COUNT : 600;
  for (int i = 0; i < n; i++) b.add_time(i, 3, (i % lists_used) % L0_SLOTS, b.cur - 1);
  b.latency = 120;
  b.random_latency = true;
  b.tready = [&b](uint64_t) { return (b.rng() & 3) != 0; };
  b.grant_ok = [&b](uint64_t) { return (b.rng() & 1) != 0; };
  for (int l = 0; l < lists_used && l < L0_SLOTS; l++) b.push_due(l, l * 7);
  b.run_until([&] { return b.quiet() && (int)b.sent.size() == n; }, 100000);
  b.finish();
  b.expect((int)b.sent.size() == n, "every order requested");
  if (b.cnt_accept != n) b.fail("%d of %d requests accepted", b.cnt_accept, n);
  report(b);
}

// FAULT: drained list back to the front, window kept until the snapshot
static void test_fault() {
  Bench b("fault");
  int pool = LIST_POOL_BASE + 2 % POOL_SIZE;
  int l0 = 4 % L0_SLOTS;
  int n = NODE_COUNT < 200 ? NODE_COUNT - 4 : 200;
  for (int i = 0; i < n; i++) b.add_gtd(i, 6, pool, 3);
  for (int i = n; i < n + 4; i++) b.add_time(i, 6, l0, b.cur);
  b.latency = 60;
  b.tready = [](uint64_t c) { return (c % 4) == 0; };
  b.push_due(pool);
  b.push_due(l0);
  b.run_until([&] { return b.sent.size() >= 6; }, 2000);

  // An amend that reaches the block after its request was sent, accepted in the hold
  int amended = b.pops.front().node;
  b.amend(amended, 6, LIST_L1_BASE + 2, 30);
  b.run(36);
  int due_before = b.top->em_due_level;
  std::vector<int> keep = b.unretired();
  b.expect(!keep.empty() && b.lists[b.checkouts.back()].out, "a list is being drained at the fault");
  int held = keep.empty() ? -1 : keep.front();

  b.hold = true;
  b.run(2);
  b.expect((int)b.top->em_due_level == due_before + (int)keep.size(),
           "unretired lists back on the queue");
  b.run(30);
  b.book_paused = true;
  b.run(60);
  b.expect(!b.top->m_exp_tvalid, "no new request in hold");
  int sent_in_hold = b.sent.size();

  // Replies still held by the book arrive after the snapshot
  b.snap = true;
  b.step();
  b.snap = false;
  b.run(2);
  b.expect(b.top->em_win_level == 0, "window abandoned");
  b.pops.clear();
  b.outstanding.clear();
  b.book_paused = false;
  b.run(100);

  // The rebuild leaves the lists as they are here, and the popped orders were lost
  for (auto& l : b.lists) l.out = false;
  b.hold = false;
  size_t co_before = b.checkouts.size();
  b.run_until([&] { return b.quiet() && b.pool_returns.size() == 1; }, 5000);
  b.expect(b.checkouts.size() > co_before && b.checkouts[co_before] == held,
           "oldest unretired list checked out first after the rebuild");
  b.expect(b.lists[pool].count == 0 && b.lists[l0].count == 0, "both lists drained");
  b.expect((int)b.sent.size() > sent_in_hold, "requests resume");
  for (auto& u : b.unlinks)
    if (u.first == amended) b.fail("UNLINK for an accept taken in the hold");
  b.finish();
  report(b);
}

// A fault result stops issuing until the hold
static void test_fault_result() {
  Bench b("fault_result");
  int pool = LIST_POOL_BASE + 4 % POOL_SIZE;
  for (int i = 0; i < 10; i++) b.add_day(h(i), 1, pool, 0);
  b.fault_on_em_op = 3;
  b.push_due(pool);
  b.run(40);
  int ops = b.em_grants;
  b.run(40);
  b.expect(b.em_grants == ops, "no operation after a fault result");
  b.hold = true;
  b.run(4);
  b.expect(b.top->em_due_level == 1, "list back on the queue");
  b.hold = false;
  for (auto& l : b.lists) l.out = false;
  b.fault_on_em_op = -1;
  b.run_until([&] { return b.quiet() && b.pool_returns.size() == 1; }, 3000);
  b.expect(b.lists[pool].count == 0, "drained after the hold");
  b.finish();
  report(b);
}

// Lookup by handle with any generation, and level 0 room
static void test_lookup_and_room() {
  Bench b("lookup_and_room");
  int l0 = 1 % L0_SLOTS;
  b.add_time(h(2), 9, l0, b.cur);
  b.book_paused = true;
  b.push_due(l0);
  b.run_until([&] { return b.sent.size() == 1; }, 300);
  b.run(2);
  b.expect(b.query(h(2), 9, false), "live with its generation");
  b.expect(!b.query(h(2), 8, false), "not live with another generation");
  b.expect(b.query(h(2), 8, true), "live with any generation");
  b.expect(!b.query(h(3), 9, true), "other handle not live");
  b.book_paused = false;
  b.run_until([&] { return b.quiet(); }, 300);
  b.run(1);
  b.expect(!b.query(h(2), 9, true), "not live after the reply");

  // Fill the queue with level 0 lists while the grant is withheld
  b.grant_ok = [](uint64_t) { return false; };
  int pushed = 0;
  for (int s = 0; s < L0_SLOTS && pushed < DUE_L0_LIMIT; s++) {
    b.push_due(s);
    b.run(6);
    pushed++;
    int held = b.top->em_due_level + 1;
    bool room = b.top->em_l0_room;
    if (held != pushed) b.fail("%d level 0 lists held after %d pushes", held, pushed);
    if (room != (held + 7 <= DUE_L0_LIMIT)) b.fail("room %d with %d level 0 lists", room, held);
  }
  b.grant_ok = [](uint64_t) { return true; };
  b.run_until([&] { return b.quiet() && !b.top->em_l0_pending; }, 3000);
  b.expect(!b.top->em_l0_pending && b.top->em_l0_room, "queue empty again");
  b.finish();
  report(b);
}

// Drop the prefetched orders at SNAP_BEGIN, as the emitter does, and keep
// the committed request, which still leaves
static void snapshot(Bench& b) {
  b.snap = true;
  b.step();
  b.snap = false;
  while (b.pops.size() > 1) b.pops.pop_back();
  if (!b.pops.empty() && !b.committed_or_sent(b.pops.front().node, b.pops.front().gen))
    b.pops.clear();
  for (auto& l : b.lists) l.out = false;
}

// A pool list drained into the prefetch queue while TREADY is low stays on
// the due queue, so a fault puts it back and its snapshot records are sent
static void test_retire_day() {
  Bench b("retire_day");
  int pool = LIST_POOL_BASE + 6 % POOL_SIZE;
  bool ready = false;
  b.tready = [&ready](uint64_t) { return ready; };
  for (int i = 0; i < 4; i++) b.add_day(h(i), 3, pool, 1);
  b.push_due(pool);
  b.run_until([&] { return b.pops.size() == 4 && !b.lists[pool].out; }, 500);
  b.run(10);
  b.expect(b.pops.size() == 4 && !b.lists[pool].out, "list drained and checked in");
  b.expect(b.top->m_exp_tvalid, "first request committed");
  b.expect(b.pool_returns.empty(), "no pool return while requests wait uncommitted");

  // Fault: the committed request still leaves, the other three are dropped
  b.hold = true;
  b.run(2);
  b.expect(b.top->em_due_level == 1, "list back on the due queue");
  ready = true;
  b.run(20);
  b.expect(b.sent.size() == 1, "committed request left in the hold");
  snapshot(b);
  b.run(5);
  b.expect(b.pool_returns.empty(), "no pool return in the hold");
  for (int i = 1; i < 4; i++) b.add_day(h(i), 3, pool, 1);
  size_t co = b.checkouts.size();
  b.hold = false;
  b.run_until([&] { return b.quiet() && b.pool_returns.size() == 1; }, 2000);
  b.expect(b.checkouts.size() == co + 1 && b.checkouts[co] == pool, "list checked out again");
  b.expect(b.sent.size() == 4, "snapshot records requested");
  for (size_t i = 1; i < b.sent.size(); i++)
    if (b.sent[i].first != h((int)i)) b.fail("request %zu is handle %d", i, b.sent[i].first);
  b.expect(b.pool_returns == std::vector<int>({pool}), "one pool return");
  b.finish();
  report(b);
}

// Orders for ticks 9 to 12, one per level 0 list. Tick 9 is committed and
// ticks 10 to 12 wait in the prefetch queue at the fault. The snapshot lists
// them in reverse insertion order, and they still leave as 10, 11, 12.
static void test_retire_time() {
  Bench b("retire_time");
  b.cur = 12;
  bool ready = false;
  b.tready = [&ready](uint64_t) { return ready; };
  int slot[4];
  for (int i = 0; i < 4; i++) {
    slot[i] = (9 + i) % L0_SLOTS;
    b.add_time(h(i), 5, slot[i], 9 + i);
  }
  b.run(2);
  for (int i = 0; i < 4; i++) b.push_due(slot[i], i);
  b.run_until([&] { return b.pops.size() == 4 && !b.lists[slot[3]].out; }, 500);
  b.run(10);
  b.expect(b.top->m_exp_tvalid, "tick 9 committed");
  b.expect(b.top->em_l0_pending, "unretired level 0 lists are pending");
  auto queued = [&] {
    int bits = 0;
    for (int s = 0; s < L0_SLOTS; s++) bits += port_bit(b.top->em_l0_queued, s);
    for (int i = 1; i < 4; i++)
      if (!port_bit(b.top->em_l0_queued, slot[i])) return false;
    return bits == 3;
  };
  b.expect(queued(), "ticks 10 to 12 not retired");

  b.hold = true;
  b.run(2);
  b.expect(b.top->em_due_level == 3, "three lists back on the due queue");
  ready = true;
  b.run(20);
  snapshot(b);
  b.run(5);
  b.expect(queued(), "slots still queued for the snapshot");
  for (int i = 3; i >= 1; i--) b.add_time(h(i), 5, slot[i], 9 + i);
  size_t co = b.checkouts.size();
  b.hold = false;
  b.run_until([&] { return b.quiet() && !b.top->em_l0_pending; }, 2000);
  b.expect(b.checkouts.size() == co + 3, "three checkouts after the rebuild");
  for (int i = 1; i < 4 && co + i - 1 < b.checkouts.size(); i++)
    if (b.checkouts[co + i - 1] != slot[i]) b.fail("checkout %d is list %d", i, b.checkouts[co + i - 1]);
  b.expect(b.sent.size() == 4, "four requests");
  for (size_t i = 0; i < b.sent.size(); i++)
    if (b.sent[i].first != h((int)i)) b.fail("request %zu is handle %d", i, b.sent[i].first);
  bool any = false;
  for (int s = 0; s < L0_SLOTS; s++) any |= port_bit(b.top->em_l0_queued, s);
  b.expect(!b.top->em_l0_pending && !any, "level 0 lists retired");
  b.finish();
  report(b);
}

// A pool list returns once the request of its last order has risen, and an
// empty one once its drain is over
static void test_pool_return() {
  Bench b("pool_return");
  int pool = LIST_POOL_BASE + 7 % POOL_SIZE;
  int empty = LIST_POOL_BASE + 1 % POOL_SIZE;
  uint64_t open_at = ~0ull;
  b.tready = [&open_at](uint64_t c) { return c >= open_at; };
  for (int i = 0; i < 5; i++) b.add_day(h(i), 2, pool, 0);
  b.push_due(pool);
  b.run_until([&] { return b.pops.size() == 5 && !b.lists[pool].out; }, 500);
  b.run(50);
  b.expect(b.pops.size() == 5 && !b.lists[pool].out, "drained into the prefetch queue");
  b.expect(b.pool_returns.empty(), "no return with four requests uncommitted");
  open_at = b.cyc + 3;
  b.run_until([&] { return b.pool_returns.size() == 1; }, 500);
  b.expect(b.pool_returns.size() == 1 && b.pool_returns[0] == pool, "pool list returned");
  if (b.committed_at.count(h(4)) && !b.pool_return_cycles.empty()) {
    uint64_t rise = b.committed_at[h(4)];
    uint64_t back = b.pool_return_cycles[0];
    std::printf("  last request rose at %llu, pool return at %llu\n", (unsigned long long)rise,
                (unsigned long long)back);
    b.expect(back > rise, "return after the last request rose");
    b.expect(back <= rise + 4, "return within 4 cycles of the rise");
  } else {
    b.fail("last request never rose");
  }
  b.run_until([&] { return b.quiet(); }, 1000);

  // An empty list, TREADY low
  open_at = ~0ull;
  uint64_t pushed = b.cyc;
  b.push_due(empty);
  b.run_until([&] { return b.pool_returns.size() == 2; }, 200);
  b.expect(b.pool_returns.size() == 2 && b.pool_returns[1] == empty, "empty list returned");
  if (b.pool_return_cycles.size() == 2)
    std::printf("  empty list returned %llu cycles after the push\n",
                (unsigned long long)(b.pool_return_cycles[1] - pushed));
  b.finish();
  report(b);
}

// One request for handle 5, generation 1, sent and not yet answered
static void send_one(Bench& b, int l0) {
  b.latency = 1000000;
  b.add_time(h(5), 1, l0, b.cur);
  b.push_due(l0);
  b.run_until([&] { return b.sent.size() == 1; }, 300);
  b.run(4);
  b.expect(b.sent.size() == 1 && b.top->em_win_level == 1, "request outstanding");
}

// The book executes a CANCEL, FILL or AMEND of the order, then stale-rejects
// the request in the same cycle as the event's last beat. The event waits
// behind 15 others, so its operation issues long after the reply.
static void test_stale_behind_event(const char* name, int code) {
  Bench b(name);
  int l0 = 2 % L0_SLOTS;
  int relink = LIST_L1_BASE + 3;
  send_one(b, l0);
  for (int i = 0; i < 15; i++) b.raw_event(LOP_INSERT_FE, h(20 + i), 1, -1, 40 + 2 * i);
  b.run(15);
  int ev = b.raw_event(code, h(5), 1, relink, 80);
  b.resting.erase(h(5));
  b.expect(b.answer_now(h(5), false), "reply queued");
  b.step();
  b.expect(b.events[ev].arrived == b.cyc - 1, "reply in the cycle of the event's last beat");
  b.run(20);
  b.expect(b.top->em_win_level == 1, "tag outstanding while the event waits");
  b.expect(b.cnt_stale == 0, "stale-reject not yet counted");
  b.expect(b.query(h(5), 1, false), "order live while the event waits");
  b.run_until([&] { return b.events[ev].executed; }, 200);
  b.expect(b.events[ev].status == RES_OK, "event applied to the live order");
  b.run_until([&] { return b.quiet(); }, 300);
  b.run(2);
  if (b.cnt_stale != 1) b.fail("%d stale-rejects counted", b.cnt_stale);
  b.expect(b.top->em_win_level == 0, "tag closed");
  if (code == LOP_AMEND_FE) {
    b.expect(b.nodes[h(5)].state == NODE_LINKED && b.nodes[h(5)].list == relink,
             "amended order stays filed");
    for (auto& u : b.unlinks)
      if (u.first == h(5)) b.fail("UNLINK after a stale-reject");
  }
  b.expect(!b.query(h(5), 1, false) || code == LOP_AMEND_FE, "request closed");
  b.finish();
  report(b);
}

// The event's settle comes in the cycle of its P5, the earliest the front end
// may send it, and the reply is taken in the cycle of its last beat
static void test_stale_same_cycle() {
  Bench b("stale_same_cycle");
  int l0 = 3 % L0_SLOTS;
  send_one(b, l0);
  b.settle_lag = 0;
  int ev = b.raw_event(LOP_CANCEL_FE, h(5), 1, -1, 4);
  b.resting.erase(h(5));
  b.answer_now(h(5), false);
  b.run_until([&] { return b.events[ev].executed; }, 100);
  b.expect(b.events[ev].status == RES_OK, "cancel applied before the stale-reject");
  b.run_until([&] { return b.quiet(); }, 300);
  b.run(2);
  b.expect(b.cnt_stale == 1 && b.top->em_win_level == 0, "stale-reject closes the request");
  b.finish();
  report(b);
}

// An event whose last beat comes one cycle after the reply is stale
static void test_stale_then_event() {
  Bench b("stale_then_event");
  int l0 = 1 % L0_SLOTS;
  send_one(b, l0);
  b.resting.erase(h(5));
  b.answer_now(h(5), false);
  b.step();
  int ev = b.raw_event(LOP_AMEND_FE, h(5), 1, LIST_L1_BASE, 6);
  b.run_until([&] { return b.events[ev].executed; }, 100);
  b.expect(b.events[ev].status == RES_STALE, "later event finds the order gone");
  b.run_until([&] { return b.quiet(); }, 300);
  b.run(2);
  b.expect(b.cnt_stale == 1 && b.top->em_win_level == 0, "request closed");
  b.finish();
  report(b);
}

// An event whose last beat comes after a held stale-reject finds the order
// gone, although its operation reaches P5 long before the events ahead of
// the reply have settled. A CANCEL is stale and an INSERT of a new
// generation is filed.
static void test_stale_held_then_event(int code) {
  Bench b(code == LOP_INSERT_FE ? "stale_held_then_insert" : "stale_held_then_cancel");
  int l0 = 2 % L0_SLOTS;
  send_one(b, l0);
  b.settle_lag = 12;
  int last = -1;
  for (int i = 0; i < 3; i++) last = b.raw_event(LOP_INSERT_FE, h(30 + i), 1, -1, 6 + 2 * i);
  b.run(4);
  b.resting.erase(h(5));
  b.answer_now(h(5), false);
  b.run(2);
  int ev = b.raw_event(code, h(5), code == LOP_INSERT_FE ? 2 : 1, -1, 8);
  b.run_until([&] { return b.events[ev].executed; }, 100);
  b.expect(b.events[last].settled_at == 0, "the later event reached P5 before the events ahead settled");
  b.expect(b.top->em_win_level == 1, "the stale-reject is still held");
  b.expect(b.events[ev].status == (code == LOP_INSERT_FE ? RES_OK : RES_STALE),
           "the later event finds the order gone");
  b.run_until([&] { return b.quiet(); }, 400);
  b.run(2);
  b.expect(b.cnt_stale == 1 && b.top->em_win_level == 0, "the stale-reject closes the request");
  b.finish();
  report(b);
}

// No event for the order: the stale-reject waits for the events ahead of it
// and for none after it, and an accept never waits
static void test_stale_no_event() {
  Bench b("stale_no_event");
  int l0 = 0;
  send_one(b, l0);
  int last = -1;
  for (int i = 0; i < 3; i++) last = b.raw_event(LOP_INSERT_FE, h(30 + i), 1, -1, 20 + 2 * i);
  b.run(3);
  b.resting.erase(h(5));
  b.answer_now(h(5), false);
  b.step();
  for (int i = 0; i < 4; i++) b.raw_event(LOP_INSERT_FE, h(40 + i), 1, -1, 200);
  uint64_t closed = 0;
  b.run_until([&] {
    if (b.top->em_win_level == 0 && closed == 0) closed = b.cyc;
    return closed != 0;
  }, 150);
  b.expect(closed != 0, "stale-reject closed before the later events settle");
  b.expect(b.events[last].settled_at != 0 && closed > b.events[last].settled_at,
           "stale-reject closed after the events ahead of it settled");
  if (closed != 0 && b.events[last].settled_at != 0)
    std::printf("  closed %llu cycles after the last settle\n",
                (unsigned long long)(closed - b.events[last].settled_at));
  b.expect(closed <= b.events[last].settled_at + 2, "closed within 2 cycles of the settle");
  b.run_until([&] { return b.quiet(); }, 400);

  // With nothing in flight it closes at once, and so does an accept
  b.add_time(h(6), 1, l0, b.cur);
  b.add_time(h(7), 1, l0, b.cur);
  b.push_due(l0);
  b.run_until([&] { return b.sent.size() == 3; }, 300);
  b.run(4);
  b.raw_event(LOP_INSERT_FE, h(50), 1, -1, 60);
  b.resting.erase(h(6));
  b.answer_now(h(6), false);
  b.answer_now(h(7), true);
  b.run(4);
  b.expect(b.top->em_win_level == 1, "accept closed at once, stale-reject held");
  b.run_until([&] { return b.quiet(); }, 400);
  b.run(2);
  b.expect(b.cnt_stale == 2 && b.cnt_accept == 1, "verdicts counted");
  b.finish();
  report(b);
}

// CANCEL, FILL or AMEND of an order whose request rises around the event's
// P5. Each run moves the event by one cycle. Before the POP the order is
// simply removed, before the rise its request is dropped, and from the rise
// on the request stays on the port until the handshake.
static void test_committed_event(const char* name, int code) {
  int removed = 0, dropped = 0, marked = 0, broken = 0;
  for (int offset = 0; offset < 16; offset++) {
    Bench b(std::string(name) + "_" + std::to_string(offset));
    int l0 = 2 % L0_SLOTS;
    uint64_t open_at = ~0ull;
    b.tready = [&open_at](uint64_t c) { return c >= open_at; };
    b.add_time(h(9), 4, l0, b.cur);
    b.push_due(l0);
    b.run(4 + offset);
    if (code == LOP_AMEND_FE) b.amend(h(9), 4, LIST_L1_BASE + 1);
    else b.cancel(h(9), 4);
    int ev = (int)b.events.size() - 1;
    b.run_until([&] { return b.events[ev].executed; }, 100);
    b.run(30);
    bool rose = b.committed_at.count(h(9)) != 0;
    bool popped = !b.pop_log.empty();
    if (rose) {
      b.expect(b.top->m_exp_tvalid, "committed request still valid");
      b.expect(b.committed_at[h(9)] <= b.events[ev].executed_at, "rose before the event's P5");
      marked++;
    } else if (popped) {
      b.expect(!b.top->m_exp_tvalid && b.cnt_dropped == 1, "waiting request dropped");
      dropped++;
    } else {
      b.expect(!b.top->m_exp_tvalid && b.cnt_dropped == 0, "order removed before its POP");
      removed++;
    }
    open_at = b.cyc;
    b.run_until([&] { return b.quiet(); }, 500);
    b.run(12);
    b.expect(b.sent.size() == (rose ? 1u : 0u), "request sent exactly when committed");
    if (code == LOP_AMEND_FE) {
      b.expect(b.nodes[h(9)].state != NODE_POPPED, "amended order not lost");
      if (rose) b.expect(b.nodes[h(9)].state == NODE_FREE, "accept of the amended request unlinks");
      else b.expect(b.nodes[h(9)].state == NODE_LINKED, "dropped amended order filed again");
    }
    b.finish();
    if (b.errors) {
      report(b);
      broken++;
    } else if (port_hash) {
      std::printf("HASH %s %016llx\n", b.name.c_str(), (unsigned long long)b.outputs_hash);
    }
  }
  std::printf("  %s: %d runs removed, %d dropped, %d committed\n", name, removed, dropped, marked);
  if (dropped == 0 || marked == 0) {
    std::printf("FAIL %s (the sweep missed the rise)\n", name);
    failed++;
  } else if (broken == 0) {
    std::printf("PASS %s\n", name);
    passed++;
  }
}

// h5 and h8 are sent, amended to a due list and popped again, so their
// copies wait behind the first requests, h5 in the request register and h8
// in the prefetch queue. Both first requests are accepted while the grant is
// withheld. An INSERT of a new generation on each handle is then filed, and a
// copy not committed by the INSERT's LINK is never requested.
static void test_reuse_drops_gone_copy() {
  Bench b("reuse_drops_gone_copy");
  int l0a = 1 % L0_SLOTS, l0b = 2 % L0_SLOTS, l0c = 3 % L0_SLOTS;
  b.latency = 1000000;
  b.add_time(h(5), 1, l0a, b.cur);
  b.add_time(h(8), 1, l0a, b.cur);
  b.push_due(l0a);
  b.run_until([&] { return b.sent.size() == 2; }, 300);
  b.raw_event(LOP_AMEND_FE, h(5), 1, l0b, 0);
  int amend = b.raw_event(LOP_AMEND_FE, h(8), 1, l0b, 0);
  b.run_until([&] { return b.events[amend].executed; }, 100);
  b.push_due(l0b);
  b.run_until([&] { return b.pops.size() == 2 && !b.lists[l0b].out; }, 300);
  b.run(10);
  b.expect(b.pops.size() == 2, "both copies popped");
  b.expect(b.sent.size() == 2 && !b.top->m_exp_tvalid, "copies wait for the first answers");

  b.grant_ok = [](uint64_t) { return false; };
  b.answer_now(h(5), true);
  b.answer_now(h(8), true);
  b.run(6);
  int insert5 = b.raw_event(LOP_INSERT_FE, h(5), 2, -1, 0);
  int insert8 = b.raw_event(LOP_INSERT_FE, h(8), 2, -1, 0);
  b.run_until([&] { return b.events[insert8].executed; }, 100);
  b.expect(b.events[insert5].status == RES_OK, "INSERT on h5 filed");
  b.expect(b.events[insert8].status == RES_OK, "INSERT on h8 filed");
  bool early5 = b.commit_count(h(5), 1, b.events[insert5].executed_at) == 1;
  bool early8 = b.commit_count(h(8), 1, b.events[insert8].executed_at) == 1;
  b.expect(early5 && early8, "both copies still uncommitted at their INSERTs");
  for (auto& p : b.pops)
    if ((p.node == h(5) && early5) || (p.node == h(8) && early8)) p.drop_expected = true;

  b.latency = 10;
  b.grant_ok = [](uint64_t) { return true; };
  b.add_time(h(6), 1, l0c, b.cur);
  b.push_due(l0c);
  b.run_until([&] { return b.quiet() && b.sent_count(h(6), 1) == 1; }, 2000);
  b.run(2);
  b.expect(b.sent_count(h(5), 1) == 1 && b.sent_count(h(8), 1) == 1, "dropped copies never requested");
  b.expect(b.sent_count(h(6), 1) == 1, "the next order is requested");
  b.expect(b.cnt_accept == 3 && b.cnt_stale == 0, "three accepts");
  b.finish();
  report(b);
}

// As above with TREADY low, so the copy rises once its first request is
// accepted and the INSERT comes too late to drop it. The copy's second
// request still leaves and is answered with stale-reject.
static void test_reuse_after_gone_copy_rose() {
  Bench b("reuse_after_gone_copy_rose");
  int l0a = 1 % L0_SLOTS, l0b = 2 % L0_SLOTS;
  bool ready = true;
  b.tready = [&ready](uint64_t) { return ready; };
  b.latency = 1000000;
  b.add_time(h(5), 1, l0a, b.cur);
  b.push_due(l0a);
  b.run_until([&] { return b.sent.size() == 1; }, 300);
  int amend = b.raw_event(LOP_AMEND_FE, h(5), 1, l0b, 0);
  b.run_until([&] { return b.events[amend].executed; }, 100);
  b.push_due(l0b);
  b.run_until([&] { return b.pops.size() == 1 && !b.lists[l0b].out; }, 300);
  b.run(10);
  b.expect(b.sent.size() == 1 && !b.top->m_exp_tvalid, "copy waits for the first answer");

  ready = false;
  b.answer_now(h(5), true);
  b.run_until([&] { return b.commit_count(h(5), 1, b.cyc) == 2; }, 200);
  b.expect(b.top->m_exp_tvalid, "copy committed after the accept");
  int insert = b.raw_event(LOP_INSERT_FE, h(5), 2, -1, 0);
  b.run_until([&] { return b.events[insert].executed; }, 100);
  b.expect(b.events[insert].status == RES_OK, "INSERT filed");
  ready = true;
  b.run_until([&] { return b.sent_count(h(5), 1) == 2; }, 50);
  b.expect(b.sent_count(h(5), 1) == 2, "committed copy still sent");
  b.answer_now(h(5), false);
  b.run_until([&] { return b.quiet(); }, 500);
  b.run(2);
  b.expect(b.cnt_accept == 1 && b.cnt_stale == 1, "copy answered with stale-reject");
  b.finish();
  report(b);
}

// The accept of a refiled order's first request moves against the POP of
// its copy, one cycle per run. The UNLINK that follows the accept removes
// the order from its list if it gets there first. Otherwise the copy's
// second request is sent and answered with stale-reject, and an INSERT of a
// new generation while that request is out is filed. The sweep must include
// runs where the POP reaches P5 while the UNLINK is on its way there.
static void test_unlink_against_pop() {
  const char* name = "unlink_against_pop";
  int unlinked = 0, in_flight = 0, popped_before = 0, broken = 0;
  for (int offset = 0; offset < 24; offset++) {
    Bench b(std::string(name) + "_" + std::to_string(offset));
    int l0a = 1 % L0_SLOTS, l0b = 2 % L0_SLOTS;
    b.latency = 1000000;
    b.add_time(h(5), 1, l0a, b.cur);
    b.push_due(l0a);
    b.run_until([&] { return b.sent.size() == 1; }, 300);
    int amend = b.raw_event(LOP_AMEND_FE, h(5), 1, l0b, 0);
    b.run_until([&] { return b.events[amend].executed; }, 100);
    b.push_due(l0b);
    b.run(offset);
    b.answer_now(h(5), true);
    b.run_until([&] { return !b.unlinks.empty(); }, 200);
    b.expect(b.unlinks.size() == 1 && b.unlinks[0] == std::make_pair(h(5), 1), "UNLINK after the accept");
    uint64_t unlink_at = b.unlink_cycles.empty() ? 0 : b.unlink_cycles[0];
    uint64_t pop_at = 0;
    for (size_t i = 0; i < b.pop_log.size(); i++)
      if (b.pop_log[i].first == h(5) && b.pop_log[i].second == l0b) pop_at = b.pop_cycles[i];

    int insert = -1;
    if (pop_at != 0 && pop_at < unlink_at) {
      if (pop_at + 5 > unlink_at) in_flight++;
      else popped_before++;
      b.run_until([&] { return b.sent.size() == 2; }, 200);
      b.expect(b.sent.size() == 2 && b.sent_count(h(5), 1) == 2, "second request of a popped copy sent");
      insert = b.raw_event(LOP_INSERT_FE, h(5), 2, -1, 0);
      b.run_until([&] { return b.events[insert].executed; }, 100);
      b.answer_now(h(5), false);
    } else {
      unlinked++;
      b.expect(b.nodes[h(5)].state == NODE_FREE, "refiled order removed from its list");
      b.run(40);
      insert = b.raw_event(LOP_INSERT_FE, h(5), 2, -1, 0);
      b.run_until([&] { return b.events[insert].executed; }, 100);
    }
    b.expect(b.events[insert].status == RES_OK, "INSERT filed");
    b.run_until([&] { return b.quiet(); }, 500);
    b.run(2);
    b.expect(b.cnt_stale == (int)b.sent.size() - 1, "only the second request is stale-rejected");
    b.finish();
    if (b.errors) {
      report(b);
      broken++;
    } else if (port_hash) {
      std::printf("HASH %s %016llx\n", b.name.c_str(), (unsigned long long)b.outputs_hash);
    }
  }
  std::printf("  %s: %d runs unlinked, %d popped in flight, %d popped before\n", name, unlinked,
              in_flight, popped_before);
  if (unlinked == 0 || in_flight == 0 || popped_before == 0) {
    std::printf("FAIL %s (the sweep missed a case)\n", name);
    failed++;
  } else if (broken == 0) {
    std::printf("PASS %s\n", name);
    passed++;
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::printf("emitter unit test, NODE_AW=%d WIN_BITS=%d\n", TB_NODE_AW, TB_WIN_BITS);
  test_drain_order();
  test_first_latency();
  test_drain_rate("drain_rate", false);
  test_drain_rate("drain_rate_grant_one_in_two", true);
  for (uint64_t s = 1; s <= 3; s++) test_mismatch(s);
  test_kills();
  test_reuse_lookup();
  test_protocol();
  for (uint64_t s = 1; s <= 2; s++) test_tag_reuse(s);
  test_fault();
  test_fault_result();
  test_lookup_and_room();
  test_retire_day();
  test_retire_time();
  test_pool_return();
  test_stale_behind_event("stale_behind_amend", LOP_AMEND_FE);
  test_stale_behind_event("stale_behind_cancel", LOP_CANCEL_FE);
  test_stale_behind_event("stale_behind_fill", LOP_CANCEL_FE);
  test_stale_same_cycle();
  test_stale_then_event();
  test_stale_held_then_event(LOP_CANCEL_FE);
  test_stale_held_then_event(LOP_INSERT_FE);
  test_stale_no_event();
  test_committed_event("committed_cancel", LOP_CANCEL_FE);
  test_committed_event("committed_fill", LOP_CANCEL_FE);
  test_committed_event("committed_amend", LOP_AMEND_FE);
  test_reuse_drops_gone_copy();
  test_reuse_after_gone_copy_rose();
  test_unlink_against_pop();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
