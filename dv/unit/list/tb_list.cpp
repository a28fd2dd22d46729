#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_list_top.h"
#include "Vtb_list_top___024root.h"
#include "list_model.h"
#include "verilated.h"

#ifndef TB_NODE_AW
#define TB_NODE_AW 16
#define TB_L0_BITS 8
#define TB_L1_BITS 6
#define TB_L2_BITS 6
#define TB_L3_BITS 6
#define TB_POOL_BITS 6
#endif


static uint64_t mask(int bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }

template <typename T>
static uint64_t field(const T& value, int lsb, int width) {
  return (uint64_t(value) >> lsb) & mask(width);
}

template <std::size_t N>
static uint64_t field(const VlWide<N>& value, int lsb, int width) {
  uint64_t out = 0;
  for (int i = 0; i < width; i++) out |= uint64_t((value[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
  return out;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : p(TB_NODE_AW, TB_L0_BITS, TB_L1_BITS, TB_L2_BITS, TB_L3_BITS, TB_POOL_BITS),
        top(new Vtb_list_top(context)),
        model(new ListModel(p)),
        arb(p) {}

  ListParams p;
  std::unique_ptr<Vtb_list_top> top;
  std::unique_ptr<ListModel> model;
  ArbModel arb;
  uint64_t cycle = 0;
  ArbRequest req;
  std::deque<Expect> pending;
  std::function<void(const Expect&)> on_result;
  std::function<void(int, const Expect&)> on_grant;

  // test bookkeeping
  std::string test;
  int test_failures = 0;
  int printed = 0;
  uint64_t corrected_pulses = 0, uncorrectable_pulses = 0;

  // audit unit: drives the audit port in audit mode
  bool audit_mode = false;
  bool scrub_en = false, rebuild_req = false, snap_begin = false, snap_end = false;
  uint32_t scrub_interval = 0;
  uint64_t scrub_list_pulses = 0, scrub_mismatch_pulses = 0;
  std::deque<std::string> history;
  uint64_t ops_issued = 0;
  uint64_t trace_from = 0;
  uint64_t status_count[16][8] = {};
  std::map<uint64_t, int> seen_status;

  void fail(const std::string& what) {
    test_failures++;
    if (printed++ >= 10) return;
    std::printf("  case %s @%llu: %s\n", test.c_str(), (unsigned long long)cycle, what.c_str());
    if (printed <= 3)
      for (const auto& h : history) std::printf("    %s\n", h.c_str());
  }

  void reset() {
    top->clk = 0;
    top->rst_n = 0;
    clear_requests();
    drive();
    for (int i = 0; i < 4; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->clk = 0;
    top->rst_n = 1;
    top->eval();
  }

  void clear_requests() {
    for (int s = 0; s < 4; s++) req.valid[s] = false;
  }

  void drive() {
    const Op& fe = req.op[SRC_FE];
    top->fe_op_valid = req.valid[SRC_FE];
    top->fe_op_code = fe.code;
    top->fe_op_node = fe.node;
    top->fe_op_gen = fe.gen;
    top->fe_op_list = fe.list;
    top->fe_op_class = fe.cls;
    top->fe_op_key = fe.key;
    top->fe_op_pair = fe.pair;
    top->fe_op_amend = fe.amend;
    top->fe_urgent = req.urgent;
    top->fe_near_full = req.near_full;
    const Op& te = req.op[SRC_TE];
    top->te_op_valid = req.valid[SRC_TE];
    top->te_op_code = te.code;
    top->te_op_node = te.node;
    top->te_op_list = te.list;
    top->te_op_chain = te.chain;
    top->te_op_first = te.first;
    top->te_op_chk = te.chk;
    top->te_op_chk_lo = te.chk_lo;
    top->te_op_chk_hi = te.chk_hi;
    const Op& em = req.op[SRC_EM];
    top->em_op_valid = req.valid[SRC_EM];
    top->em_op_code = em.code;
    top->em_op_node = em.node;
    top->em_op_gen = em.gen;
    top->em_op_list = em.list;
    top->em_op_chain = em.chain;
    top->em_op_first = em.first;
    const Op& au = req.op[SRC_AU];
    top->au_op_valid = req.valid[SRC_AU];
    top->au_op_code = au.code;
    top->au_op_node = au.node;
    top->au_op_list = au.list;
    top->au_hold = req.hold;
    top->au_sel = audit_mode;
    top->rg_scrub_en = scrub_en;
    top->rg_scrub_interval = scrub_interval;
    top->rg_rebuild_req = rebuild_req;
    top->fe_snap_begin = snap_begin;
    top->fe_snap_end = snap_end;
    top->te_st_fns_req = 0;
    top->te_st_fns_level = 0;
    top->te_st_fns_start = 0;
  }

  void expect_eq(const char* field, uint64_t seen, uint64_t want, const Expect& x) {
    if (seen == want) return;
    char text[256];
    std::snprintf(text, sizeof text, "%s [%s issued @%llu, node used %x]: expected %llx, seen %llx", field,
                  op_text(x.op).c_str(), (unsigned long long)x.issue, x.node_used, (unsigned long long)want,
                  (unsigned long long)seen);
    fail(text);
  }

  void check_results() {
    bool have = !pending.empty() && pending.front().issue + 5 == cycle;
    if (!pending.empty() && pending.front().issue + 5 < cycle) {
      fail("result never arrived for " + op_text(pending.front().op));
      pending.pop_front();
      have = !pending.empty() && pending.front().issue + 5 == cycle;
    }
    if (!have) {
      if (top->le_res_valid) fail("result with no op at P5");
      if (top->le_corrected || top->le_uncorrectable) fail("ECC flag with no op at P5");
      if (top->le_due_push) fail("due push with no op at P5");
      if (top->le_kill_valid) fail("kill with no op at P5");
      return;
    }
    Expect x = pending.front();
    pending.pop_front();
    status_count[x.op.code & 15][x.status & 7]++;
    seen_status[x.issue] = top->le_res_valid ? int(top->le_res_status) : -1;
    if (!top->le_res_valid) {
      fail("no result at P5 for " + op_text(x.op));
    } else {
      expect_eq("le_res_src", top->le_res_src, x.op.src, x);
      expect_eq("le_res_code", top->le_res_code, x.op.code, x);
      expect_eq("le_res_status", top->le_res_status, x.status, x);
      if (top->le_res_status == x.status) {
        if (x.has_node) {
          expect_eq("le_res_node", top->le_res_node, x.node, x);
          expect_eq("le_res_gen", top->le_res_gen, x.gen, x);
          expect_eq("le_res_class", top->le_res_class, x.cls, x);
          expect_eq("le_res_key", top->le_res_key, x.key, x);
        }
        if (x.has_list) expect_eq("le_res_list", top->le_res_list, x.list, x);
        if (x.scrub && (x.status == RES_OK || x.status == RES_MISMATCH)) {
          expect_eq("le_res_last", top->le_res_last, x.last, x);
          expect_eq("le_res_mark", top->le_res_mark, x.mark, x);
        }
        if (x.has_count) expect_eq("le_res_count", top->le_res_count, x.count, x);
        if (x.has_head) expect_eq("le_res_head", top->le_res_head, x.head, x);
      }
    }
    // ECC flags come with the result of the op that used the word.
    expect_eq("le_corrected", top->le_corrected, x.corrected, x);
    expect_eq("le_uncorrectable", top->le_uncorrectable, x.status == RES_FAULT, x);
    expect_eq("le_due_push", top->le_due_push, x.push, x);
    if (x.push && top->le_due_push) expect_eq("le_due_list", top->le_due_list, x.push_list, x);
    expect_eq("le_kill_valid", top->le_kill_valid, x.kill, x);
    if (x.kill && top->le_kill_valid) {
      expect_eq("le_kill_node", top->le_kill_node, x.kill_node, x);
      expect_eq("le_kill_gen", top->le_kill_gen, x.kill_gen, x);
      expect_eq("le_kill_amend", top->le_kill_amend, x.kill_amend, x);
    }
    if (x.query) {
      if (!top->le_q_valid) {
        fail("no emitter lookup for " + op_text(x.op));
      } else {
        expect_eq("le_q_node", top->le_q_node, x.q_node, x);
        expect_eq("le_q_any_gen", top->le_q_any_gen, x.q_any, x);
        if (!x.q_any) expect_eq("le_q_gen", top->le_q_gen, x.q_gen, x);
      }
    }
    if (on_result) on_result(x);
  }

  // One clock: requests, emitter answer, grant, results, model issue, edge.
  int step() {
    drive();
    top->clk = 0;
    top->em_q_live = 0;
    top->eval();

    // In audit mode the audit unit's request stands in for the bench's.
    if (audit_mode) {
      req.valid[SRC_AU] = top->au_q_valid;
      Op& au = req.op[SRC_AU];
      au = Op();
      au.src = SRC_AU;
      au.code = top->au_q_code;
      au.node = top->au_q_node;
      au.list = top->au_q_list;
      au.cls = top->au_q_step;
      au.scrub_prev = top->au_q_prev;
      au.scrub_prev_valid = top->au_q_prev_valid;
      req.hold = top->au_q_hold;
      req.au_guard = top->au_q_guard;
    } else {
      req.au_guard = false;
    }

    // The lookup answer for the op at P5 was fixed when the model ran it.
    if (top->le_q_valid) {
      bool answer;
      if (!pending.empty() && pending.front().issue + 5 == cycle && pending.front().query)
        answer = pending.front().live;
      else
        answer = model->emitter_live(top->le_q_node, top->le_q_gen, top->le_q_any_gen);
      top->em_q_live = answer;
      top->eval();
    }

    req.casc_valid = register_valid(CO_CASC);
    req.casc_count = register_entry(CO_CASC).count;

    int grants = top->le_fe_grant + top->le_te_grant + top->le_em_grant + top->le_au_grant;
    int grant = -1;
    if (top->le_fe_grant) grant = SRC_FE;
    if (top->le_te_grant) grant = SRC_TE;
    if (top->le_em_grant) grant = SRC_EM;
    if (top->le_au_grant) grant = SRC_AU;
    if (grants > 1) fail("more than one grant");
    if (grant >= 0 && !req.valid[grant]) fail(std::string("grant to idle requestor ") + src_name(grant));
    std::string arb_error = arb.check(cycle, req, grant);
    if (trace_from && cycle >= trace_from && cycle < trace_from + 40) {
      std::string valid;
      for (int s = 0; s < 4; s++)
        if (req.valid[s]) valid += " " + op_text(req.op[s]) + (s == SRC_TE && req.op[s].first ? " first" : "") +
                                   (s == SRC_EM && req.op[s].first ? " first" : "") + ";";
      std::printf("  trace @%llu u%d n%d casc %d/%u grant %s:%s\n", (unsigned long long)cycle, req.urgent,
                  req.near_full, register_valid(CO_CASC), req.casc_count, grant < 0 ? "none" : src_name(grant),
                  valid.c_str());
    }
    if (!arb_error.empty()) fail("arbiter: " + arb_error);

    if (top->le_iss_valid != (grant >= 0)) fail("le_iss_valid differs from the grant");
    if (grant >= 0 && top->le_iss_valid) {
      if (top->le_iss_src != grant) fail("le_iss_src differs from the grant");
      if (top->le_iss_code != req.op[grant].code) fail("le_iss_code differs from the granted op");
    }

    check_results();
    if (top->au_cnt_scrub_list) scrub_list_pulses++;
    if (top->au_cnt_scrub_mismatch) scrub_mismatch_pulses++;
    if (top->le_corrected) corrected_pulses++;
    if (top->le_uncorrectable) uncorrectable_pulses++;

    if (grant >= 0 && req.valid[grant]) {
      Expect x = model->execute(req.op[grant], cycle);
      for (const auto& e : model->self_errors) fail(e);
      model->self_errors.clear();
      arb.note_issue(cycle, x);
      pending.push_back(x);
      ops_issued++;
      char text[200];
      std::snprintf(text, sizeof text, "@%llu %s -> %s%s", (unsigned long long)cycle, op_text(x.op).c_str(),
                    res_name(x.status), x.op.chain ? (" (node " + std::to_string(x.node_used) + ")").c_str() : "");
      history.push_back(text);
      if (history.size() > 10) history.pop_front();
      if (on_grant) on_grant(grant, x);
    }

    top->clk = 1;
    top->eval();
    cycle++;
    return grant;
  }

  // directed issue: the op alone, held until granted
  uint64_t issue(const Op& op) {
    clear_requests();
    req.valid[op.src] = true;
    req.op[op.src] = op;
    for (int wait = 0; wait < 64; wait++) {
      uint64_t now = cycle;
      if (step() == op.src) {
        req.valid[op.src] = false;
        return now;
      }
    }
    fail("watchdog: " + op_text(op) + " never granted");
    req.valid[op.src] = false;
    return ~0ull;
  }

  // Present an op that must not be granted, then withdraw it.
  void offer(const Op& op, int cycles, const char* why) {
    clear_requests();
    req.valid[op.src] = true;
    req.op[op.src] = op;
    for (int i = 0; i < cycles; i++) {
      if (step() == op.src) {
        fail(op_text(op) + " granted while " + why);
        break;
      }
    }
    req.valid[op.src] = false;
  }

  uint64_t issue_amend(const Op& unlink, const Op& link) {
    uint64_t at = issue(unlink);
    clear_requests();
    req.valid[SRC_FE] = true;
    req.op[SRC_FE] = link;
    if (step() != SRC_FE) {
      fail("LINK half of an amend not granted in the next cycle");
      issue(link);
    }
    req.valid[SRC_FE] = false;
    return at;
  }

  void idle(int cycles) {
    clear_requests();
    for (int i = 0; i < cycles; i++) step();
  }

  void drain() {
    clear_requests();
    for (int i = 0; i < 64 && !pending.empty(); i++) step();
    step();
    step();
  }

  // RAM contents through the public arrays
  template <typename M>
  static uint64_t get(M& m, uint32_t i) {
    return uint64_t(m[i]);
  }
  template <typename M>
  static void flip(M& m, uint32_t i, uint64_t bits) {
    m[i] = m[i] ^ bits;
  }
  uint64_t ram(int kind, uint32_t i) {
    auto* r = top->rootp;
    switch (kind) {
      case WORD_NEXT: return get(r->tb_list_top__DOT__u_node_store__DOT__u_next_ram__DOT__mem, i);
      case WORD_PREV: return get(r->tb_list_top__DOT__u_node_store__DOT__u_prev_ram__DOT__mem, i);
      case WORD_INFO: return get(r->tb_list_top__DOT__u_node_store__DOT__u_info_ram__DOT__mem, i);
      default: return get(r->tb_list_top__DOT__u_slot_table__DOT__u_ram__DOT__mem, i);
    }
  }
  void corrupt(int kind, uint32_t i, uint64_t bits) {
    auto* r = top->rootp;
    switch (kind) {
      case WORD_NEXT: flip(r->tb_list_top__DOT__u_node_store__DOT__u_next_ram__DOT__mem, i, bits); break;
      case WORD_PREV: flip(r->tb_list_top__DOT__u_node_store__DOT__u_prev_ram__DOT__mem, i, bits); break;
      case WORD_INFO: flip(r->tb_list_top__DOT__u_node_store__DOT__u_info_ram__DOT__mem, i, bits); break;
      default: flip(r->tb_list_top__DOT__u_slot_table__DOT__u_ram__DOT__mem, i, bits); break;
    }
    model->inject(kind, i, bits);
  }
  int code_width(int kind) const {
    return kind == WORD_INFO ? p.info_code_w : kind == WORD_ENTRY ? p.entry_code_w : p.ptr_code_w;
  }

  Entry decode_entry(uint64_t word) const {
    Entry e;
    e.head = word & mask(p.node_aw);
    e.tail = (word >> p.node_aw) & mask(p.node_aw);
    e.count = (word >> (2 * p.node_aw)) & mask(p.count_w);
    e.pol = (word >> (2 * p.node_aw + p.count_w)) & 1;
    return e;
  }

  bool register_valid(int reg) const { return (uint64_t(top->st_co_valid) >> reg) & 1; }
  unsigned register_list(int reg) const { return unsigned(field(top->st_co_list, reg * p.list_w, p.list_w)); }
  Entry register_entry(int reg) const { return decode_entry(field(top->st_co_entry, reg * p.entry_w, p.entry_w)); }

  // entry of a list as the block holds it, register or RAM
  Entry dut_entry(unsigned list) {
    for (int reg = 0; reg < 2; reg++)
      if (register_valid(reg) && register_list(reg) == list) return register_entry(reg);
    return decode_entry((ram(WORD_ENTRY, list) ^ model->flip_of(WORD_ENTRY, list)) & mask(p.entry_w));
  }

  Info dut_info(uint32_t n) {
    uint64_t word = ram(WORD_INFO, n) & mask(p.info_w);
    word ^= model->flip_of(WORD_INFO, n) & mask(p.info_w);
    Info seen;
    seen.state = word & 3;
    seen.list = (word >> 2) & mask(p.list_w);
    seen.gen = (word >> (2 + p.list_w)) & 0xff;
    seen.cls = (word >> (10 + p.list_w)) & 3;
    seen.key = (word >> (12 + p.list_w)) & mask(p.key_w);
    seen.mark = (word >> (12 + p.list_w + p.key_w)) & 1;
    return seen;
  }

  void compare_entry(const char* what, unsigned list, const Entry& seen, const Entry& want) {
    char text[200];
    bool bad = seen.count != want.count || (want.count > 0 && (seen.head != want.head || seen.tail != want.tail)) ||
               seen.pol != want.pol;
    if (!bad) return;
    std::snprintf(text, sizeof text,
                  "%s list %u: expected head %x tail %x count %u polarity %d, seen head %x tail %x count %u polarity %d",
                  what, list, want.head, want.tail, want.count, want.pol, seen.head, seen.tail, seen.count, seen.pol);
    fail(text);
  }

  // Final contents: every info word, the pointers that are meaningful, every
  // entry not checked out and both registers.
  void check_memory(const std::vector<uint32_t>& nodes, const std::vector<uint32_t>& lists) {
    char text[320];
    for (uint32_t n : nodes) {
      Info seen = dut_info(n);
      const Info& want = model->info[n];
      bool bad = seen.state != want.state;
      if (want.state != NODE_FREE)
        bad |= seen.list != want.list || seen.gen != want.gen || seen.cls != want.cls || seen.key != want.key;
      if (want.state == NODE_LINKED) bad |= seen.mark != want.mark;
      if (bad) {
        std::snprintf(text, sizeof text,
                      "info of node %x: expected state %u list %u gen %x class %u key %x mark %d, seen state %u "
                      "list %u gen %x class %u key %x mark %d",
                      n, want.state, want.list, want.gen, want.cls, want.key, want.mark, seen.state, seen.list,
                      seen.gen, seen.cls, seen.key, seen.mark);
        fail(text);
      }
      if (want.state != NODE_LINKED) continue;
      const Entry& e = model->list_entry(want.list);
      if (e.tail != n) {
        uint64_t seen_next = (ram(WORD_NEXT, n) ^ model->flip_of(WORD_NEXT, n)) & mask(p.node_aw);
        if (seen_next != model->next[n]) {
          std::snprintf(text, sizeof text, "next of node %x: expected %x, seen %llx", n, model->next[n],
                        (unsigned long long)seen_next);
          fail(text);
        }
      }
      if (e.head != n) {
        uint64_t seen_prev = (ram(WORD_PREV, n) ^ model->flip_of(WORD_PREV, n)) & mask(p.node_aw);
        if (seen_prev != model->prev[n]) {
          std::snprintf(text, sizeof text, "prev of node %x: expected %x, seen %llx", n, model->prev[n],
                        (unsigned long long)seen_prev);
          fail(text);
        }
      }
    }
    for (uint32_t l : lists) {
      if (model->checked_out(l)) continue;
      uint64_t word = (ram(WORD_ENTRY, l) ^ model->flip_of(WORD_ENTRY, l)) & mask(p.entry_w);
      compare_entry("entry of", l, decode_entry(word), model->entry[l]);
    }
    uint64_t co_valid = top->st_co_valid;
    for (int r = 0; r < 2; r++) {
      const auto& reg = model->co[r];
      if (((co_valid >> r) & 1) != reg.valid) {
        std::snprintf(text, sizeof text, "st_co_valid[%d]: expected %d", r, reg.valid);
        fail(text);
        continue;
      }
      if (!reg.valid) continue;
      uint64_t list = field(top->st_co_list, r * p.list_w, p.list_w);
      if (list != reg.list) {
        std::snprintf(text, sizeof text, "st_co_list[%d]: expected %u, seen %llu", r, reg.list,
                      (unsigned long long)list);
        fail(text);
      }
      uint64_t word = field(top->st_co_entry, r * p.entry_w, p.entry_w);
      compare_entry("register", reg.list, decode_entry(word), reg.e);
    }
  }

  std::vector<uint32_t> all_lists() const {
    std::vector<uint32_t> v;
    for (int l = 0; l < p.list_count; l++) v.push_back(l);
    return v;
  }

  // Reset with the audit unit in charge: its own clear pass, then the walk
  // from list 0.
  void reset_audit() {
    model.reset(new ListModel(p));
    arb.reset();
    pending.clear();
    audit_mode = true;
    scrub_en = rebuild_req = snap_begin = snap_end = false;
    clear_requests();
    reset();
    int guard = 0;
    while (!top->au_init_done && guard++ < 4 * (p.nodes + p.list_count) + 100) step();
    if (!top->au_init_done) fail("audit unit never reported INIT_DONE");
    model->walk = Walk();
    model->walk.active = true;
    scrub_list_pulses = scrub_mismatch_pulses = 0;
  }

  // every node and list cleared by the audit requestor under au_hold
  void initialize() {
    clear_requests();
    req.hold = true;
    int count = p.nodes > p.list_count ? p.nodes : p.list_count;
    req.valid[SRC_AU] = true;
    int i = 0;
    for (int guard = 0; i < count && guard < 4 * count + 100; guard++) {
      Op op;
      op.src = SRC_AU;
      op.code = LOP_CLEAR;
      op.node = i % p.nodes;
      op.list = i % p.list_count;
      req.op[SRC_AU] = op;
      if (step() == SRC_AU) i++;
    }
    if (i < count) fail("initialization CLEARs not granted");
    req.valid[SRC_AU] = false;
    req.hold = false;
    drain();
  }
};

// Result and list checks stated by a test, independent of the model
static void expect_status(Bench& b, uint64_t at, int want, const char* what) {
  auto it = b.seen_status.find(at);
  char text[160];
  if (it == b.seen_status.end()) {
    std::snprintf(text, sizeof text, "%s issued @%llu: no result seen", what, (unsigned long long)at);
    b.fail(text);
  } else if (it->second != want) {
    std::snprintf(text, sizeof text, "%s issued @%llu: expected %s, seen %s", what, (unsigned long long)at,
                  res_name(want), it->second < 0 ? "none" : res_name(it->second));
    b.fail(text);
  }
}

// Issue op exactly d cycles after an earlier grant
static uint64_t issue_at(Bench& b, uint64_t from, int d, const Op& op) {
  while (b.cycle < from + d) b.idle(1);
  uint64_t at = b.issue(op);
  if (at != from + d) {
    char text[160];
    std::snprintf(text, sizeof text, "%s granted at distance %lld, wanted %d", op_text(op).c_str(),
                  (long long)(at - from), d);
    b.fail(text);
  }
  return at;
}

// The list walked from both ends through the RAM, every member LINKED in it
static void expect_list(Bench& b, unsigned list, const std::vector<uint32_t>& want) {
  const ListParams& p = b.p;
  Entry e = b.dut_entry(list);
  char text[200];
  std::string members;
  for (uint32_t n : want) members += " " + std::to_string(n);
  if (e.count != want.size() || (!want.empty() && (e.head != want.front() || e.tail != want.back()))) {
    std::snprintf(text, sizeof text, "list %u: expected [%s ], seen head %x tail %x count %u", list, members.c_str(),
                  e.head, e.tail, e.count);
    b.fail(text);
    return;
  }
  if (want.empty() && (e.head != 0 || e.tail != 0)) {
    std::snprintf(text, sizeof text, "list %u: empty entry not all zero (head %x tail %x)", list, e.head, e.tail);
    b.fail(text);
  }
  for (size_t i = 0; i < want.size(); i++) {
    uint32_t n = want[i];
    Info info = b.dut_info(n);
    if (info.state != NODE_LINKED || info.list != list) {
      std::snprintf(text, sizeof text, "list %u: node %x has state %u list %u", list, n, info.state, info.list);
      b.fail(text);
    }
    if (i + 1 < want.size()) {
      uint64_t next = (b.ram(WORD_NEXT, n) ^ b.model->flip_of(WORD_NEXT, n)) & mask(p.node_aw);
      uint64_t prev = (b.ram(WORD_PREV, want[i + 1]) ^ b.model->flip_of(WORD_PREV, want[i + 1])) & mask(p.node_aw);
      if (next != want[i + 1] || prev != n) {
        std::snprintf(text, sizeof text, "list %u: %x.next = %llx and %x.prev = %llx, expected %x and %x", list, n,
                      (unsigned long long)next, want[i + 1], (unsigned long long)prev, want[i + 1], n);
        b.fail(text);
      }
    }
  }
}

// Tests pass or fail as a whole; a failed check inside prints its case.
struct Tally {
  int passed = 0, failed = 0;
  void close(Bench& b, const std::string& name, const std::string& note = "") {
    if (b.test_failures == 0) {
      passed++;
      std::printf("PASS %s%s\n", name.c_str(), note.c_str());
    } else {
      failed++;
      std::printf("FAIL %s: %d failed checks%s\n", name.c_str(), b.test_failures, note.c_str());
    }
    std::fflush(stdout);
  }
  void open(Bench& b, const std::string& name) {
    b.test = name;
    b.test_failures = 0;
    b.printed = 0;
    b.history.clear();
    b.seen_status.clear();
  }
};

// Fixed nodes and lists of the directed tests
struct Roles {
  uint32_t s[3], f, bnode[3], reserved;
  unsigned a0, a1, dest, blist, rlist;
  explicit Roles(const ListParams& p) {
    s[0] = 1;
    s[1] = p.nodes / 2;
    s[2] = p.nodes - 2;
    f = p.nodes / 4;
    bnode[0] = p.nodes / 4 + 1;
    bnode[1] = p.nodes / 2 - 1;
    bnode[2] = 3;
    reserved = p.nodes - 1;
    a0 = p.l0_slots - 1;
    a1 = p.l2_base - 1;
    dest = 0;
    blist = p.l1_base;
    rlist = p.list_count - 1;
  }
  std::vector<uint32_t> nodes() const { return {s[0], s[1], s[2], f, bnode[0], bnode[1], bnode[2], reserved}; }
  std::vector<uint32_t> lists() const { return {a0, a1, dest, blist, rlist}; }
};

// A cascade CHECKIN always carries its own list as the range to check.
static Op make(int src, int code, uint32_t node = 0, uint32_t gen = 0, uint32_t list = 0) {
  Op op;
  op.src = src;
  op.code = code;
  op.node = node;
  op.gen = gen;
  op.list = list;
  if (src == SRC_TE && code == LOP_CHECKIN) {
    op.chk = true;
    op.chk_lo = op.chk_hi = list;
  }
  return op;
}

static uint32_t key_for(const ListParams& p, unsigned list, unsigned salt) {
  int level = p.level_of(list);
  unsigned index = list - p.level_base(level < 4 ? level : 0);
  if (level == 1) return p.compose_key(0, index, salt & (p.l2_slots - 1), 0, salt);
  if (level == 2) return p.compose_key(salt & (p.l0_slots - 1), 0, index, 0, salt);
  return p.compose_key(salt & (p.l0_slots - 1), salt & (p.l1_slots - 1), 0, 0, salt);
}

// Both registers back to the RAM. A cascade register that still holds nodes
// is refused a CHECKIN, so we clear its list instead.
static void checkin_all(Bench& b) {
  b.drain();
  const auto& co = b.model->co;
  if (co[CO_EMIT].valid) b.issue(make(SRC_EM, LOP_CHECKIN, 0, 0, co[CO_EMIT].list));
  if (co[CO_CASC].valid && co[CO_CASC].e.count == 0) b.issue(make(SRC_TE, LOP_CHECKIN, 0, 0, co[CO_CASC].list));
  if (co[CO_CASC].valid) b.issue(make(SRC_AU, LOP_CLEAR, b.p.nodes - 1, 0, co[CO_CASC].list));
  b.drain();
}

// Return the bench to an all-clear state: registers back, every touched node
// and list cleared.
static void cleanup(Bench& b, const Roles& r) {
  checkin_all(b);
  auto nodes = r.nodes();
  auto lists = r.lists();
  size_t count = nodes.size() > lists.size() ? nodes.size() : lists.size();
  for (size_t i = 0; i < count; i++)
    b.issue(make(SRC_AU, LOP_CLEAR, nodes[i % nodes.size()], 0, lists[i % lists.size()]));
  b.drain();
  b.model->live.clear();
}

static const int kPairOps[8] = {LOP_LINK, LOP_UNLINK, LOP_POP, LOP_MOVE, LOP_CHECKOUT, LOP_CHECKIN, LOP_TICK, LOP_CLOSE};

struct PairCase {
  int x, y, vx, vy, k, d, fill;
  bool co_start;
};

struct PairContext {
  unsigned list_a, list_b, tick_list;
  int owner;
  bool pop_move;
  std::vector<uint32_t> members, bmembers;
  std::map<uint32_t, uint32_t> gens;
};

static int variants(int code, bool second, int x, bool move_pair) {
  switch (code) {
    case LOP_LINK: return second ? (move_pair ? 3 : 2) : (move_pair ? 2 : 1);
    case LOP_UNLINK: return 7;
    case LOP_POP:
    case LOP_MOVE: return second && x == code ? 3 : 2;
    default: return 1;
  }
}

// Build the op of one pair member, or report that the variant does not apply.
static bool pair_op(Bench& b, const Roles& r, PairContext& c, int code, int v, bool second, uint32_t other,
                    Op* out, Op* amend_link) {
  const ListParams& p = b.p;
  auto& m = (code == LOP_MOVE && c.pop_move) ? c.bmembers : c.members;
  int k = int(m.size());
  Op op;
  switch (code) {
    case LOP_LINK:
      if (v == 1 && !second) v = 2;
      if (v == 0 || v == 2) {
        unsigned list = v == 0 ? c.list_a : r.dest;
        op = make(SRC_FE, LOP_LINK, r.f, 0x40, list);
        op.key = key_for(p, list, 5);
        op.cls = 1;
      } else {
        op = make(SRC_FE, LOP_LINK, other, 0x41, c.list_a);
        op.key = key_for(p, c.list_a, 6);
        op.cls = 2;
      }
      c.gens[op.node] = op.gen;
      break;
    case LOP_UNLINK: {
      uint32_t node;
      if (v == 3) {
        if (!second) return false;
        node = other;
      } else {
        int pick = (v == 1) ? 1 : (v == 2 || v == 6) ? k - 1 : 0;
        if (k == 0 || pick >= k || (v == 1 && k < 2)) return false;
        node = m[pick];
      }
      uint32_t gen = c.gens.count(node) ? c.gens[node] : 0;
      if (v == 4) gen ^= 0x80;
      op = make(SRC_FE, LOP_UNLINK, node, gen);
      if (v >= 5) {
        op.pair = true;
        *amend_link = make(SRC_FE, LOP_LINK, node, gen, c.list_a);
        amend_link->amend = true;
        amend_link->key = key_for(p, c.list_a, 9);
        amend_link->cls = 2;
      }
      break;
    }
    case LOP_POP:
    case LOP_MOVE: {
      int src = code == LOP_POP ? SRC_EM : SRC_TE;
      unsigned list = code == LOP_MOVE && c.pop_move ? c.list_b : c.list_a;
      if (v == 2) {
        op = make(src, code, 0, 0, list);
        op.chain = true;
      } else {
        if (v >= k) return false;
        op = make(src, code, m[v], 0, list);
      }
      break;
    }
    case LOP_CHECKOUT:
    case LOP_CHECKIN:
      op = make(c.owner, code, 0, 0, c.list_a);
      break;
    case LOP_TICK:
      op = make(SRC_TE, LOP_TICK, 0, 0, c.tick_list);
      break;
    case LOP_CLOSE:
      op = make(SRC_FE, LOP_CLOSE, 0, 0, c.list_a);
      break;
  }
  *out = op;
  return true;
}

static uint64_t issue_pair_op(Bench& b, const Op& op, const Op& amend_link, uint32_t* node_used) {
  const auto& casc = b.model->co[CO_CASC];
  if (op.src == SRC_TE && op.code == LOP_CHECKIN && casc.valid && casc.e.count > 0) {
    b.offer(op, 24, "the cascade register holds nodes");
    *node_used = op.node;
    return ~0ull;
  }
  uint64_t at = op.pair ? b.issue_amend(op, amend_link) : b.issue(op);
  *node_used = b.pending.empty() ? op.node : b.pending.back().node_used;
  if (op.pair && b.pending.size() >= 2) *node_used = b.pending[b.pending.size() - 2].node_used;
  return at;
}

static bool run_pair(Bench& b, const Roles& r, const PairCase& pc, int* distance) {
  const ListParams& p = b.p;
  bool move_pair = pc.x == LOP_MOVE || pc.y == LOP_MOVE;
  bool pop_pair = pc.x == LOP_POP || pc.y == LOP_POP;
  PairContext c;
  c.pop_move = move_pair && pop_pair;
  c.list_a = move_pair && !pop_pair ? r.a1 : r.a0;
  c.list_b = r.blist;
  c.owner = c.list_a == r.a1 ? SRC_TE : SRC_EM;
  c.tick_list = c.list_a == r.a1 ? r.dest : c.list_a;

  // setup lists and registers
  for (int i = 0; i < pc.k; i++) {
    Op link = make(SRC_FE, LOP_LINK, r.s[i], 0x10 + i, c.list_a);
    link.key = key_for(p, c.list_a, i);
    link.cls = i % 3;
    b.issue(link);
    c.members.push_back(r.s[i]);
    c.gens[r.s[i]] = link.gen;
    if (c.pop_move) {
      Op blink = make(SRC_FE, LOP_LINK, r.bnode[i], 0x20 + i, c.list_b);
      blink.key = key_for(p, c.list_b, i);
      b.issue(blink);
      c.bmembers.push_back(r.bnode[i]);
      c.gens[r.bnode[i]] = blink.gen;
    }
  }
  if (pc.co_start) b.issue(make(c.owner, LOP_CHECKOUT, 0, 0, c.list_a));
  if (c.pop_move) {
    b.issue(make(SRC_EM, LOP_CHECKOUT, 0, 0, c.list_a));
    b.issue(make(SRC_TE, LOP_CHECKOUT, 0, 0, c.list_b));
  }
  b.drain();

  Op ox, oy, lx, ly;
  if (!pair_op(b, r, c, pc.x, pc.vx, false, 0, &ox, &lx)) return false;
  uint32_t x_node = 0, y_node = 0;
  uint64_t at_x = issue_pair_op(b, ox, lx, &x_node);
  if (!pair_op(b, r, c, pc.y, pc.vy, true, x_node, &oy, &ly)) {
    b.drain();
    return false;
  }
  if (oy.chain && pc.d < 2) {
    b.drain();
    return false;
  }
  int gap = pc.d - 1 - (ox.pair ? 1 : 0);
  for (int i = 0; i < gap; i++) {
    if (pc.fill) b.issue(make(SRC_AU, LOP_CLEAR, r.reserved, 0, r.rlist));
    else b.idle(1);
  }
  uint64_t at_y = issue_pair_op(b, oy, ly, &y_node);
  *distance = at_y == ~0ull ? 0 : int(at_y - at_x);
  b.drain();
  b.check_memory(r.nodes(), r.lists());
  return true;
}

static bool co_start_choices(int x, int y, std::vector<bool>* out) {
  auto plain = [](int op) { return op == LOP_LINK || op == LOP_UNLINK || op == LOP_TICK || op == LOP_CLOSE; };
  if (x == LOP_CHECKOUT && y == LOP_CHECKOUT) return false;
  if (x == LOP_CHECKIN && (y == LOP_POP || y == LOP_MOVE || y == LOP_CHECKIN)) return false;
  if ((x == LOP_POP || x == LOP_MOVE) && y == LOP_CHECKOUT) return false;
  bool pop_move = (x == LOP_POP && y == LOP_MOVE) || (x == LOP_MOVE && y == LOP_POP);
  bool move_pop_co = (x == LOP_POP || x == LOP_MOVE || y == LOP_POP || y == LOP_MOVE) &&
                     (x == LOP_MOVE || y == LOP_MOVE) && (x == LOP_POP || y == LOP_POP);
  if (move_pop_co && !pop_move) return false;
  if (pop_move) {
    *out = {false};
    return true;
  }
  if (x == LOP_POP || x == LOP_MOVE || x == LOP_CHECKIN) *out = {true};
  else if (x == LOP_CHECKOUT) *out = {false};
  else if (y == LOP_POP || y == LOP_MOVE || y == LOP_CHECKIN) *out = {true};
  else if (y == LOP_CHECKOUT) *out = {false};
  else if (plain(x) && plain(y)) *out = {false, true};
  return true;
}

static void test_pairs(Bench& b, Tally& t, bool light) {
  Roles r(b.p);
  for (int xi = 0; xi < 8; xi++) {
    for (int yi = 0; yi < 8; yi++) {
      int x = kPairOps[xi], y = kPairOps[yi];
      std::string name = std::string("pair_") + op_name(x) + "_" + op_name(y);
      t.open(b, name);
      std::vector<bool> cos;
      if (!co_start_choices(x, y, &cos)) {
        std::printf("SKIP %s: not a legal order on one list\n", name.c_str());
        continue;
      }
      bool move_pair = x == LOP_MOVE || y == LOP_MOVE;
      int nx = variants(x, false, x, move_pair), ny = variants(y, true, x, move_pair);
      int scenarios = 0, fill = 0;
      bool seen_distance[9] = {};
      for (bool co : cos)
        for (int vx = 0; vx < nx; vx++)
          for (int vy = 0; vy < ny; vy++)
            for (int k = 0; k <= 3; k++)
              for (int d = 1; d <= 7; d++) {
                if (light && (d % 2 == 0) && k != 2) continue;
                PairCase pc{x, y, vx, vy, k, d, (fill++) & 1, co};
                int dist = 0;
                int before = b.test_failures;
                bool ran = run_pair(b, r, pc, &dist);
                if (ran) {
                  scenarios++;
                  if (dist >= 1 && dist <= 8) seen_distance[dist] = true;
                }
                if (b.test_failures != before && b.printed <= 6)
                  std::printf("    (variants %d/%d, %d nodes, distance %d, %s gap, checked out %d)\n", vx, vy, k,
                              dist, pc.fill ? "filled" : "idle", co);
                cleanup(b, r);
              }
      std::string dists;
      for (int d = 1; d <= 8; d++)
        if (seen_distance[d]) dists += std::to_string(d);
      t.close(b, name, " (" + std::to_string(scenarios) + " scenarios, distances " + dists + ")");
    }
  }
}

// POP H, then CANCEL or AMEND of N, then the POP of N, on H, N, M.
static void test_triples(Bench& b, Tally& t) {
  Roles r(b.p);
  for (int code : {LOP_POP, LOP_MOVE}) {
    for (int middle = 0; middle < 3; middle++) {
      static const char* kinds[] = {"cancel", "amend", "amend_away"};
      std::string name = std::string("triple_") + op_name(code) + "_" + kinds[middle];
      t.open(b, name);
      int src = code == LOP_POP ? SRC_EM : SRC_TE;
      unsigned list = code == LOP_POP ? r.a0 : r.a1;
      int scenarios = 0;
      for (int chain = 0; chain < 2; chain++)
        for (int i = 1; i <= 6; i++)
          for (int j = i + 1 + (middle ? 1 : 0); j <= 8; j++) {
            if (j < 2) continue;
            for (int n = 0; n < 3; n++) {
              Op link = make(SRC_FE, LOP_LINK, r.s[n], 0x30 + n, list);
              link.key = key_for(b.p, list, n);
              b.issue(link);
            }
            b.issue(make(src, LOP_CHECKOUT, 0, 0, list));
            b.drain();
            int before = b.test_failures;
            uint64_t at = b.issue(make(src, code, r.s[0], 0, list));
            while (b.cycle < at + i) b.idle(1);
            Op cancel = make(SRC_FE, LOP_UNLINK, r.s[1], 0x31);
            if (middle) {
              cancel.pair = true;
              Op relink = make(SRC_FE, LOP_LINK, r.s[1], 0x31, middle == 1 ? list : r.dest);
              relink.amend = true;
              relink.key = key_for(b.p, relink.list, 7);
              b.issue_amend(cancel, relink);
            } else {
              b.issue(cancel);
            }
            while (b.cycle < at + j) b.idle(1);
            Op second = make(src, code, r.s[1], 0, list);
            second.chain = chain;
            uint64_t at2 = b.issue(second);
            b.drain();
            b.check_memory(r.nodes(), r.lists());
            if (b.test_failures != before && b.printed <= 6)
              std::printf("    (%s at distance %d, second %s at distance %llu)\n", kinds[middle], i,
                          chain ? "chained" : "explicit", (unsigned long long)(at2 - at));
            scenarios++;
            cleanup(b, r);
          }
      t.close(b, name, " (" + std::to_string(scenarios) + " scenarios)");
    }
  }
  // LINK into an empty checked-out list, then POP or MOVE of that node
  for (int code : {LOP_POP, LOP_MOVE}) {
    std::string name = std::string("link_empty_register_then_") + op_name(code);
    t.open(b, name);
    int src = code == LOP_POP ? SRC_EM : SRC_TE;
    unsigned list = code == LOP_POP ? r.a0 : r.a1;
    for (int d = 1; d <= 7; d++) {
      b.issue(make(src, LOP_CHECKOUT, 0, 0, list));
      b.drain();
      int before = b.test_failures;
      Op link = make(SRC_FE, LOP_LINK, r.f, 0x5a, list);
      link.key = key_for(b.p, list, 1);
      uint64_t at = b.issue(link);
      uint64_t first = issue_at(b, at, d, make(src, code, r.f, 0, list));
      b.drain();
      // A MOVE decodes its destination at P2, before a LINK up to three
      // cycles ahead has written the key, so it mismatches and is reissued.
      bool stale = code == LOP_MOVE && d <= 3;
      expect_status(b, first, stale ? RES_MISMATCH : RES_OK, op_name(code));
      if (stale) {
        uint64_t again = b.issue(make(src, code, r.f, 0, list));
        b.drain();
        expect_status(b, again, RES_OK, "reissued MOVE");
      }
      b.check_memory(r.nodes(), r.lists());
      if (b.test_failures != before && b.printed <= 10) std::printf("    (%s at distance %d)\n", op_name(code), d);
      checkin_all(b);
      cleanup(b, r);
    }
    t.close(b, name);
  }

  // The emitter's own UNLINK leaves a node it popped alone and unlinks only a
  // LINKED node of the right generation.
  t.open(b, "em_unlink_popped");
  for (int d = 1; d <= 7; d++) {
    for (int n = 0; n < 2; n++) b.issue(make(SRC_FE, LOP_LINK, r.s[n], 0x58 + n, r.a0));
    b.issue(make(SRC_EM, LOP_CHECKOUT, 0, 0, r.a0));
    b.drain();
    uint64_t at = b.issue(make(SRC_EM, LOP_POP, r.s[0], 0, r.a0));
    while (b.cycle < at + d) b.idle(1);
    uint64_t popped = b.issue(make(SRC_EM, LOP_UNLINK, r.s[0], 0x58));
    uint64_t wrong = b.issue(make(SRC_EM, LOP_UNLINK, r.s[1], 0x59 ^ 0x80));
    uint64_t linked = b.issue(make(SRC_EM, LOP_UNLINK, r.s[1], 0x59));
    b.drain();
    expect_status(b, popped, RES_STALE, "UNLINK of the popped node");
    expect_status(b, wrong, RES_STALE, "UNLINK with a wrong generation");
    expect_status(b, linked, RES_OK, "UNLINK of a linked node");
    if (b.dut_info(r.s[0]).state != NODE_POPPED) b.fail("popped node no longer POPPED after the emitter's UNLINK");
    expect_list(b, r.a0, {});
    b.check_memory(r.nodes(), r.lists());
    cleanup(b, r);
  }
  t.close(b, "em_unlink_popped");

  // INSERT n at the tail t, then CANCEL t one cycle later
  t.open(b, "insert_then_cancel_tail");
  for (int k = 1; k <= 3; k++) {
    for (int i = 0; i < k; i++) b.issue(make(SRC_FE, LOP_LINK, r.s[i], 0x50 + i, r.a0));
    b.drain();
    b.issue(make(SRC_FE, LOP_LINK, r.f, 0x5f, r.a0));
    b.issue(make(SRC_FE, LOP_UNLINK, r.s[k - 1], 0x50 + k - 1));
    b.drain();
    b.check_memory(r.nodes(), r.lists());
    const Entry& e = b.model->entry[r.a0];
    if (e.count != unsigned(k) || e.tail != r.f) b.fail("model self-check: insert then cancel tail");
    cleanup(b, r);
  }
  t.close(b, "insert_then_cancel_tail");
}

// Short sequences from the list-pipeline model check on nodes 0 to 2 and
// lists 0 and 1, each run at every distance from 1 to 7
static Op link_to(const ListParams& p, uint32_t node, uint32_t gen, unsigned list) {
  Op op = make(SRC_FE, LOP_LINK, node, gen, list);
  op.key = key_for(p, list, node);
  op.cls = node % 3;
  return op;
}

static void directed_cleanup(Bench& b) {
  checkin_all(b);
  b.issue(make(SRC_AU, LOP_CLEAR, 0, 0, 0));
  b.issue(make(SRC_AU, LOP_CLEAR, 1, 0, 1));
  b.issue(make(SRC_AU, LOP_CLEAR, 2, 0, 0));
  b.drain();
  b.model->live.clear();
}

static void test_directed(Bench& b, Tally& t) {
  const ListParams& p = b.p;
  const std::vector<uint32_t> nodes = {0, 1, 2};
  const std::vector<uint32_t> lists = {0, 1};
  auto close_case = [&](int before, int d) {
    b.drain();
    b.check_memory(nodes, lists);
    if (b.test_failures != before && b.printed <= 10) std::printf("    (distance %d)\n", d);
    directed_cleanup(b);
  };

  // UNLINK of the head right behind a LINK at its tail
  t.open(b, "unlink_head_behind_link");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    b.issue(link_to(p, 0, 0x20, 0));
    b.idle(8);
    uint64_t at = b.issue(link_to(p, 2, 0x22, 0));
    issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, 0, 0x20));
    b.drain();
    expect_list(b, 0, {2});
    close_case(before, d);
  }
  t.close(b, "unlink_head_behind_link");

  // UNLINK of the old tail behind a LINK after it
  t.open(b, "unlink_tail_behind_link");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    b.issue(link_to(p, 0, 0x20, 0));
    b.issue(link_to(p, 1, 0x21, 0));
    b.idle(8);
    uint64_t at = b.issue(link_to(p, 2, 0x22, 0));
    issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, 1, 0x21));
    b.drain();
    expect_list(b, 0, {0, 2});
    close_case(before, d);
  }
  t.close(b, "unlink_tail_behind_link");

  // a second LINK of a node just linked elsewhere
  t.open(b, "link_linked_elsewhere");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    uint64_t at = b.issue(link_to(p, 1, 0x31, 1));
    uint64_t again = issue_at(b, at, d, link_to(p, 1, 0x32, 0));
    b.drain();
    expect_status(b, again, RES_LIVE, "LINK of a node linked to list 1");
    expect_list(b, 1, {1});
    expect_list(b, 0, {});
    close_case(before, d);
  }
  t.close(b, "link_linked_elsewhere");

  t.open(b, "link_twice");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    uint64_t at = b.issue(link_to(p, 1, 0x41, 0));
    uint64_t again = issue_at(b, at, d, link_to(p, 1, 0x41, 0));
    b.drain();
    expect_status(b, at, RES_OK, "first LINK");
    expect_status(b, again, RES_LIVE, "second LINK");
    expect_list(b, 0, {1});
    close_case(before, d);
  }
  t.close(b, "link_twice");

  t.open(b, "link_then_unlink");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    uint64_t at = b.issue(link_to(p, 1, 0x51, 0));
    uint64_t unlink = issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, 1, 0x51));
    b.drain();
    expect_status(b, unlink, RES_OK, "UNLINK");
    expect_list(b, 0, {});
    if (b.dut_info(1).state != NODE_FREE) b.fail("node 1 not FREE after LINK and UNLINK");
    close_case(before, d);
  }
  t.close(b, "link_then_unlink");

  // POP expecting a node that is not the head
  t.open(b, "pop_wrong_head");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    b.issue(link_to(p, 0, 0x60, 0));
    b.drain();
    uint64_t at = b.issue(make(SRC_EM, LOP_CHECKOUT, 0, 0, 0));
    uint64_t pop = issue_at(b, at, d, make(SRC_EM, LOP_POP, 1, 0, 0));
    b.drain();
    expect_status(b, pop, RES_MISMATCH, "POP of node 1");
    expect_list(b, 0, {0});
    if (b.dut_info(1).state != NODE_FREE) b.fail("node 1 written by a mismatching POP");
    b.issue(make(SRC_EM, LOP_CHECKIN, 0, 0, 0));
    b.drain();
    expect_list(b, 0, {0});
    close_case(before, d);
  }
  t.close(b, "pop_wrong_head");
}

// Register-only operations: the due push of PUSH and TICK, none for CLOSE,
// CLOSE and ROLL under the audit hold, and every P5 effect kept behind an
// operation that met an uncorrectable word.
static void test_register_ops(Bench& b, Tally& t) {
  Roles r(b.p);

  t.open(b, "push_close_due");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    b.issue(link_to(b.p, r.s[0], 0x11, r.a0));
    b.drain();
    uint64_t close = b.issue(make(SRC_FE, LOP_CLOSE, 0, 0, r.rlist));
    uint64_t push = issue_at(b, close, d, make(SRC_TE, LOP_PUSH, 0, 0, r.rlist));
    uint64_t full = b.issue(make(SRC_TE, LOP_PUSH, 0, 0, r.a0));
    std::vector<unsigned> pushed;
    b.on_result = [&](const Expect& x) {
      if (x.push) pushed.push_back(x.push_list);
    };
    b.drain();
    b.on_result = nullptr;
    expect_status(b, close, RES_OK, "CLOSE");
    expect_status(b, push, RES_OK, "PUSH of an empty list");
    expect_status(b, full, RES_OK, "PUSH of a list with orders");
    if (pushed != std::vector<unsigned>{r.rlist, r.a0}) b.fail("due pushes differ from the PUSH order");
    if (b.test_failures != before && b.printed <= 10) std::printf("    (PUSH at distance %d from the CLOSE)\n", d);
    cleanup(b, r);
  }
  t.close(b, "push_close_due");

  // PUSH and TICK pushes keep their issue order at every distance.
  t.open(b, "push_tick_order");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    b.issue(link_to(b.p, r.s[0], 0x12, r.a0));
    b.drain();
    std::vector<unsigned> pushed;
    b.on_result = [&](const Expect& x) {
      if (x.push) pushed.push_back(x.push_list);
    };
    uint64_t tick = b.issue(make(SRC_TE, LOP_TICK, 0, 0, r.a0));
    uint64_t push = issue_at(b, tick, d, make(SRC_TE, LOP_PUSH, 0, 0, r.rlist));
    issue_at(b, push, d, make(SRC_TE, LOP_TICK, 0, 0, r.a0));
    b.drain();
    b.on_result = nullptr;
    if (pushed != std::vector<unsigned>{r.a0, r.rlist, r.a0}) b.fail("TICK and PUSH pushes out of order");
    if (b.test_failures != before && b.printed <= 10) std::printf("    (distance %d)\n", d);
    cleanup(b, r);
  }
  t.close(b, "push_tick_order");

  // Under the hold only CLOSE, ROLL and the audit unit are granted, the
  // session operations first.
  t.open(b, "arb_hold_session_ops");
  {
    b.clear_requests();
    b.req.hold = true;
    int fe_grants = 0;
    for (int i = 0; i < 48; i++) {
      b.clear_requests();
      int kind = i % 4;
      b.req.valid[SRC_FE] = kind != 3;
      b.req.op[SRC_FE] = kind == 0 ? make(SRC_FE, LOP_CLOSE, 0, 0, r.rlist)
                         : kind == 1 ? make(SRC_FE, LOP_ROLL, 0, 0, r.rlist)
                                     : make(SRC_FE, LOP_UNLINK, r.f, 0x99);
      b.req.valid[SRC_TE] = true;
      b.req.op[SRC_TE] = make(SRC_TE, LOP_PUSH, 0, 0, r.a0);
      b.req.valid[SRC_EM] = i % 2;
      b.req.op[SRC_EM] = make(SRC_EM, LOP_CHECKOUT, 0, 0, r.a0);
      b.req.valid[SRC_AU] = i % 3 != 0;
      b.req.op[SRC_AU] = make(SRC_AU, LOP_CLEAR, r.reserved, 0, r.rlist);
      if (b.step() == SRC_FE) fe_grants++;
    }
    b.req.hold = false;
    b.drain();
    if (fe_grants == 0) b.fail("no CLOSE or ROLL granted under the hold");
    cleanup(b, r);
  }
  t.close(b, "arb_hold_session_ops");

  // An older LINK meets an uncorrectable entry. TICK, PUSH, CLOSE, ROLL and
  // ADVANCE behind it at every distance still complete. A TICK of the bad
  // list meets the error itself and pushes nothing, and a PUSH of it pushes.
  t.open(b, "register_ops_behind_fault");
  {
    int scenarios = 0;
    for (int code : {LOP_TICK, LOP_PUSH, LOP_CLOSE, LOP_ROLL, LOP_ADVANCE}) {
      for (int same = 0; same < 2; same++) {
        if (same && code != LOP_TICK && code != LOP_PUSH) continue;
        for (int d = 1; d <= 7; d++) {
          int before = b.test_failures;
          b.issue(link_to(b.p, r.s[0], 0x13, r.a0));
          b.drain();
          b.corrupt(WORD_ENTRY, r.blist, 0x6);
          uint64_t dbe = b.uncorrectable_pulses;
          std::vector<unsigned> pushed;
          b.on_result = [&](const Expect& x) {
            if (x.push) pushed.push_back(x.push_list);
          };
          uint64_t at = b.issue(link_to(b.p, r.f, 0x14, r.blist));
          int src = code == LOP_CLOSE || code == LOP_ROLL ? SRC_FE : SRC_TE;
          unsigned list = same ? r.blist : r.a0;
          uint64_t later = issue_at(b, at, d, make(src, code, 0, 0, list));
          b.drain();
          b.on_result = nullptr;
          expect_status(b, at, RES_FAULT, "LINK into a list with an uncorrectable entry");
          expect_status(b, later, same && code == LOP_TICK ? RES_FAULT : RES_OK, op_name(code));
          bool pushes = (code == LOP_TICK && !same) || code == LOP_PUSH;
          if (pushes && pushed != std::vector<unsigned>{list}) b.fail(std::string(op_name(code)) + " did not push behind the fault");
          if (!pushes && !pushed.empty()) b.fail(std::string(op_name(code)) + " pushed a list");
          if (b.uncorrectable_pulses == dbe) b.fail("le_uncorrectable never pulsed");
          if (b.test_failures != before && b.printed <= 10)
            std::printf("    (%s of %s list at distance %d)\n", op_name(code), same ? "the bad" : "another", d);
          b.issue(make(SRC_AU, LOP_CLEAR, r.f, 0, r.blist));
          b.drain();
          scenarios++;
          cleanup(b, r);
        }
      }
    }
    t.close(b, "register_ops_behind_fault", " (" + std::to_string(scenarios) + " scenarios)");
  }
}

// Stand-in requestors for the random interleavings
class RandomDriver {
 public:
  RandomDriver(Bench& bench, uint64_t seed, bool contention) : b(bench), rng(seed), busy(contention) {
    const ListParams& p = b.p;
    Roles r(p);
    reserved = r.reserved;
    rlist = r.rlist;
    if (p.nodes <= 64) {
      for (int n = 0; n < p.nodes - 1; n++) nodes.push_back(n);
    } else {
      for (int n = 0; n < 24; n++) nodes.push_back(n);
      for (uint32_t n : {0x4000u, 0x7fffu, 0x8000u, 0xa5a5u, 0xfff0u, 0xfffdu, 0xfffeu}) nodes.push_back(n);
    }
    auto pick = [&](int level, std::vector<unsigned> wanted) {
      for (unsigned i : wanted)
        if (i < p.level_slots(level)) index[level].push_back(i);
    };
    if (p.l0_slots <= 4) {
      for (int level = 0; level < 5; level++)
        for (unsigned i = 0; i < p.level_slots(level); i++) index[level].push_back(i);
    } else {
      pick(0, {0, 1, 2, 3, 128, 255});
      pick(1, {0, 1, 63});
      pick(2, {0, 1, 63});
      pick(3, {0, 63});
      pick(4, {0, 1, 2, 63});
    }
    for (int level = 0; level < 5; level++)
      for (unsigned i : index[level]) {
        unsigned list = p.level_base(level) + i;
        if (list != rlist) lists.push_back(list);
      }
    b.on_result = [this](const Expect& x) { result(x); };
    b.on_grant = [this](int src, const Expect& x) { granted(src, x); };
  }
  ~RandomDriver() {
    b.on_result = nullptr;
    b.on_grant = nullptr;
  }

  Bench& b;
  std::mt19937_64 rng;
  bool busy;
  uint32_t reserved;
  unsigned rlist;
  std::vector<uint32_t> nodes;
  std::vector<unsigned> lists, index[5];
  std::map<uint32_t, uint32_t> gens;
  std::deque<unsigned> due;
  bool stopping = false;
  // With the scrubber running, the audit port belongs to the audit unit and
  // every checked-out list goes back empty.
  bool scrub = false;

  struct Seq {
    int state = 0;  // 0 idle, 1 checkout pending, 2 wait checkout, 3 working, 4 drain, 5 checkin
    bool has = false;
    Op op;
    unsigned list = 0;
    uint32_t head = 0, count = 0;
    int remaining = 0, inflight = 0, waited = 0;
    bool explicit_next = true, stop = false;
    uint64_t last_work = 0, last_result = 0;
    int last_code = LOP_NOP;
  } te, em;
  bool fe_has = false, fe_half = false;
  Op fe_op, fe_link;
  bool au_has = false;
  int phase_left = 0;

  unsigned roll(unsigned n) { return unsigned(rng() % n); }
  bool chance(double pr) { return std::uniform_real_distribution<double>(0, 1)(rng) < pr; }
  uint32_t any_node() { return nodes[roll(nodes.size())]; }
  unsigned any_list() { return lists[roll(lists.size())]; }
  unsigned list_at(int level) { return b.p.level_base(level) + index[level][roll(index[level].size())]; }
  uint32_t any_key() {
    const ListParams& p = b.p;
    return p.compose_key(index[0][roll(index[0].size())], index[1][roll(index[1].size())],
                         index[2][roll(index[2].size())], index[3][roll(index[3].size())], uint32_t(rng()));
  }

  bool holds_level(const Seq& s, int level) const { return s.state != 0 && b.p.level_of(s.list) == level; }

  void new_fe_op() {
    double r = std::uniform_real_distribution<double>(0, 1)(rng);
    uint32_t node = any_node();
    if (r < 0.45) {
      fe_op = make(SRC_FE, LOP_LINK, node, uint32_t(rng()) & 0xff, any_list());
      fe_op.cls = roll(3);
      fe_op.key = any_key();
    } else if (r < 0.72) {
      fe_op = make(SRC_FE, LOP_UNLINK, node, chance(0.85) && gens.count(node) ? gens[node] : uint32_t(rng()) & 0xff);
    } else if (r < 0.88) {
      uint32_t gen = gens.count(node) ? gens[node] : 0;
      fe_op = make(SRC_FE, LOP_UNLINK, node, gen);
      fe_op.pair = true;
      fe_link = make(SRC_FE, LOP_LINK, node, chance(0.5) ? gen : uint32_t(rng()) & 0xff,
                     chance(0.3) && b.model->info[node].state == NODE_LINKED ? b.model->info[node].list : any_list());
      fe_link.amend = true;
      fe_link.cls = roll(3);
      fe_link.key = any_key();
    } else if (r < 0.94) {
      fe_op = make(SRC_FE, LOP_CLOSE, 0, 0, any_list());
    } else {
      fe_op = make(SRC_FE, LOP_ROLL, 0, 0, list_at(4));
    }
    fe_has = true;
  }

  void range_for(Op& op, int level) {
    const ListParams& p = b.p;
    unsigned base = p.level_base(level), top = base + p.level_slots(level) - 1;
    unsigned lo = op.list >= base && op.list <= top ? op.list : base + roll(p.level_slots(level));
    unsigned hi = lo + roll(4);
    if (chance(0.2)) {
      lo = base;
      hi = top;
    }
    op.chk = true;
    op.chk_lo = lo;
    op.chk_hi = hi > top ? top : hi;
  }

  void plan_sequencer(Seq& s, int src) {
    const ListParams& p = b.p;
    int work = src == SRC_EM ? LOP_POP : LOP_MOVE;
    switch (s.state) {
      case 0: {
        if (s.has || stopping) return;
        if (src == SRC_TE) {
          double r = std::uniform_real_distribution<double>(0, 1)(rng);
          if (r < 0.4) {
            s.op = make(SRC_TE, LOP_TICK, 0, 0, list_at(0));
            s.op.first = chance(0.3);
            if (chance(0.5)) range_for(s.op, 0);
            s.has = true;
          } else if (r < 0.45) {
            s.op = make(SRC_TE, LOP_ADVANCE, 0, 0, any_list());
            if (chance(0.6)) range_for(s.op, roll(4));
            s.has = true;
          } else if (r < 0.5) {
            s.op = make(SRC_TE, LOP_PUSH, 0, 0, chance(0.5) ? list_at(4) : any_list());
            s.has = true;
          } else if (r < 0.6) {
            int level = 1 + roll(3);
            if (level == 1 && (holds_level(em, 0))) level = 2;
            s.list = list_at(level);
            s.op = make(SRC_TE, LOP_CHECKOUT, 0, 0, s.list);
            s.has = true;
            s.state = 1;
          }
        } else {
          double r = std::uniform_real_distribution<double>(0, 1)(rng);
          if (r < 0.15) {
            unsigned list;
            if (!due.empty() && chance(0.7)) {
              list = due.front();
              due.pop_front();
            } else {
              list = chance(0.5) ? list_at(0) : list_at(4);
            }
            int level = p.level_of(list);
            if (level != 0 && level != 4) return;
            if (level == 0 && holds_level(te, 1)) return;
            if (list == rlist) return;
            s.list = list;
            s.op = make(SRC_EM, LOP_CHECKOUT, 0, 0, list);
            s.op.first = chance(0.7);
            s.has = true;
            s.state = 1;
          } else if (r < 0.2) {
            uint32_t node = any_node();
            s.op = make(SRC_EM, LOP_UNLINK, node, gens.count(node) ? gens[node] : 0);
            s.has = true;
          }
        }
        return;
      }
      case 3: {
        if (s.has) return;
        if (s.inflight == 0 && s.stop) {
          s.stop = false;
          s.remaining = s.count;
          s.explicit_next = true;
          if (s.count == 0) {
            s.state = 5;
            return plan_sequencer(s, src);
          }
        }
        if (s.stop || s.remaining <= 0) {
          if (s.inflight == 0) {
            s.stop = true;
          }
          return;
        }
        if (src == SRC_EM && !scrub && s.inflight == 0 && chance(0.01)) {
          s.state = 5;
          return plan_sequencer(s, src);
        }
        bool can_chain = !s.explicit_next && s.last_code == work && b.cycle >= s.last_work + 2;
        if (!s.explicit_next && !can_chain) return;
        if (!s.explicit_next && chance(0.3)) return;
        s.op = make(src, work, s.head, 0, s.list);
        if (s.explicit_next && chance(0.05)) s.op.node = any_node();
        s.op.chain = !s.explicit_next;
        s.op.first = src == SRC_EM && s.explicit_next && chance(0.5);
        s.has = true;
        return;
      }
      case 5:
        // An insert can reach the cascade register after the last MOVE
        // result. The CHECKIN is then refused and we go on from the
        // register's head once its last write has landed.
        if (src == SRC_TE && b.cycle >= s.last_result + 2 && b.register_entry(CO_CASC).count > 0) {
          Entry reg = b.register_entry(CO_CASC);
          s.has = false;
          s.state = 3;
          s.head = reg.head;
          s.count = reg.count;
          s.remaining = reg.count;
          s.explicit_next = true;
          s.stop = false;
          return plan_sequencer(s, src);
        }
        if (s.has) return;
        s.op = make(src, LOP_CHECKIN, 0, 0, s.list);
        s.has = true;
        return;
      default:
        return;
    }
  }

  void present() {
    if (--phase_left <= 0) {
      phase_left = busy ? 3 + roll(20) : 50 + roll(300);
      b.req.urgent = chance(busy ? 0.35 : 0.15);
      b.req.near_full = b.req.urgent && chance(0.4);
    }
    b.clear_requests();
    if (fe_half) {
      b.req.valid[SRC_FE] = true;
      b.req.op[SRC_FE] = fe_link;
    } else {
      if (!fe_has && !stopping && chance(busy ? 0.8 : 0.35)) new_fe_op();
      if (fe_has && !(chance(0.08) && !fe_op.pair)) {
        b.req.valid[SRC_FE] = true;
        b.req.op[SRC_FE] = fe_op;
      }
    }
    plan_sequencer(em, SRC_EM);
    plan_sequencer(te, SRC_TE);
    for (auto* s : {&em, &te}) {
      int src = s == &em ? SRC_EM : SRC_TE;
      if (!s->has) continue;
      if (++s->waited > 40 && s->op.chk && s->op.code != LOP_CHECKIN) s->op.chk = false;
      if (chance(0.06) && !s->op.chain) continue;
      b.req.valid[src] = true;
      b.req.op[src] = s->op;
    }
    if (!au_has && !stopping && !scrub && chance(busy ? 0.05 : 0.01)) au_has = true;
    if (au_has) {
      b.req.valid[SRC_AU] = true;
      b.req.op[SRC_AU] = make(SRC_AU, LOP_CLEAR, reserved, 0, rlist);
    }
    if (chance(0.02) && !b.model->live.empty()) {
      auto it = b.model->live.begin();
      std::advance(it, roll(b.model->live.size()));
      b.model->live.erase(it);
    }
  }

  void granted(int src, const Expect& x) {
    if (src == SRC_FE) {
      if (fe_half) {
        fe_half = false;
      } else {
        fe_has = false;
        if (fe_op.pair) fe_half = true;
      }
      if (x.op.code == LOP_LINK) gens[x.op.node] = x.op.gen;
      return;
    }
    if (src == SRC_AU) {
      au_has = false;
      return;
    }
    Seq& s = src == SRC_EM ? em : te;
    s.has = false;
    s.waited = 0;
    s.last_code = x.op.code;
    if (x.op.code == LOP_CHECKOUT) s.state = 2;
    if (x.op.code == LOP_POP || x.op.code == LOP_MOVE) {
      s.inflight++;
      s.remaining--;
      s.explicit_next = false;
      s.last_work = x.issue;
    }
    if (x.op.code == LOP_CHECKIN) s.state = 0;
  }

  void result(const Expect& x) {
    if (x.push && x.push_list != rlist) {
      due.push_back(x.push_list);
      if (due.size() > 8) due.pop_front();
    }
    if (x.op.src != SRC_EM && x.op.src != SRC_TE) return;
    Seq& s = x.op.src == SRC_EM ? em : te;
    s.last_result = b.cycle;
    if (x.op.code == LOP_CHECKOUT) {
      s.count = x.count;
      s.head = x.head;
      s.state = 3;
      s.remaining = x.count;
      s.explicit_next = true;
      s.stop = false;
      s.inflight = 0;
      if (x.count == 0) s.state = 5;
    }
    if (x.op.code == LOP_POP || x.op.code == LOP_MOVE) {
      s.inflight--;
      s.head = x.head;
      s.count = x.count;
      if (x.status != RES_OK) s.stop = true;
      if (s.inflight == 0 && s.remaining <= 0) s.stop = true;
    }
  }

  void run(long cycles) {
    for (long i = 0; i < cycles; i++) {
      present();
      b.step();
    }
    stopping = true;
    for (int i = 0; i < 8 && (fe_half || !b.pending.empty()); i++) {
      b.clear_requests();
      if (fe_half) {
        b.req.valid[SRC_FE] = true;
        b.req.op[SRC_FE] = fe_link;
      }
      b.step();
    }
    b.clear_requests();
    b.drain();
  }
};

// SECDED code word of a data word, as the stored words use it: data at the
// bottom, then the Hamming check bits, then the overall parity.
static uint64_t secded(uint64_t data, int width) {
  int hamming = 1;
  while ((1 << hamming) < width + hamming + 1) hamming++;
  uint64_t checks = 0;
  int position = 2;
  for (int i = 0; i < width; i++) {
    do position++;
    while ((position & (position - 1)) == 0);
    if ((data >> i) & 1)
      for (int j = 0; j < hamming; j++)
        if ((position >> j) & 1) checks ^= 1ull << j;
  }
  uint64_t word = (data & mask(width)) | (checks << width);
  uint64_t parity = __builtin_popcountll(word) & 1;
  return word | (parity << (width + hamming));
}

// Rewrite a stored word with a valid code word for new data, so that only a
// check of the contents can find it.
static void plant(Bench& b, int kind, uint32_t index, uint64_t data) {
  int width = kind == WORD_INFO ? b.p.info_w : kind == WORD_ENTRY ? b.p.entry_w : b.p.node_aw;
  uint64_t old = b.ram(kind, index);
  b.corrupt(kind, index, 0);
  uint64_t bits = old ^ secded(data, width);
  b.corrupt(kind, index, bits);
  b.model->flips.erase((uint64_t(kind) << 32) | index);
}

static uint64_t entry_data(const ListParams& p, const Entry& e) {
  return e.head | (uint64_t(e.tail) << p.node_aw) | (uint64_t(e.count) << (2 * p.node_aw)) |
         (uint64_t(e.pol) << (2 * p.node_aw + p.count_w));
}

static uint64_t info_data(const ListParams& p, const Info& i) {
  return i.state | (uint64_t(i.list) << 2) | (uint64_t(i.gen) << (2 + p.list_w)) |
         (uint64_t(i.cls) << (10 + p.list_w)) | (uint64_t(i.key) << (12 + p.list_w)) |
         (uint64_t(i.mark) << (12 + p.list_w + p.key_w));
}

// Scrubber steps that the bench has seen granted
struct ScrubWatch {
  Bench& b;
  std::vector<Expect> steps;
  explicit ScrubWatch(Bench& bench) : b(bench) {
    b.on_grant = [this](int src, const Expect& x) {
      if (src == SRC_AU && x.op.code == LOP_SCRUB) steps.push_back(x);
    };
  }
  ~ScrubWatch() { b.on_grant = nullptr; }
};

static bool run_until(Bench& b, const std::function<bool()>& done, long limit) {
  b.clear_requests();
  for (long i = 0; i < limit; i++) {
    if (done()) return true;
    b.step();
  }
  return done();
}

// The walk's passes seen by the bench against the model, and no fault
static void expect_scrub_clean(Bench& b) {
  char text[200];
  if (b.scrub_list_pulses != b.model->scrub_passes || b.scrub_mismatch_pulses != 0 || b.top->au_fault) {
    std::snprintf(text, sizeof text, "scrubber counted %llu lists and %llu mismatches (fault %d), model %llu lists",
                  (unsigned long long)b.scrub_list_pulses, (unsigned long long)b.scrub_mismatch_pulses,
                  b.top->au_fault, (unsigned long long)b.model->scrub_passes);
    b.fail(text);
  }
  if (b.model->walk_bound_errors != 0) {
    b.fail(std::to_string(b.model->walk_bound_errors) + " walks took more than 2N + 1 steps");
    b.model->walk_bound_errors = 0;
  }
}

static bool passed_list(Bench& b, unsigned list) {
  for (auto& pass : b.model->passes)
    if (pass.first == list) return true;
  return false;
}

static void expect_fault(Bench& b, uint32_t cause, const char* what) {
  char text[200];
  uint32_t want = cause | (uint32_t(SRC_AU) << 8);
  if (!b.top->au_fault || b.top->au_fault_info != want) {
    std::snprintf(text, sizeof text, "%s: FAULT %d with FAULT_INFO %x, expected FAULT_INFO %x", what, b.top->au_fault,
                  b.top->au_fault_info, want);
    b.fail(text);
  }
}

static void test_scrub(Bench& b, Tally& t, bool light) {
  Roles r(b.p);
  const ListParams& p = b.p;
  unsigned walked = r.a0;
  auto setup = [&](int nodes, uint32_t interval) {
    b.reset_audit();
    for (int i = 0; i < nodes; i++) b.issue(link_to(p, r.s[i], 0x20 + i, walked));
    b.issue(link_to(p, r.bnode[0], 0x28, r.blist));
    b.issue(link_to(p, r.bnode[1], 0x29, r.rlist));
    b.drain();
    b.scrub_interval = interval;
    b.scrub_en = true;
  };

  // A whole round over every list, twice, in list order
  t.open(b, "scrub_round");
  std::string round_note;
  for (uint32_t interval : {0u, 64u}) {
    setup(3, interval);
    ScrubWatch watch(b);
    long limit = long(p.list_count + 8) * (interval + 8) * 2 + 2000;
    unsigned want = 2 * p.list_count;
    if (!run_until(b, [&] { return b.model->scrub_passes >= want; }, limit)) b.fail("scrubber did not finish two rounds");
    b.scrub_en = false;
    b.drain();
    b.idle(4);
    expect_scrub_clean(b);
    for (size_t i = 0; i < b.model->passes.size(); i++)
      if (b.model->passes[i].first != i % p.list_count) {
        b.fail("lists passed out of order");
        break;
      }
    size_t first_round = 0;
    for (auto& x : watch.steps) {
      if (b.model->passes.size() >= size_t(p.list_count) && x.issue > b.model->passes[p.list_count - 1].second) break;
      first_round++;
    }
    if (first_round > size_t(p.nodes + p.list_count)) b.fail("a round took more than 2^NODE_AW + lists steps");
    if (b.model->passes.size() >= size_t(p.list_count) && !watch.steps.empty())
      round_note += " interval " + std::to_string(interval) + ": " + std::to_string(first_round) + " steps in " +
                    std::to_string(b.model->passes[p.list_count - 1].second - watch.steps.front().issue) + " cycles;";
    for (size_t i = 1; i < watch.steps.size(); i++)
      if (watch.steps[i].issue - watch.steps[i - 1].issue < interval) {
        b.fail("scrubber steps closer than SCRUB_INTERVAL");
        break;
      }
    b.check_memory(r.nodes(), b.all_lists());
  }
  t.close(b, "scrub_round", " (first round," + round_note + " 5 nodes linked)");

  // Traffic on the walked list at every distance behind one of its steps
  enum { K_LINK, K_UNLINK_HEAD, K_UNLINK_MIDDLE, K_UNLINK_TAIL, K_AMEND, K_CHECKOUT, K_POP, K_MOVE_IN, K_KINDS };
  static const char* kind_names[] = {"link", "unlink_head", "unlink_middle", "unlink_tail", "amend", "checkout", "pop", "move_in"};
  for (int kind = 0; kind < K_KINDS; kind++) {
    std::string name = std::string("scrub_walk_") + kind_names[kind];
    t.open(b, name);
    int scenarios = 0;
    for (int trigger = 0; trigger < 4; trigger++) {
      if (light && trigger % 2) continue;
      for (int d = 1; d <= 7; d++) {
        if (light && d % 2 == 0) continue;
        int before = b.test_failures;
        setup(3, 0);
        unsigned source = r.blist + 1;
        uint32_t mover = r.bnode[2];
        if (kind == K_MOVE_IN) {
          b.scrub_en = false;
          Op link = make(SRC_FE, LOP_LINK, mover, 0x2a, source);
          link.key = p.compose_key(walked & (p.l0_slots - 1), 0, 0, 0, 1);
          b.issue(link);
          b.issue(make(SRC_TE, LOP_CHECKOUT, 0, 0, source));
          b.drain();
          b.scrub_en = true;
        }
        // trigger: the entry step, or the node step of s[trigger - 1]
        uint64_t at = ~0ull, checkout_at = ~0ull, checkin_at = ~0ull;
        {
          ScrubWatch watch(b);
          run_until(b, [&] {
            for (auto& x : watch.steps)
              if (x.op.list == walked && x.status == RES_OK && int(x.op.cls) == (trigger ? SCRUB_NODE : SCRUB_START) &&
                  (trigger == 0 || x.op.node == r.s[trigger - 1])) {
                at = x.issue;
                return true;
              }
            return false;
          }, 20000);
        }
        if (at == ~0ull) {
          b.fail("the walk never reached its trigger step");
          continue;
        }
        switch (kind) {
          case K_LINK: issue_at(b, at, d, link_to(p, r.f, 0x30, walked)); break;
          case K_UNLINK_HEAD: issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, r.s[0], 0x20)); break;
          case K_UNLINK_MIDDLE: issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, r.s[1], 0x21)); break;
          case K_UNLINK_TAIL: issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, r.s[2], 0x22)); break;
          case K_AMEND: {
            while (b.cycle < at + d) b.idle(1);
            Op unlink = make(SRC_FE, LOP_UNLINK, r.s[1], 0x21);
            unlink.pair = true;
            Op relink = link_to(p, r.s[1], 0x21, walked);
            relink.amend = true;
            b.issue_amend(unlink, relink);
            break;
          }
          case K_CHECKOUT:
          case K_POP: {
            int delay = kind == K_POP ? d - 1 : d;
            if (delay < 1) delay = 1;
            uint64_t co = issue_at(b, at, delay, make(SRC_EM, LOP_CHECKOUT, 0, 0, walked));
            checkout_at = co;
            if (kind == K_POP) issue_at(b, co, 1, make(SRC_EM, LOP_POP, r.s[0], 0, walked));
            b.drain();
            for (int i = kind == K_POP ? 1 : 0; i < 3; i++) b.issue(make(SRC_EM, LOP_POP, r.s[i], 0, walked));
            b.drain();
            checkin_at = b.issue(make(SRC_EM, LOP_CHECKIN, 0, 0, walked));
            break;
          }
          case K_MOVE_IN: issue_at(b, at, d, make(SRC_TE, LOP_MOVE, mover, 0, source)); break;
        }
        // on past the walked list, and a second round over it
        unsigned want = b.model->scrub_passes + p.list_count + 1;
        run_until(b, [&] { return b.model->scrub_passes >= want || !b.model->walk.active; }, 40000);
        b.scrub_en = false;
        b.drain();
        b.idle(4);
        expect_scrub_clean(b);
        // A checkout hands the walk over, unless the tail step had issued
        // before it. Either way the list counts once in each round.
        unsigned walked_passes = 0, early = 0, handed = 0, late = 0;
        for (size_t i = 0; i < b.model->passes.size(); i++) {
          auto& pass = b.model->passes[i];
          if (pass.first != walked) continue;
          walked_passes++;
          if (checkout_at == ~0ull) continue;
          if (b.model->pass_handed[i]) handed++;
          else if (pass.second < checkout_at) early++;
          else if (pass.second > checkin_at) late++;
        }
        if (walked_passes != 2) b.fail("walked list counted " + std::to_string(walked_passes) + " times");
        if (checkout_at != ~0ull && (late != 1 || early + handed != 1 || (trigger < 3 && d < 6 && early)))
          b.fail("checked-out list not handed over once");
        if (kind == K_MOVE_IN && b.model->info[mover].list != walked) b.fail("MOVE did not reach the walked list");
        b.check_memory(r.nodes(), r.lists());
        if (b.test_failures != before && b.printed <= 10)
          std::printf("    (%s at distance %d behind step %d)\n", kind_names[kind], d, trigger);
        scenarios++;
      }
    }
    t.close(b, name, " (" + std::to_string(scenarios) + " scenarios)");
  }

  // The walked list runs empty and takes a new node, which leaves again before
  // the walk reaches it. The emptied list keeps its polarity, so the new node
  // counts as not visited.
  t.open(b, "scrub_walk_empty_relink");
  for (int d = 1; d <= 7; d++) {
    if (light && d % 2 == 0) continue;
    int before = b.test_failures;
    setup(1, 0);
    run_until(b, [&] { return passed_list(b, walked); }, 20000);
    uint64_t at = ~0ull;
    {
      ScrubWatch watch(b);
      run_until(b, [&] {
        for (auto& x : watch.steps)
          if (x.op.list == walked && x.status == RES_OK && x.op.cls == SCRUB_START) {
            at = x.issue;
            return true;
          }
        return false;
      }, 20000);
    }
    if (at == ~0ull) {
      b.fail("second walk of the list never started");
      continue;
    }
    uint64_t gone = issue_at(b, at, d, make(SRC_FE, LOP_UNLINK, r.s[0], 0x20));
    uint64_t linked = issue_at(b, gone, 1, link_to(p, r.f, 0x31, walked));
    issue_at(b, linked, 1, make(SRC_FE, LOP_UNLINK, r.f, 0x31));
    unsigned want = b.model->scrub_passes + p.list_count;
    run_until(b, [&] { return b.model->scrub_passes >= want || !b.model->walk.active; }, 40000);
    b.scrub_en = false;
    b.drain();
    b.idle(4);
    expect_scrub_clean(b);
    b.check_memory(r.nodes(), r.lists());
    if (b.test_failures != before && b.printed <= 10) std::printf("    (UNLINK at distance %d)\n", d);
  }
  t.close(b, "scrub_walk_empty_relink");

  // A LINK at the walked list's tail against the start step, the head step
  // and the tail step, at distances 1 to 5 in both orders. With nothing else
  // asking, a step issues 7 cycles after the one before it.
  t.open(b, "scrub_link_order");
  {
    static const char* target_names[] = {"start", "head", "tail"};
    int scenarios = 0;
    for (int target = 0; target < 3; target++) {
      for (int ahead = 0; ahead < 2; ahead++) {
        for (int d = 1; d <= 5; d++) {
          int before = b.test_failures;
          setup(3, 0);
          auto is_target = [&](const Expect& x) {
            if (x.op.list != walked || x.status != RES_OK) return false;
            if (target == 0) return int(x.op.cls) == SCRUB_START;
            return int(x.op.cls) == SCRUB_NODE && x.op.node == (target == 1 ? r.s[0] : r.s[2]);
          };
          auto is_before = [&](const Expect& x) {
            if (x.status != RES_OK) return false;
            if (target == 0) return x.last && (x.op.list + 1) % unsigned(p.list_count) == walked;
            if (x.op.list != walked) return false;
            if (target == 1) return int(x.op.cls) == SCRUB_START;
            return int(x.op.cls) == SCRUB_NODE && x.op.node == r.s[1];
          };
          uint64_t at = ~0ull, target_at = ~0ull;
          ScrubWatch watch(b);
          run_until(b, [&] {
            for (auto& x : watch.steps)
              if (ahead ? is_before(x) : is_target(x)) {
                at = x.issue;
                return true;
              }
            return false;
          }, 20000);
          if (at == ~0ull) {
            b.fail("the walk never reached its step");
            continue;
          }
          uint64_t link_at = issue_at(b, at, ahead ? 7 - d : d, link_to(p, r.f, 0x30, walked));
          unsigned want = b.model->scrub_passes + p.list_count + 1;
          run_until(b, [&] { return b.model->scrub_passes >= want || !b.model->walk.active; }, 40000);
          b.scrub_en = false;
          b.drain();
          b.idle(4);
          for (auto& x : watch.steps)
            if (is_target(x)) {
              target_at = x.issue;
              break;
            }
          long distance = ahead ? long(target_at) - long(link_at) : long(link_at) - long(target_at);
          if (target_at == ~0ull || distance != d) b.fail("LINK at distance " + std::to_string(distance));
          expect_scrub_clean(b);
          b.check_memory(r.nodes(), r.lists());
          if (b.test_failures != before && b.printed <= 10)
            std::printf("    (LINK %d cycles %s the %s step)\n", d, ahead ? "ahead of" : "behind", target_names[target]);
          scenarios++;
        }
      }
    }
    t.close(b, "scrub_link_order", " (" + std::to_string(scenarios) + " scenarios)");
  }

  // The UNLINK of the last old node, with a new node behind it, ends the
  // walk, and an end step checks the count.
  t.open(b, "scrub_walk_end");
  for (int d = 1; d <= 7; d++) {
    if (light && d % 2 == 0) continue;
    int before = b.test_failures;
    setup(3, 0);
    uint64_t at = ~0ull;
    {
      ScrubWatch watch(b);
      run_until(b, [&] {
        for (auto& x : watch.steps)
          if (x.op.list == walked && x.status == RES_OK && int(x.op.cls) == SCRUB_NODE && x.op.node == r.s[1]) {
            at = x.issue;
            return true;
          }
        return false;
      }, 20000);
    }
    if (at == ~0ull) {
      b.fail("the walk never reached its step");
      continue;
    }
    uint64_t ends = b.model->scrub_end_steps;
    uint64_t linked = issue_at(b, at, 1, link_to(p, r.f, 0x30, walked));
    issue_at(b, linked, d, make(SRC_FE, LOP_UNLINK, r.s[2], 0x22));
    unsigned want = b.model->scrub_passes + p.list_count + 1;
    run_until(b, [&] { return b.model->scrub_passes >= want || !b.model->walk.active; }, 40000);
    b.scrub_en = false;
    b.drain();
    b.idle(4);
    expect_scrub_clean(b);
    if (d <= 5 && b.model->scrub_end_steps == ends) b.fail("no end step after the last old node left");
    b.check_memory(r.nodes(), r.lists());
    if (b.test_failures != before && b.printed <= 10) std::printf("    (UNLINK at distance %d)\n", d);
  }
  t.close(b, "scrub_walk_end");

  // Random traffic of every requestor while the scrubber walks
  for (uint32_t interval : {0u, 16u}) {
    std::string name = "scrub_random_interval" + std::to_string(interval);
    t.open(b, name);
    b.reset_audit();
    b.scrub_interval = interval;
    b.scrub_en = true;
    {
      RandomDriver driver(b, 21 + interval, false);
      driver.scrub = true;
      driver.run(light ? 60000 : 200000);
    }
    b.req.urgent = b.req.near_full = false;
    b.scrub_en = false;
    b.drain();
    b.idle(8);
    expect_scrub_clean(b);
    if (b.model->scrub_passes < uint64_t(p.list_count)) b.fail("scrubber finished less than a round under traffic");
    std::vector<uint32_t> all;
    for (int n = 0; n < b.p.nodes; n++) all.push_back(n);
    b.check_memory(all, b.all_lists());
    t.close(b, name, " (" + std::to_string(b.model->scrub_passes) + " lists, " + std::to_string(b.model->scrub_stale) +
                         " stale steps, " + std::to_string(b.model->scrub_skips) + " skipped)");
  }

  // Planted contents that only the scrubber can find. The bound checkers
  // keep shadow copies of the RAMs, which a write behind the pipeline's back
  // makes wrong, so a build with checkers says so and leaves these out.
#ifdef TB_CHECKERS
  std::printf("NOT RUN scrub_planted and scrub_fault_restart: planted words bypass the checkers' shadows\n");
#else
  t.open(b, "scrub_planted");
  for (int plant_kind = 0; plant_kind < 6; plant_kind++) {
    static const char* what[] = {"count above the length", "count below the length", "wrong back pointer",
                                 "wrong list id", "wrong state", "mark already set"};
    int before = b.test_failures;
    setup(3, 0);
    b.scrub_en = false;
    switch (plant_kind) {
      case 0:
      case 1: {
        Entry e = b.model->entry[walked];
        e.count += plant_kind == 0 ? 1 : -1;
        plant(b, WORD_ENTRY, walked, entry_data(p, e));
        b.model->entry[walked] = e;
        break;
      }
      case 2:
        plant(b, WORD_PREV, r.s[2], r.s[0]);
        b.model->prev[r.s[2]] = r.s[0];
        break;
      default: {
        Info i = b.model->info[r.s[1]];
        if (plant_kind == 3) i.list = r.blist;
        else if (plant_kind == 4) i.state = NODE_POPPED;
        else i.mark = !b.model->entry[walked].pol;
        plant(b, WORD_INFO, r.s[1], info_data(p, i));
        b.model->info[r.s[1]] = i;
        break;
      }
    }
    b.scrub_en = true;
    run_until(b, [&] { return b.top->au_fault; }, 20000);
    b.idle(8);
    expect_fault(b, 2, what[plant_kind]);
    if (b.scrub_mismatch_pulses != 1 || b.model->scrub_mismatches != 1) b.fail(std::string(what[plant_kind]) + ": mismatch not counted once");
    uint64_t steps = b.model->scrub_steps;
    b.idle(200);
    if (b.model->scrub_steps != steps) b.fail("scrubber ran on in FAULT");
    if (b.test_failures != before && b.printed <= 10) std::printf("    (%s)\n", what[plant_kind]);
  }
  t.close(b, "scrub_planted");
#endif

  // Single-bit errors corrected and written back, a double-bit error a fault
  t.open(b, "scrub_ecc");
  for (int word = 0; word < 4; word++) {
    for (int bits = 1; bits <= 2; bits++) {
      int before = b.test_failures;
      setup(3, 0);
      b.scrub_en = false;
      uint32_t index = word == WORD_ENTRY ? walked : r.s[1];
      b.corrupt(word, index, bits == 1 ? 2 : 6);
      uint64_t corrected = b.corrected_pulses;
      b.scrub_en = true;
      unsigned want = b.model->scrub_passes + p.list_count;
      run_until(b, [&] { return b.model->scrub_passes >= want || b.top->au_fault; }, 40000);
      b.scrub_en = false;
      b.drain();
      b.idle(8);
      if (bits == 1) {
        expect_scrub_clean(b);
        if (b.corrected_pulses == corrected) b.fail("single-bit error not corrected");
        if (b.model->flip_of(word, index) != 0) b.fail("model self-check: flip kept after the scrub");
        uint64_t stored = b.ram(word, index);
        int width = word == WORD_INFO ? p.info_w : word == WORD_ENTRY ? p.entry_w : p.node_aw;
        if (stored != secded(stored & mask(width), width)) b.fail("single-bit error not written back");
        b.check_memory(r.nodes(), r.lists());
      } else {
        expect_fault(b, 1, "double-bit error");
      }
      if (b.test_failures != before && b.printed <= 10) std::printf("    (%d-bit error in word %d)\n", bits, word);
    }
  }
  t.close(b, "scrub_ecc");

  // A long list under steady unlinks and links finishes in bounded steps.
  t.open(b, "scrub_long_list");
  {
    int length = light ? 3000 : p.nodes - 4;
    b.reset_audit();
    std::vector<uint32_t> members;
    std::map<uint32_t, uint32_t> gens;
    for (int i = 0; i < length; i++) {
      uint32_t n = uint32_t(i + 2);
      b.issue(link_to(p, n, 0x40, walked));
      members.push_back(n);
      gens[n] = 0x40;
    }
    b.drain();
    std::vector<uint32_t> spare;
    for (uint32_t n = uint32_t(length + 2); n < uint32_t(p.nodes); n++) spare.push_back(n);
    std::mt19937_64 rng(5);
    b.scrub_interval = 0;
    b.scrub_en = true;
    ScrubWatch watch(b);
    uint64_t links = 0, unlinks = 0;
    long gap = light ? 40 : 12;
    bool walking = false;
    uint64_t start_steps = 0, start_count = 0;
    for (long cycle = 0; cycle < 200000 && !passed_list(b, walked); cycle++) {
      if (!walking && b.model->walk.list == walked) {
        walking = true;
        start_steps = watch.steps.size();
      }
      if (walking && start_count == 0 && b.model->walk.started) start_count = b.model->walk.start_count;
      if (walking && cycle % gap == 0) {
        if ((rng() & 1) && !members.empty()) {
          size_t pick = rng() % members.size();
          uint32_t n = members[pick];
          members.erase(members.begin() + long(pick));
          b.issue(make(SRC_FE, LOP_UNLINK, n, gens[n]));
          spare.push_back(n);
          unlinks++;
        } else if (!spare.empty()) {
          uint32_t n = spare.front();
          spare.erase(spare.begin());
          gens[n] = (gens[n] + 1) & 0xff;
          b.issue(link_to(p, n, gens[n], walked));
          members.push_back(n);
          links++;
        }
      } else {
        b.idle(1);
      }
    }
    b.scrub_en = false;
    b.drain();
    b.idle(4);
    expect_scrub_clean(b);
    if (!passed_list(b, walked)) b.fail("the walk of the long list never finished");
    uint64_t steps = watch.steps.size() - start_steps;
    uint64_t bound = 2 * start_count + 1;
    if (steps > bound) b.fail("walk of the long list took " + std::to_string(steps) + " steps, bound " + std::to_string(bound));
    std::vector<uint32_t> all;
    for (int n = 0; n < p.nodes; n++) all.push_back(n);
    b.check_memory(all, r.lists());
    t.close(b, "scrub_long_list", " (" + std::to_string(length) + " nodes, " + std::to_string(links) + " links, " +
                                      std::to_string(unlinks) + " unlinks, " + std::to_string(steps) + " steps)");
  }

  // Stopped in FAULT, through a rebuild, and started again at list 0
#ifndef TB_CHECKERS
  t.open(b, "scrub_fault_restart");
  {
    setup(3, 0);
    b.scrub_en = false;
    plant(b, WORD_PREV, r.s[2], r.s[0]);
    b.model->prev[r.s[2]] = r.s[0];
    b.scrub_en = true;
    run_until(b, [&] { return b.top->au_fault; }, 20000);
    b.idle(20);
    uint64_t steps = b.model->scrub_steps;
    b.rebuild_req = true;
    b.step();
    b.rebuild_req = false;
    run_until(b, [&] { return b.top->au_rebuild_ready; }, 4 * (p.nodes + p.list_count) + 200);
    if (!b.top->au_rebuild_ready) b.fail("rebuild never ready");
    b.snap_begin = true;
    b.step();
    b.snap_begin = false;
    b.idle(10);
    if (b.model->scrub_steps != steps) b.fail("scrubber ran before SNAP_END");
    b.snap_end = true;
    b.step();
    b.snap_end = false;
    b.model->walk = Walk();
    b.model->walk.active = true;
    ScrubWatch watch(b);
    b.scrub_list_pulses = b.scrub_mismatch_pulses = 0;
    b.model->scrub_passes = 0;
    b.model->passes.clear();
    run_until(b, [&] { return b.model->scrub_passes >= 4; }, 2000);
    if (watch.steps.empty() || watch.steps[0].op.list != 0 || watch.steps[0].op.cls != SCRUB_START)
      b.fail("first step after SNAP_END is not the entry of list 0");
    b.scrub_en = false;
    b.drain();
    b.idle(4);
    expect_scrub_clean(b);
  }
  t.close(b, "scrub_fault_restart");
#endif

  // Back to the bench's own audit port for the tests that follow
  b.reset();
  b.model.reset(new ListModel(p));
  b.arb.reset();
  b.audit_mode = false;
  b.scrub_en = false;
  b.initialize();
}

static void test_random(Bench& b, Tally& t, long cycles, uint64_t first_seed) {
  for (uint64_t seed = first_seed; seed < first_seed + 3; seed++) {
    std::string name = "random_seed" + std::to_string(seed);
    t.open(b, name);
    b.model->live.clear();
    uint64_t ops = b.ops_issued;
    uint64_t sbe = b.corrected_pulses, dbe = b.uncorrectable_pulses;
    {
      RandomDriver driver(b, seed, false);
      driver.run(cycles);
    }
    b.req.urgent = b.req.near_full = false;
    b.check_memory(std::vector<uint32_t>(), b.all_lists());
    std::vector<uint32_t> all;
    for (int n = 0; n < b.p.nodes; n++) all.push_back(n);
    b.check_memory(all, {});
    if (b.corrected_pulses != sbe || b.uncorrectable_pulses != dbe) b.fail("ECC pulse with no error injected");
    checkin_all(b);
    b.initialize();
    t.close(b, name, " (" + std::to_string(b.ops_issued - ops) + " ops)");
  }
}

static void print_coverage(Bench& b) {
  std::printf("results seen:");
  for (int code = 1; code <= LOP_PUSH; code++) {
    std::string line;
    for (int s = 0; s < 8; s++)
      if (b.status_count[code][s])
        line += std::string(" ") + res_name(s) + "=" + std::to_string(b.status_count[code][s]);
    if (!line.empty()) std::printf(" %s[%s ]", op_name(code), line.c_str());
  }
  std::printf("\nMOVEs behind a key write %llu, cascade CHECKINs refused for a full register %llu\n",
              (unsigned long long)b.model->stale_moves, (unsigned long long)b.arb.checkin_refusals);
}

// Bit flips in a word an op is about to read, then a second op on the same
// words at distance d.
static void test_errors(Bench& b, Tally& t) {
  Roles r(b.p);
  std::mt19937_64 rng(7);
  static const char* word_names[] = {"next", "prev", "info", "entry"};
  for (int code : {LOP_LINK, LOP_UNLINK, LOP_POP, LOP_MOVE, LOP_TICK, LOP_CHECKOUT}) {
    for (int bits = 1; bits <= 2; bits++) {
      std::string name = std::string("ecc_") + (bits == 1 ? "single_" : "double_") + op_name(code);
      t.open(b, name);
      bool needs_co = code == LOP_POP || code == LOP_MOVE;
      unsigned list = code == LOP_MOVE ? r.a1 : r.a0;
      int src = code == LOP_MOVE || code == LOP_TICK ? SRC_TE : code == LOP_POP || code == LOP_CHECKOUT ? SRC_EM : SRC_FE;
      int scenarios = 0;
      for (int word = 0; word < 4; word++) {
        bool node_word = word != WORD_ENTRY;
        if ((code == LOP_TICK || code == LOP_CHECKOUT) && node_word) continue;
        if (code == LOP_POP && !node_word) continue;
        for (int d = 1; d <= 6; d++) {
          for (int n = 0; n < 3; n++) {
            Op link = make(SRC_FE, LOP_LINK, r.s[n], 0x60 + n, list);
            link.key = key_for(b.p, list, n);
            b.issue(link);
          }
          if (needs_co) b.issue(make(src, LOP_CHECKOUT, 0, 0, list));
          b.drain();

          Op op, again;
          uint32_t target_node = r.s[0];
          unsigned target_list = list;
          switch (code) {
            case LOP_LINK:
              target_node = r.f;
              op = make(SRC_FE, LOP_LINK, r.f, 0x6f, list);
              op.key = key_for(b.p, list, 3);
              again = make(SRC_FE, LOP_UNLINK, r.f, 0x6f);
              break;
            case LOP_UNLINK:
              target_node = r.s[1];
              op = make(SRC_FE, LOP_UNLINK, r.s[1], 0x61);
              again = make(SRC_FE, LOP_UNLINK, r.s[2], 0x62);
              break;
            case LOP_POP:
              op = make(SRC_EM, LOP_POP, r.s[0], 0, list);
              again = make(SRC_EM, LOP_POP, r.s[1], 0, list);
              again.chain = d >= 2;
              break;
            case LOP_MOVE:
              op = make(SRC_TE, LOP_MOVE, r.s[0], 0, list);
              again = make(SRC_TE, LOP_MOVE, r.s[1], 0, list);
              again.chain = d >= 2;
              target_list = b.p.move_dest(list, b.model->info[r.s[0]].key);
              break;
            case LOP_TICK:
              op = make(SRC_TE, LOP_TICK, 0, 0, list);
              again = make(SRC_TE, LOP_TICK, 0, 0, list);
              break;
            default:
              op = make(SRC_EM, LOP_CHECKOUT, 0, 0, list);
              again = make(SRC_FE, LOP_LINK, r.f, 0x6e, list);
              again.key = key_for(b.p, list, 4);
              break;
          }
          uint32_t index = node_word ? target_node : target_list;
          int width = b.code_width(word);
          uint64_t flip = 1ull << (rng() % width);
          while (__builtin_popcountll(flip) < bits) flip |= 1ull << (rng() % width);
          b.corrupt(word, index, flip);

          uint64_t sbe = b.corrected_pulses, dbe = b.uncorrectable_pulses;
          int before = b.test_failures;
          uint64_t at = b.issue(op);
          Expect first = b.pending.empty() ? Expect() : b.pending.back();
          while (b.cycle < at + d) b.idle(1);
          uint64_t at_again = b.issue(again);
          b.drain();
          // The second MOVE expects a head the faulting one never took, so it
          // mismatches before it looks at the bad destination entry.
          if (code == LOP_MOVE && word == WORD_ENTRY && bits == 2)
            expect_status(b, at_again, RES_MISMATCH, "MOVE behind a faulting MOVE");
          if (first.corrected && b.corrected_pulses == sbe) b.fail("le_corrected never pulsed for a single-bit error");
          if (first.status == RES_FAULT && b.uncorrectable_pulses == dbe)
            b.fail("le_uncorrectable never pulsed for a double-bit error");
          b.check_memory(r.nodes(), r.lists());
          if (b.test_failures != before && b.printed <= 6)
            std::printf("    (%s of %s %x, flip %llx, second op at distance %d)\n", word_names[word],
                        node_word ? "node" : "list", index, (unsigned long long)flip, d);
          scenarios++;
          checkin_all(b);
          cleanup(b, r);
        }
      }
      t.close(b, name, " (" + std::to_string(scenarios) + " scenarios)");
    }
  }

  // A POP or MOVE that mismatches uses only its node's info word, so a bad
  // next word or destination entry is neither counted nor a fault. The MOVE
  // behind a key write is the same.
  t.open(b, "ecc_mismatch_unused");
  {
    int scenarios = 0;
    for (int code : {LOP_POP, LOP_MOVE}) {
      int src = code == LOP_POP ? SRC_EM : SRC_TE;
      unsigned list = code == LOP_POP ? r.a0 : r.a1;
      for (int word : {WORD_NEXT, WORD_INFO, WORD_ENTRY}) {
        if (word == WORD_ENTRY && code == LOP_POP) continue;
        for (int bits = 1; bits <= 2; bits++) {
          int before = b.test_failures;
          for (int n = 0; n < 2; n++) {
            Op link = make(SRC_FE, LOP_LINK, r.s[n], 0x68 + n, list);
            link.key = key_for(b.p, list, n);
            b.issue(link);
          }
          b.issue(make(src, LOP_CHECKOUT, 0, 0, list));
          b.drain();
          uint32_t index = word == WORD_ENTRY ? b.p.move_dest(list, b.model->info[r.s[1]].key) : r.s[1];
          uint64_t flip = bits == 1 ? 4 : 6;
          b.corrupt(word, index, flip);
          uint64_t at = b.issue(make(src, code, r.s[1], 0, list));
          b.drain();
          int expected = word == WORD_INFO && bits == 2 ? RES_FAULT : RES_MISMATCH;
          expect_status(b, at, expected, "POP or MOVE of a node behind the head");
          if (b.test_failures != before && b.printed <= 10)
            std::printf("    (%s, %d-bit error in %s)\n", op_name(code), bits, word_names[word]);
          scenarios++;
          cleanup(b, r);
        }
      }
    }
    for (int d = 1; d <= 3; d++) {
      int before = b.test_failures;
      b.issue(make(SRC_TE, LOP_CHECKOUT, 0, 0, r.a1));
      b.drain();
      Op link = make(SRC_FE, LOP_LINK, r.f, 0x6a, r.a1);
      link.key = key_for(b.p, r.a1, 2);
      b.corrupt(WORD_ENTRY, b.p.move_dest(r.a1, link.key), 6);
      uint64_t at = b.issue(link);
      uint64_t move = issue_at(b, at, d, make(SRC_TE, LOP_MOVE, r.f, 0, r.a1));
      b.drain();
      expect_status(b, move, RES_MISMATCH, "MOVE behind the LINK of its node");
      if (b.test_failures != before && b.printed <= 10)
        std::printf("    (MOVE at distance %d from the LINK, 2-bit error in its destination entry)\n", d);
      scenarios++;
      cleanup(b, r);
    }
    t.close(b, "ecc_mismatch_unused", " (" + std::to_string(scenarios) + " scenarios)");
  }

  // a CLEAR in flight rewrites a bad info word before the LINK reads it
  t.open(b, "ecc_double_rewritten_in_flight");
  for (int d = 1; d <= 7; d++) {
    b.corrupt(WORD_INFO, r.f, 3ull << (d % (b.p.info_code_w - 1)));
    uint64_t at = b.issue(make(SRC_AU, LOP_CLEAR, r.f, 0, r.rlist));
    while (b.cycle < at + d) b.idle(1);
    Op link = make(SRC_FE, LOP_LINK, r.f, 0x70, r.a0);
    b.issue(link);
    b.drain();
    b.check_memory(r.nodes(), r.lists());
    cleanup(b, r);
  }
  t.close(b, "ecc_double_rewritten_in_flight");

  // a corrected data bit in H.next breaks the chained POP
  t.open(b, "ecc_single_chain_pointer");
  {
    for (int d = 2; d <= 6; d++) {
      for (int n = 0; n < 3; n++) b.issue(make(SRC_FE, LOP_LINK, r.s[n], 0x60 + n, r.a0));
      b.issue(make(SRC_EM, LOP_CHECKOUT, 0, 0, r.a0));
      b.drain();
      b.corrupt(WORD_NEXT, r.s[0], 1ull << (d % b.p.node_aw));
      uint64_t at = b.issue(make(SRC_EM, LOP_POP, r.s[0], 0, r.a0));
      while (b.cycle < at + d) b.idle(1);
      Op chained = make(SRC_EM, LOP_POP, 0, 0, r.a0);
      chained.chain = true;
      b.issue(chained);
      if (!b.pending.empty() && b.pending.back().status != RES_MISMATCH) b.fail("model self-check: chain over a flipped pointer");
      b.drain();
      b.check_memory(r.nodes(), r.lists());
      checkin_all(b);
      cleanup(b, r);
    }
  }
  t.close(b, "ecc_single_chain_pointer");
}

// Arbiter rules: the reference checks every grant of every test, and these
// sequences aim at each rule.
static void test_arbiter(Bench& b, Tally& t, long cycles) {
  Roles r(b.p);

  t.open(b, "arb_hold");
  b.clear_requests();
  b.req.hold = true;
  for (int i = 0; i < 20; i++) {
    for (int s = 0; s < 4; s++) b.req.valid[s] = (i + s) % 3 != 0;
    b.req.op[SRC_FE] = make(SRC_FE, LOP_UNLINK, r.f, 0x99);
    b.req.op[SRC_TE] = make(SRC_TE, LOP_ADVANCE, 0, 0, r.a0);
    b.req.op[SRC_EM] = make(SRC_EM, LOP_UNLINK, r.f, 0x98);
    b.req.op[SRC_AU] = make(SRC_AU, LOP_CLEAR, r.reserved, 0, r.rlist);
    b.step();
  }
  b.req.hold = false;
  b.drain();
  t.close(b, "arb_hold");

  t.open(b, "arb_pair_lock_and_bubble");
  for (int i = 0; i < 40; i++) {
    b.clear_requests();
    for (int s = 0; s < 4; s++) b.req.valid[s] = true;
    bool half = i % 4 == 1;
    b.req.op[SRC_FE] = make(SRC_FE, half ? LOP_LINK : LOP_UNLINK, r.f, 0x97, r.a0);
    b.req.op[SRC_FE].pair = i % 4 == 0;
    b.req.op[SRC_FE].amend = half;
    b.req.op[SRC_TE] = make(SRC_TE, i % 2 ? LOP_TICK : LOP_ADVANCE, 0, 0, r.a0);
    b.req.op[SRC_EM] = make(SRC_EM, LOP_UNLINK, r.f, 0x96);
    b.req.op[SRC_AU] = make(SRC_AU, LOP_CLEAR, r.reserved, 0, r.rlist);
    b.req.urgent = i % 8 < 4;
    b.step();
  }
  b.req.urgent = false;
  b.drain();
  t.close(b, "arb_pair_lock_and_bubble");

  // A hold that rises right behind the UNLINK half still lets the LINK half
  // through, that of an amend and the plain LINK of a reusing INSERT
  t.open(b, "arb_pair_hold");
  for (int reuse = 0; reuse < 2; reuse++) {
    Op link = make(SRC_FE, LOP_LINK, r.f, 0x93, r.a0);
    b.issue(link);
    b.drain();
    Op unlink = make(SRC_FE, LOP_UNLINK, r.f, 0x93);
    unlink.pair = true;
    Op second = make(SRC_FE, LOP_LINK, r.f, reuse ? 0x92 : 0x93, r.a1);
    second.amend = !reuse;
    b.issue(unlink);
    for (int s = 0; s < 4; s++) b.req.valid[s] = true;
    b.req.op[SRC_FE] = second;
    b.req.op[SRC_TE] = make(SRC_TE, LOP_PUSH, 0, 0, r.a0);
    b.req.op[SRC_EM] = make(SRC_EM, LOP_CHECKOUT, 0, 0, r.a0);
    b.req.op[SRC_AU] = make(SRC_AU, LOP_CLEAR, r.reserved, 0, r.rlist);
    b.req.hold = true;
    if (b.step() != SRC_FE) b.fail(reuse ? "LINK half of a reusing INSERT held by the audit hold"
                                         : "LINK half of an amend held by the audit hold");
    b.req.hold = false;
    b.drain();
    cleanup(b, r);
  }
  t.close(b, "arb_pair_hold");

  // LINK to list L, then a TICK whose range holds L: refused for 15 cycles
  t.open(b, "arb_range_check");
  for (int variant = 0; variant < 3; variant++) {
    unsigned list = variant == 2 ? r.dest : r.a0;
    uint64_t at;
    if (variant < 2) {
      Op link = make(SRC_FE, LOP_LINK, r.f, 0x95, list);
      at = b.issue(link);
    } else {
      Op link = make(SRC_FE, LOP_LINK, r.s[0], 0x94, r.a1);
      link.key = key_for(b.p, r.a1, 0);
      b.issue(link);
      b.issue(make(SRC_TE, LOP_CHECKOUT, 0, 0, r.a1));
      b.drain();
      at = b.issue(make(SRC_TE, LOP_MOVE, r.s[0], 0, r.a1));
    }
    Op tick = make(SRC_TE, LOP_TICK, 0, 0, variant == 1 ? list + 1 : list);
    tick.chk = true;
    tick.chk_lo = variant == 1 ? list + 1 : list;
    tick.chk_hi = variant == 1 ? list + 1 : list;
    if (variant == 1 && list + 1 >= unsigned(b.p.l1_base)) tick.chk_lo = tick.chk_hi = tick.list = 1;
    uint64_t granted = b.issue(tick);
    uint64_t age = granted - at;
    char text[120];
    if (variant != 1 && (age < 16 || age > 17)) {
      std::snprintf(text, sizeof text, "TICK with range on a linked list granted at age %llu, expected 16 or 17",
                    (unsigned long long)age);
      b.fail(text);
    }
    if (variant == 1 && age > 2) {
      std::snprintf(text, sizeof text, "TICK with a range clear of the LINK waited until age %llu",
                    (unsigned long long)age);
      b.fail(text);
    }
    b.drain();
    checkin_all(b);
    cleanup(b, r);
  }
  t.close(b, "arb_range_check");

  // An insert that reaches the cascade source after the last MOVE result
  // keeps the CHECKIN waiting until the cascade has moved it as well.
  t.open(b, "arb_cascade_checkin");
  for (int d = 1; d <= 7; d++) {
    int before = b.test_failures;
    Op link = make(SRC_FE, LOP_LINK, r.s[0], 0x90, r.a1);
    link.key = key_for(b.p, r.a1, 0);
    b.issue(link);
    b.issue(make(SRC_TE, LOP_CHECKOUT, 0, 0, r.a1));
    b.drain();
    uint64_t at = b.issue(make(SRC_TE, LOP_MOVE, r.s[0], 0, r.a1));
    Op late = make(SRC_FE, LOP_LINK, r.f, 0x91, r.a1);
    late.key = key_for(b.p, r.a1, 1);
    issue_at(b, at, d, late);
    b.offer(make(SRC_TE, LOP_CHECKIN, 0, 0, r.a1), 32, "an insert is still in the cascade register");
    Entry reg = b.register_entry(CO_CASC);
    if (reg.count != 1 || reg.head != r.f) b.fail("cascade register does not hold the late insert alone");
    uint64_t moved = b.issue(make(SRC_TE, LOP_MOVE, reg.head, 0, r.a1));
    Op checkin = make(SRC_TE, LOP_CHECKIN, 0, 0, r.a1);
    b.clear_requests();
    b.req.valid[SRC_TE] = true;
    b.req.op[SRC_TE] = checkin;
    uint64_t granted = ~0ull;
    for (int i = 0; i < 24 && granted == ~0ull; i++) {
      uint64_t now = b.cycle;
      if (b.step() == SRC_TE) granted = now;
    }
    b.req.valid[SRC_TE] = false;
    if (granted - moved != 7) {
      char text[120];
      std::snprintf(text, sizeof text, "CHECKIN of the emptied register granted at distance %lld from the MOVE, expected 7",
                    granted == ~0ull ? -1ll : (long long)(granted - moved));
      b.fail(text);
    }
    b.drain();
    expect_list(b, r.dest, {r.s[0], r.f});
    b.check_memory(r.nodes(), r.lists());
    if (b.test_failures != before && b.printed <= 10) std::printf("    (late insert at distance %d)\n", d);
    cleanup(b, r);
  }
  t.close(b, "arb_cascade_checkin");

  t.open(b, "arb_random_contention");
  {
    uint64_t contests = b.arb.contests, refusals = b.arb.range_refusals;
    {
      RandomDriver driver(b, 11, true);
      driver.run(cycles);
    }
    b.req.urgent = b.req.near_full = false;
    std::vector<uint32_t> all;
    for (int n = 0; n < b.p.nodes; n++) all.push_back(n);
    b.check_memory(all, b.all_lists());
    checkin_all(b);
    b.initialize();
    std::printf("  %llu contested cycles, %llu range refusals, %llu ambiguous range cycles\n",
                (unsigned long long)(b.arb.contests - contests), (unsigned long long)(b.arb.range_refusals - refusals),
                (unsigned long long)b.arb.ambiguous_range);
  }
  t.close(b, "arb_random_contention");

  // A stream of amends against steady background work gets two slots in
  // three, the background taking the contest after each LINK half.
  t.open(b, "arb_amend_stream");
  uint64_t turns = b.arb.amend_turns;
  int fe_grants = 0, slots = 60;
  b.req.urgent = b.req.near_full = false;
  for (int i = 0; i < slots; i++) {
    b.clear_requests();
    b.req.valid[SRC_FE] = b.req.valid[SRC_EM] = true;
    bool half = b.history.size() && b.pending.size() && b.pending.back().op.src == SRC_FE &&
                b.pending.back().op.pair && b.pending.back().issue + 1 == b.cycle;
    b.req.op[SRC_FE] = make(SRC_FE, half ? LOP_LINK : LOP_UNLINK, r.f, 0x93, r.a0);
    b.req.op[SRC_FE].pair = !half;
    b.req.op[SRC_FE].amend = half;
    b.req.op[SRC_EM] = make(SRC_EM, LOP_UNLINK, r.reserved, 0x92);
    if (b.step() == SRC_FE) fe_grants++;
  }
  b.drain();
  cleanup(b, r);
  b.history.clear();
  if (b.arb.amend_turns - turns < uint64_t(slots / 4) || fe_grants < 2 * slots / 3 - 1 || fe_grants > 2 * slots / 3 + 1) {
    char text[160];
    std::snprintf(text, sizeof text, "amend stream got %d of %d slots over %llu contests after a LINK half, expected %d",
                  fe_grants, slots, (unsigned long long)(b.arb.amend_turns - turns), 2 * slots / 3);
    b.fail(text);
  }
  t.close(b, "arb_amend_stream", " (" + std::to_string(fe_grants) + " of " + std::to_string(slots) + " slots to FE)");
}

static void run_tests(Bench& b, Tally& t, const std::string& only, long random_cycles, uint64_t seed) {
  b.reset();
  t.open(b, "init");
  b.initialize();
  b.check_memory(std::vector<uint32_t>(), b.all_lists());
  t.close(b, "init");
  bool light = b.p.nodes > 64;
  auto want = [&](const char* name) { return only.empty() || only == name; };
  if (want("pairs")) test_pairs(b, t, light);
  if (want("triples")) test_triples(b, t);
  if (want("directed")) test_directed(b, t);
  if (want("register")) test_register_ops(b, t);
  if (want("scrub")) test_scrub(b, t, light);
  if (want("errors")) test_errors(b, t);
  if (want("arbiter")) test_arbiter(b, t, random_cycles / 4);
  if (want("random")) test_random(b, t, random_cycles, seed);
  print_coverage(b);
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  Tally tally;
  std::string only;
  long random_cycles = TB_NODE_AW >= 16 ? 60000 : 300000;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) only = argv[++i];
    if (!std::strcmp(argv[i], "--cycles") && i + 1 < argc) random_cycles = std::atol(argv[++i]);
    if (!std::strcmp(argv[i], "--trace") && i + 1 < argc) bench.trace_from = std::atoll(argv[++i]);
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  std::printf("list engine unit: NODE_AW=%d L0..L3=%d,%d,%d,%d POOL_BITS=%d, %d lists\n", TB_NODE_AW, TB_L0_BITS,
              TB_L1_BITS, TB_L2_BITS, TB_L3_BITS, TB_POOL_BITS, bench.p.list_count);
  run_tests(bench, tally, only, random_cycles, seed);
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  bench.top->final();
  return tally.failed == 0 && tally.passed > 0 ? 0 : 1;
}
