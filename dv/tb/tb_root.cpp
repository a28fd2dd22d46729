// Design state reached through the Verilator root: RAM words and checker variables

#include "tb_root.h"

#include <cctype>
#include <cinttypes>
#include <cstring>
#include <map>
#include <memory>

#include "Vmg_sweeper.h"
#include "Vmg_sweeper___024root.h"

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

}  // namespace

// Word layouts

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

uint64_t clean_data(Env& env, Ram ram, unsigned addr) {
  uint64_t word = ram_read(env, ram, addr);
  if (!is_codeword(ram, word))
    throw Fail(format("%s word %u = 0x%" PRIx64 " is not a codeword of the SECDED code of doc/design.rst",
                      ram_name(ram), addr, word));
  return word & mask(layout().data_width(ram));
}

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

// Checker counters

uint32_t pair_holds(Env& env) {
  return dut_of(env).rootp->mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__pair_holds;
}

}  // namespace tb
