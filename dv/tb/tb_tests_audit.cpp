// Scrubber tests and the first request at page and period starts

#include <algorithm>
#include <cctype>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vmg_sweeper.h"
#include "Vmg_sweeper___024root.h"
#include "tb_steps.h"
#include "tb_tests.h"

// The localparams come from rtl/include/mg_defs.vh as this file is compiled.
// gcc passes its -I folders to the assembler, so the path resolves from
// dv/model as well as from the default build folder. Note that make does not
// see this dependency. The object is rebuilt when the model's root header
// changes, which it does with every RAM width.
asm(".pushsection .rodata\n"
    ".globl mg_defs_source\n"
    "mg_defs_source:\n"
    ".incbin \"../../rtl/include/mg_defs.vh\"\n"
    ".byte 0\n"
    ".popsection\n");
extern "C" const char mg_defs_source[];

using mg::Event;
using mg::kNsPerTick;

namespace tb {

namespace {

// Model access
//
// Env keeps its model private and its poke masks to fixed widths, which a
// wider info word or list entry would cut. We reach the model through an
// explicit instantiation, where access checks do not apply.
Vmg_sweeper& dut_of(Env& env);

template <std::unique_ptr<Vmg_sweeper> Env::*Member>
struct DutAccess {
  friend Vmg_sweeper& dut_of(Env& env) { return *(env.*Member); }
};
template struct DutAccess<&Env::dut_>;

template <typename T>
struct Depth;
template <typename T, std::size_t N>
struct Depth<VlUnpacked<T, N>> {
  static constexpr std::size_t value = N;
};

constexpr std::size_t kNodeDepth =
    Depth<decltype(Vmg_sweeper___024root::mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem)>::value;
constexpr std::size_t kListDepth =
    Depth<decltype(Vmg_sweeper___024root::mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem)>::value;

// Localparam evaluator

class Defs {
 public:
  Defs(const std::string& source, std::map<std::string, int64_t> top) : values_(std::move(top)) {
    std::string text = strip_comments(source);
    size_t at = 0;
    while ((at = text.find("localparam", at)) != std::string::npos) {
      size_t end = text.find(';', at);
      if (end == std::string::npos) break;
      if (at == 0 || !std::isalnum(static_cast<unsigned char>(text[at - 1]))) parse(text.substr(at + 10, end - at - 10));
      at = end + 1;
    }
  }

  int64_t operator[](const std::string& name) const {
    auto it = values_.find(name);
    if (it == values_.end()) throw Fail("localparam " + name + " not found in rtl/include/mg_defs.vh");
    return it->second;
  }

 private:
  struct Cursor {
    const std::string& s;
    size_t p;
    bool ok;
  };

  static std::string strip_comments(const std::string& source) {
    std::string text;
    for (size_t i = 0; i < source.size();) {
      if (source.compare(i, 2, "//") == 0) {
        i = source.find('\n', i);
        if (i == std::string::npos) break;
      } else if (source.compare(i, 2, "/*") == 0) {
        i = source.find("*/", i);
        if (i == std::string::npos) break;
        i += 2;
      } else {
        text += source[i++];
      }
    }
    return text;
  }

  void parse(const std::string& body) {
    Cursor c{body, 0, true};
    skip(c);
    if (c.p < body.size() && body[c.p] == '[') {
      c.p = body.find(']', c.p);
      if (c.p == std::string::npos) return;
      ++c.p;
    }
    skip(c);
    std::string name = ident(c);
    skip(c);
    if (name.empty() || c.p >= body.size() || body[c.p] != '=') return;
    ++c.p;
    int64_t value = ternary(c);
    skip(c);
    if (c.ok && c.p == body.size()) values_[name] = value;
  }

  static void skip(Cursor& c) {
    while (c.p < c.s.size() && std::isspace(static_cast<unsigned char>(c.s[c.p]))) ++c.p;
  }

  static std::string ident(Cursor& c) {
    size_t from = c.p;
    while (c.p < c.s.size() && (std::isalnum(static_cast<unsigned char>(c.s[c.p])) || c.s[c.p] == '_')) ++c.p;
    return c.s.substr(from, c.p - from);
  }

  static bool take(Cursor& c, const char* op) {
    skip(c);
    size_t n = std::strlen(op);
    if (c.s.compare(c.p, n, op) != 0) return false;
    // "<" must not take the first half of "<<" or "<="
    if (n == 1 && (op[0] == '<' || op[0] == '>') && c.p + 1 < c.s.size() &&
        (c.s[c.p + 1] == op[0] || c.s[c.p + 1] == '='))
      return false;
    c.p += n;
    return true;
  }

  int64_t ternary(Cursor& c) {
    int64_t cond = binary(c, 0);
    if (!take(c, "?")) return cond;
    int64_t a = ternary(c);
    if (!take(c, ":")) c.ok = false;
    int64_t b = ternary(c);
    return cond ? a : b;
  }

  int64_t binary(Cursor& c, int level) {
    static const std::vector<std::vector<const char*>> levels = {
        {"||"}, {"&&"}, {"|"}, {"^"}, {"&"}, {"==", "!="}, {"<=", ">=", "<", ">"}, {"<<", ">>"}, {"+", "-"},
        {"*", "/", "%"}};
    if (level == int(levels.size())) return unary(c);
    int64_t left = binary(c, level + 1);
    for (;;) {
      const char* found = nullptr;
      for (const char* op : levels[level]) {
        // "|" and "&" must not take the first half of "||" and "&&"
        skip(c);
        if ((std::strcmp(op, "|") == 0 || std::strcmp(op, "&") == 0) && c.s.compare(c.p, 2, std::string(2, op[0])) == 0)
          continue;
        if (take(c, op)) {
          found = op;
          break;
        }
      }
      if (!found) return left;
      int64_t right = binary(c, level + 1);
      std::string op = found;
      if (op == "||") left = left || right;
      else if (op == "&&") left = left && right;
      else if (op == "|") left |= right;
      else if (op == "^") left ^= right;
      else if (op == "&") left &= right;
      else if (op == "==") left = left == right;
      else if (op == "!=") left = left != right;
      else if (op == "<=") left = left <= right;
      else if (op == ">=") left = left >= right;
      else if (op == "<") left = left < right;
      else if (op == ">") left = left > right;
      else if (op == "<<") left <<= right;
      else if (op == ">>") left >>= right;
      else if (op == "+") left += right;
      else if (op == "-") left -= right;
      else if (op == "*") left *= right;
      else if (right == 0) c.ok = false;
      else if (op == "/") left /= right;
      else left %= right;
    }
  }

  int64_t unary(Cursor& c) {
    if (take(c, "-")) return -unary(c);
    if (take(c, "!")) return !unary(c);
    if (take(c, "~")) return ~unary(c);
    if (take(c, "(")) {
      int64_t v = ternary(c);
      if (!take(c, ")")) c.ok = false;
      return v;
    }
    skip(c);
    if (c.p < c.s.size() && (std::isdigit(static_cast<unsigned char>(c.s[c.p])) || c.s[c.p] == '\'')) return number(c);
    std::string name = ident(c);
    if (name.empty()) {
      c.ok = false;
      return 0;
    }
    if (take(c, "(")) {
      int64_t arg = ternary(c);
      if (!take(c, ")")) c.ok = false;
      if (name == "mg_clog2") return clog2(arg);
      if (name == "mg_secded_checks") return secded_checks(arg);
      c.ok = false;
      return 0;
    }
    auto it = values_.find(name);
    if (it == values_.end()) {
      c.ok = false;
      return 0;
    }
    return it->second;
  }

  static int64_t number(Cursor& c) {
    auto digits = [&](int base) {
      int64_t v = 0;
      bool any = false;
      while (c.p < c.s.size()) {
        char ch = char(std::tolower(static_cast<unsigned char>(c.s[c.p])));
        int d = ch >= '0' && ch <= '9' ? ch - '0' : ch >= 'a' && ch <= 'f' ? ch - 'a' + 10 : ch == '_' ? -2 : -1;
        if (d == -2) {
          ++c.p;
          continue;
        }
        if (d < 0 || d >= base) break;
        v = v * base + d;
        any = true;
        ++c.p;
      }
      if (!any) c.ok = false;
      return v;
    };
    int64_t v = c.s[c.p] == '\'' ? 0 : digits(10);
    if (c.p < c.s.size() && c.s[c.p] == '\'') {
      ++c.p;
      char base = c.p < c.s.size() ? char(std::tolower(static_cast<unsigned char>(c.s[c.p++]))) : 0;
      v = digits(base == 'h' ? 16 : base == 'b' ? 2 : base == 'o' ? 8 : 10);
    }
    return v;
  }

 public:
  static int64_t clog2(int64_t value) {
    int64_t r = 0;
    for (int64_t shifted = value - 1; shifted > 0; shifted >>= 1) ++r;
    return r;
  }

  // Hamming bits for the data width plus one overall parity bit
  static int64_t secded_checks(int64_t width) {
    int64_t hamming = 1;
    while ((int64_t(1) << hamming) < width + hamming + 1) ++hamming;
    return hamming + 1;
  }

 private:
  std::map<std::string, int64_t> values_;
};

// Word layouts

struct Layout {
  unsigned node_aw, list_count, page_shift, super_shift, hyper_shift;
  unsigned info_w, entry_w, state_w, list_w, gen_w, class_w, key_w, count_w;
  unsigned state_lsb, list_lsb, gen_lsb, class_lsb, key_lsb;
  unsigned head_lsb, tail_lsb, count_lsb;
  unsigned linked;
  unsigned ptr_code_w, info_code_w, entry_code_w;

  unsigned data_width(Ram ram) const { return ram == Ram::kInfo ? info_w : ram == Ram::kSlots ? entry_w : node_aw; }
  unsigned code_width(Ram ram) const {
    return ram == Ram::kInfo ? info_code_w : ram == Ram::kSlots ? entry_code_w : ptr_code_w;
  }
  uint64_t scrub_round_steps() const { return (uint64_t(1) << node_aw) + list_count; }
};

const Layout& layout() {
  static const Layout built = [] {
    // The top parameters at full size, NODE_AW from the model's node RAMs
    std::map<std::string, int64_t> top = {{"NODE_AW", Defs::clog2(int64_t(kNodeDepth))},
                                          {"L0_BITS", 8},
                                          {"L1_BITS", 6},
                                          {"L2_BITS", 6},
                                          {"L3_BITS", 6},
                                          {"POOL_BITS", 6},
                                          {"SESS_BITS", 3},
                                          {"DATE_BITS", 5},
                                          {"WIN_BITS", 5}};
    Defs d(mg_defs_source, top);
    Layout l;
    l.node_aw = unsigned(d["NODE_AW"]);
    l.list_count = unsigned(d["LIST_COUNT"]);
    l.page_shift = unsigned(d["PAGE_SHIFT"]);
    l.super_shift = unsigned(d["SUPER_SHIFT"]);
    l.hyper_shift = unsigned(d["HYPER_SHIFT"]);
    l.info_w = unsigned(d["INFO_W"]);
    l.entry_w = unsigned(d["ENTRY_W"]);
    l.state_w = unsigned(d["STATE_W"]);
    l.list_w = unsigned(d["LIST_W"]);
    l.gen_w = unsigned(d["GEN_W"]);
    l.class_w = unsigned(d["CLASS_W"]);
    l.key_w = unsigned(d["KEY_W"]);
    l.count_w = unsigned(d["COUNT_W"]);
    l.state_lsb = unsigned(d["INFO_STATE_LSB"]);
    l.list_lsb = unsigned(d["INFO_LIST_LSB"]);
    l.gen_lsb = unsigned(d["INFO_GEN_LSB"]);
    l.class_lsb = unsigned(d["INFO_CLASS_LSB"]);
    l.key_lsb = unsigned(d["INFO_KEY_LSB"]);
    l.head_lsb = unsigned(d["ENTRY_HEAD_LSB"]);
    l.tail_lsb = unsigned(d["ENTRY_TAIL_LSB"]);
    l.count_lsb = unsigned(d["ENTRY_COUNT_LSB"]);
    l.linked = unsigned(d["NODE_LINKED"]);
    l.ptr_code_w = unsigned(d["PTR_CODE_W"]);
    l.info_code_w = unsigned(d["INFO_CODE_W"]);
    l.entry_code_w = unsigned(d["ENTRY_CODE_W"]);
    if (l.list_count != kListDepth)
      throw Fail(format("mg_defs.vh gives %u lists, the model's slot table holds %zu", l.list_count, kListDepth));
    if (l.info_code_w > 64 || l.entry_code_w > 64 || l.ptr_code_w > 32)
      throw Fail("a stored word is wider than the test's RAM access");
    return l;
  }();
  return built;
}

uint64_t mask(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

uint64_t field(uint64_t word, unsigned lsb, unsigned width) { return word >> lsb & mask(width); }

uint64_t with_field(uint64_t word, unsigned lsb, unsigned width, uint64_t value) {
  return (word & ~(mask(width) << lsb)) | (value & mask(width)) << lsb;
}

// SECDED as doc/design.rst gives it: data at the bottom, Hamming bits above,
// overall parity on top. Data bit i sits at the i-th position that is not a
// power of two, and check bit j covers the positions with bit j set.
uint64_t secded_encode(uint64_t data, unsigned width) {
  unsigned hamming = unsigned(Defs::secded_checks(width)) - 1;
  uint64_t checks = 0;
  unsigned position = 2;
  for (unsigned i = 0; i < width; ++i) {
    do ++position;
    while ((position & (position - 1)) == 0);
    if (data >> i & 1) checks ^= position;
  }
  uint64_t word = (data & mask(width)) | (checks & mask(hamming)) << width;
  return word | uint64_t(__builtin_parityll(word)) << (width + hamming);
}

// RAM words

uint64_t ram_read(Env& env, Ram ram, unsigned addr) {
  auto* root = dut_of(env).rootp;
  switch (ram) {
    case Ram::kNext: return root->mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr];
    case Ram::kPrev: return root->mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr];
    case Ram::kInfo: return root->mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr];
    default: return root->mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr];
  }
}

void ram_write(Env& env, Ram ram, unsigned addr, uint64_t word) {
  auto* root = dut_of(env).rootp;
  word &= mask(layout().code_width(ram));
  switch (ram) {
    case Ram::kNext: root->mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr] = uint32_t(word); break;
    case Ram::kPrev: root->mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr] = uint32_t(word); break;
    case Ram::kInfo: root->mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr] = word; break;
    default: root->mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr] = word; break;
  }
}

// The list checker shadows every word from the write ports and checks each
// read against it. A planted word never passed those ports, so we clear its
// known flag, as after reset, and the checker skips it until its next write.
// The list integrity checker would report the planted fault itself, so it is
// switched off until the next reset.
void forget(Env& env, Ram ram, unsigned addr) {
  auto* root = dut_of(env).rootp;
  root->mg_sweeper__DOT__u_list_integrity_checker__DOT__planted = 1;
  switch (ram) {
    case Ram::kNext: root->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_next[addr] = 0; break;
    case Ram::kPrev: root->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_prev[addr] = 0; break;
    case Ram::kInfo: root->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_info[addr] = 0; break;
    default: root->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_entry[addr] = 0; break;
  }
}

const char* ram_name(Ram ram) {
  switch (ram) {
    case Ram::kNext: return "next";
    case Ram::kPrev: return "prev";
    case Ram::kInfo: return "info";
    default: return "entry";
  }
}

bool is_codeword(Ram ram, uint64_t word) {
  unsigned width = layout().data_width(ram);
  return word == secded_encode(word & mask(width), width);
}

// Data of a stored word, which must be a clean codeword before we plant anything
uint64_t clean_data(Env& env, Ram ram, unsigned addr) {
  uint64_t word = ram_read(env, ram, addr);
  if (!is_codeword(ram, word))
    throw Fail(format("%s word %u = 0x%" PRIx64 " is not a codeword of the SECDED code of doc/design.rst",
                      ram_name(ram), addr, word));
  return word & mask(layout().data_width(ram));
}

// A valid codeword with new data, which only a walk can tell from the truth
void write_data(Env& env, Ram ram, unsigned addr, uint64_t data) {
  ram_write(env, ram, addr, secded_encode(data, layout().data_width(ram)));
  forget(env, ram, addr);
}

unsigned list_of(Env& env, unsigned handle) {
  const Layout& l = layout();
  uint64_t info = clean_data(env, Ram::kInfo, handle);
  if (field(info, l.state_lsb, l.state_w) != l.linked)
    throw Fail(format("h=%u is not LINKED before the test plants a fault", handle));
  return unsigned(field(info, l.list_lsb, l.list_w));
}

// Handles of a list, head first, from the RAM words
std::vector<unsigned> walk(Env& env, unsigned list) {
  const Layout& l = layout();
  uint64_t entry = clean_data(env, Ram::kSlots, list);
  uint64_t count = field(entry, l.count_lsb, l.count_w);
  std::vector<unsigned> nodes;
  unsigned node = unsigned(field(entry, l.head_lsb, l.node_aw));
  for (uint64_t i = 0; i < count; ++i) {
    nodes.push_back(node);
    node = unsigned(clean_data(env, Ram::kNext, node));
  }
  return nodes;
}

// Common steps

void start(Env& env, uint64_t ns_per_cycle) {
  env.set_time_rate(ns_per_cycle);
  env.init();
  env.enable();
}

void start_at(Env& env, uint64_t tick) {
  env.jump_time(tick * kNsPerTick + 1);
  start(env, 0);
}

void insert_time_paced(Env& env, unsigned handle, uint64_t tick) {
  env.send(env.book.insert_time(handle, expiry_in(env, tick), env.cycle()));
  if (env.events_queued() > 64) env.run(64);
}

void sync_cur(Env& env) {
  for (int polls = 0; env.read(MG_GTD_STATUS) & MG_GTD_STATUS_CATCHING_UP; ++polls) {
    if (polls > 20000) throw Fail("STATUS.CATCHING_UP does not clear");
    env.run(32);
  }
  env.read_cur_tick();
}

// Moves time forward with time_ns frozen afterwards and waits for cur
void step_to(Env& env, uint64_t tick) {
  env.set_time_rate(0);
  uint64_t at = env.jump_time(tick * kNsPerTick + 1);
  if (at > env.cycle()) env.run(at - env.cycle() + 64);
  env.quiesce();
}

uint32_t scrub_lists(Env& env) { return env.read(MG_GTD_CNT_SCRUB_LISTS); }

void scrub(Env& env, bool on, unsigned interval) {
  env.write(MG_GTD_SCRUB_INTERVAL, interval);
  env.write(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | (on ? MG_GTD_CTRL_SCRUB_EN : 0));
}

// Two rounds at the bound of the specification, a step every interval cycles
uint64_t scrub_limit(unsigned interval, uint64_t rounds = 2) {
  return rounds * layout().scrub_round_steps() * std::max(interval, 1u) + 20000;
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

// Some list is counted long before a round ends, unless the walk stopped at a fault
void wait_scrub_running(Env& env, unsigned interval) {
  uint64_t limit = 5000 * std::max(interval, 1u) + 20000, end = env.cycle() + limit;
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
void rebuild(Env& env, uint32_t ctrl, const std::function<void()>& look = nullptr) {
  env.drain_errlog();
  env.write(MG_GTD_CTRL, ctrl | MG_GTD_CTRL_REBUILD_REQ);
  env.model.rebuild_request(env.apb_access_cycle());
  uint64_t end = env.cycle() + 200000;
  while (!(env.read(MG_GTD_STATUS) & MG_GTD_STATUS_REBUILD_READY)) {
    if (env.cycle() >= end) throw Fail("STATUS.REBUILD_READY not set within 200,000 cycles of REBUILD_REQ");
    env.run(8);
  }
  env.model.rebuild_ready(env.cycle());
  if (look) look();
  env.wait_until([&] { return !env.outstanding() && !env.book.replies_pending() && !env.request_waiting(); }, 20000,
                 "the book to answer every request before the snapshot");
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
  env.wait_events_sent(400000);
  end = env.cycle() + 2000;
  uint32_t status;
  while ((status = env.read(MG_GTD_STATUS)) & (MG_GTD_STATUS_FAULT | MG_GTD_STATUS_SNAPSHOT)) {
    if (env.cycle() >= end) throw Fail(format("STATUS = 0x%x long after SNAP_END", status));
    env.run(8);
  }
}

// Resting orders for the scrubber tests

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
  sync_cur(env);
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
  wait_audit_fault(env, 2, scrub_limit(interval), count ? "a planted count mismatch" : "a planted back pointer");
  if (env.read(MG_GTD_CNT_UNCORRECTABLE) || env.read(MG_GTD_CNT_CORRECTED))
    throw Fail("a planted mismatch with valid codewords was counted as a bit error");
  rebuild(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  release(env, r);
  uint32_t mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches != 1) throw Fail(format("CNT_SCRUB_MISMATCH = %u after the rebuild, expected 1", mismatches));
  // The final checks expect no mismatch, so the counters restart here
  env.clear_counters();
  env.final_checks();
}

}  // namespace

// Scrubber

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
  wait_scrub_lists(env, 2 * l.list_count, scrub_limit(interval, 3), "two rounds over every list");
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
  wait_audit_fault(env, 1, scrub_limit(interval), "a double-bit error in a next word");
  if (!env.read(MG_GTD_CNT_UNCORRECTABLE)) throw Fail("CNT_UNCORRECTABLE = 0 after the scrubber met a double-bit error");
  rebuild(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  release(env, r);
  env.final_checks();
}

// Scrubbing beside full-rate traffic with drains, cascades and a time step
void test_scrub_traffic(Env& env) {
  start(env, 4000);
  env.write(MG_GTD_IRQ_ENABLE, kScrubIrqs);
  TrafficMix mix;
  mix.insert = 40;
  mix.cancel = 15;
  mix.fill = 10;
  mix.amend = 20;
  mix.close = 1;
  mix.roll = 2;
  mix.stale = 2;
  mix.ahead_min = 2;
  mix.ahead_max = 1200;
  mix.resting_target = 1500;
  env.mix = mix;
  env.book.timing = {1, 40, true};
  env.set_grant(Grant::kRandom, 0.5);
  env.set_event_gap(2, 2);
  uint32_t before = 0;
  for (unsigned interval : {0u, 3u, 0u, 20u}) {
    scrub(env, true, interval);
    env.traffic(true);
    for (int chunk = 0; chunk < 200; ++chunk) {
      env.run(500);
      env.drain_errlog();
      if (chunk % 20 == 0 && (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT))
        throw Fail(format("FAULT under traffic, FAULT_INFO = 0x%x", env.read(MG_GTD_FAULT_INFO)));
    }
    uint32_t after = scrub_lists(env);
    env.info(format("SCRUB_INTERVAL %u: %u lists checked in 100,000 cycles", interval, after - before));
    if (after <= before) throw Fail(format("CNT_SCRUB_LISTS stays at %u under traffic with SCRUB_INTERVAL %u", after, interval));
    before = after;
    if (interval == 3) {
      // A forward step across a superpage, so cascades run at the block's own pace
      env.traffic(false);
      env.wait_events_sent();
      uint64_t cur = env.model.cur_hi(env.committed_cycle());
      uint64_t super = uint64_t(1) << layout().super_shift;
      uint64_t at = env.jump_time(((cur / super + 1) * super + 40) * kNsPerTick);
      env.run(at - env.cycle());
    }
  }
  env.traffic(false);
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

  scrub(env, true, interval);
  uint64_t bound = l.scrub_round_steps() * interval;
  uint64_t round_start = env.cycle(), worst = 0;
  wait_scrub_running(env, interval);
  for (unsigned round = 1; round <= 2; ++round) {
    uint32_t target = round * l.list_count, done;
    while ((done = scrub_lists(env)) < target) {
      if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT)
        throw Fail(format("FAULT in round %u of the long list, FAULT_INFO = 0x%x", round, env.read(MG_GTD_FAULT_INFO)));
      if (env.cycle() - round_start > bound)
        throw Fail(format("round %u unfinished after %" PRIu64 " cycles (%u of %u lists), the bound is %" PRIu64
                          " steps of %u cycles",
                          round, env.cycle() - round_start, done - (round - 1) * l.list_count, l.list_count,
                          l.scrub_round_steps(), interval));
      while (env.cycle() < next_change) env.run(std::min<uint64_t>(100, next_change - env.cycle()));
      change();
    }
    uint64_t took = env.cycle() - round_start;
    worst = std::max(worst, took);
    env.info(format("round %u over %u lists and a %u-order list took %" PRIu64 " cycles, %" PRIu64
                    " changes to the list so far",
                    round, l.list_count, orders, took, changes));
    round_start = env.cycle();
  }
  env.metric("scrub_round_cycles", double(worst), double(bound));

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
  uint64_t planted = env.cycle();
  env.info(format("count of list %u planted one above its length at cycle %" PRIu64, list, planted));

  // STATUS is polled every 16 cycles, so every change the block rejected in
  // FAULT is recent enough for the model to leave open
  for (;;) {
    if (env.read(MG_GTD_STATUS) & MG_GTD_STATUS_FAULT) break;
    if (env.cycle() - planted > 2 * bound)
      throw Fail(format("planted count of the long list not found in %" PRIu64 " cycles", env.cycle() - planted));
    if (env.cycle() >= next_change) change();
    env.run(16);
  }
  wait_audit_fault(env, 2, 100, "a count planted in the long list");
  env.info(format("found %" PRIu64 " cycles after the plant", env.cycle() - planted));
  rebuild(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  env.clear_counters();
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
  wait_scrub_lists(env, l.list_count + 50, scrub_limit(interval), "a round with SCRUB_EN set");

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
  wait_audit_fault(env, 2, scrub_limit(interval), "SCRUB_EN set again over a planted count mismatch");
  uint32_t held = scrub_lists(env);
  plant_back_pointer(env, r.day.front());
  env.run(60000);
  uint32_t in_fault = scrub_lists(env);
  if (in_fault != held) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u in FAULT", held, in_fault));
  uint32_t mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  uint32_t info = env.read(MG_GTD_FAULT_INFO);
  if (mismatches != 1 || info != (2u | 3u << 8))
    throw Fail(format("CNT_SCRUB_MISMATCH = %u and FAULT_INFO = 0x%x after a second plant in FAULT", mismatches, info));

  rebuild(env, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN, [&] {
    uint32_t now = scrub_lists(env);
    if (now != held) throw Fail(format("CNT_SCRUB_LISTS moved from %u to %u during the rebuild", held, now));
  });
  uint32_t resumed = scrub_lists(env);
  wait_scrub_lists(env, resumed + l.list_count, scrub_limit(interval), "a round after SNAP_END");
  release(env, r);
  mismatches = env.read(MG_GTD_CNT_SCRUB_MISMATCH);
  if (mismatches != 1) throw Fail(format("CNT_SCRUB_MISMATCH = %u after the rebuild, expected 1", mismatches));
  env.clear_counters();
  env.final_checks();
}

// First request of ticks that start a page, a level 1 period and a level 2
// period, with time at the real rate from shortly before the boundary on

namespace {

// 10^6 ns in 600,000 cycles, as 2, 2 and 1 ns per cycle in turn
class RealTime {
 public:
  explicit RealTime(Env& env) : env_(env) {}
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
      env_.set_time_rate(phase_ == 2 ? 1 : 2);
      phase_ = (phase_ + 1) % 3;
      env_.step();
    }
  }

 private:
  Env& env_;
  unsigned phase_ = 0;
};

}  // namespace

void test_perf_first_request_pages(Env& env) {
  const Layout& l = layout();
  const uint64_t page = uint64_t(1) << l.page_shift, super = uint64_t(1) << l.super_shift,
                 hyper = uint64_t(1) << l.hyper_shift;
  struct Boundary {
    const char* name;
    uint64_t tick;
    uint64_t lead;
    bool busy;
  };
  // Each boundary in a page, superpage or hyperpage away from any higher one
  const Boundary boundaries[] = {
      {"first_request_page_idle", 5 * hyper + 3 * super + 10 * page, 3 * page, false},
      {"first_request_page_traffic", 5 * hyper + 3 * super + 20 * page, 3 * page, true},
      {"first_request_period1_idle", 5 * hyper + 9 * super, 3 * page, false},
      {"first_request_period1_traffic", 5 * hyper + 13 * super, 3 * page, true},
      {"first_request_period2_idle", 6 * hyper, 3 * super, false},
      {"first_request_period2_traffic", 7 * hyper, 3 * super, true},
  };
  const unsigned orders = 4000, at_boundary = 8, before = 1000, first_handle = 60000;
  // 150,000 cycles at the real rate before the boundary edge
  const uint64_t margin_ns = 250000;

  start_at(env, boundaries[0].tick - boundaries[0].lead + 5);
  env.book.timing = {2, 2, false};
  RealTime real(env);
  for (const auto& b : boundaries) {
    step_to(env, b.tick - b.lead + 5);
    // The cascade of the new page waits for the drain of the last tick before it
    unsigned handle = first_handle;
    for (unsigned k = 0; k < orders; ++k) {
      uint64_t tick = k < at_boundary ? b.tick : b.tick + 1 + env.rng() % (page - 1);
      insert_time_paced(env, handle++, tick);
    }
    for (unsigned k = 0; k < before; ++k) insert_time_paced(env, handle++, b.tick - 1);
    env.wait_events_sent();
    env.run(200);
    env.drain_errlog();
    env.info(format("%s: orders of tick %" PRIu64 " filed in list %u", b.name, b.tick, list_of(env, first_handle)));

    uint64_t first = 0;
    env.on_request = [&](uint64_t cycle, const mg::Request& q, uint32_t) {
      if (!first && q.cls == mg::kTime && q.key == uint32_t(b.tick)) first = cycle;
    };
    if (b.busy) {
      TrafficMix mix;
      mix.amend = 0;
      mix.close = mix.roll = 0;
      mix.time = 100;
      mix.day = mix.gtd = 0;
      mix.ahead_min = 30;
      mix.ahead_max = 3000;
      // The measured orders sit above handle_count, out of reach of random cancels
      mix.handle_count = first_handle;
      // The book's resting count takes in the measured orders
      mix.resting_target = 4000 + orders + before;
      env.mix = mix;
      env.set_event_gap(2, 2);
      env.traffic(true);
    }
    uint64_t events = env.model.events_seen(), from = env.jump_time(b.tick * kNsPerTick - margin_ns);
    uint64_t edge = mg::kNever, end = env.cycle() + 400000;
    while (edge == mg::kNever || env.cycle() < edge + 400) {
      if (env.cycle() >= end) throw Fail(format("time did not reach tick %" PRIu64, b.tick));
      real.run(100);
      edge = env.model.timeline().crossing(b.tick);
    }
    env.traffic(false);
    env.on_request = nullptr;
    events = env.model.events_seen() - events;
    env.info(format("%s: %" PRIu64 " events in the %" PRIu64 " cycles from the step to the edge", b.name, events,
                    edge - from));
    if (b.busy && events * 2 < (edge - from) * 9 / 10) throw Fail("the book traffic fell below the full event rate");
    if (!first) throw Fail(format("no request for tick %" PRIu64 " within 400 cycles of its edge", b.tick));
    env.metric(b.name, double(first - edge), 40);
    env.set_time_rate(0);
    env.wait_events_sent();
    env.drain_errlog();
  }
  step_to(env, boundaries[5].tick + page + 2);
  env.final_checks();
}

}  // namespace tb
