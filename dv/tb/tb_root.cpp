// RAM words and checker variables reached through the Verilator root

#include "tb_root.h"

#include <cinttypes>

#include "Vmg_sweeper.h"
#include "Vmg_sweeper___024root.h"

namespace tb {

// Friend of Env, for its design instance
class Backdoor {
 public:
  static Vmg_sweeper___024root& root(Env& env) { return *env.dut_->rootp; }
};

namespace {

using Root = Vmg_sweeper___024root;

template <typename T>
struct Depth;
template <typename T, std::size_t N>
struct Depth<VlUnpacked<T, N>> {
  static constexpr std::size_t value = N;
};

constexpr std::size_t kNodeDepth =
    Depth<decltype(Root::mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem)>::value;
constexpr std::size_t kListDepth =
    Depth<decltype(Root::mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem)>::value;

// A handle or list id past the model's RAM would index outside its array
void check_address(Ram ram, unsigned addr) {
  std::size_t depth = ram == Ram::kSlots ? kListDepth : kNodeDepth;
  if (addr >= depth) throw Fail(format("%s word %u is past the %zu words of the model's RAM", ram_name(ram), addr, depth));
}

// SECDED as the design document gives it (Lists and nodes): data at the
// bottom, Hamming bits above, overall parity on top. Data bit i sits at the
// i-th position that is not a power of two, and check bit j covers the
// positions with bit j set.
uint64_t secded_encode(Ram ram, uint64_t data) {
  unsigned width = layout().data_width(ram);
  unsigned hamming = layout().code_width(ram) - width - 1;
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
  Root& root = Backdoor::root(env);
  root.mg_sweeper__DOT__u_list_integrity_checker__DOT__planted = 1;
  switch (ram) {
    case Ram::kNext: root.mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_next[addr] = 0; break;
    case Ram::kPrev: root.mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_prev[addr] = 0; break;
    case Ram::kInfo: root.mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_info[addr] = 0; break;
    default: root.mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__known_entry[addr] = 0; break;
  }
}

}  // namespace

// Word layouts

const Layout& layout() {
  static const Layout built = [] {
    Layout l;
    l.node_aw = Root::mg_sweeper__DOT__u_node_store__DOT__NODE_AW;
    l.list_count = Root::mg_sweeper__DOT__u_node_store__DOT__LIST_COUNT;
    l.page_shift = Root::mg_sweeper__DOT__u_node_store__DOT__PAGE_SHIFT;
    l.super_shift = Root::mg_sweeper__DOT__u_node_store__DOT__SUPER_SHIFT;
    l.hyper_shift = Root::mg_sweeper__DOT__u_node_store__DOT__HYPER_SHIFT;
    l.info_w = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_W;
    l.entry_w = Root::mg_sweeper__DOT__u_node_store__DOT__ENTRY_W;
    l.state_w = Root::mg_sweeper__DOT__u_node_store__DOT__STATE_W;
    l.list_w = Root::mg_sweeper__DOT__u_node_store__DOT__LIST_W;
    l.gen_w = Root::mg_sweeper__DOT__u_node_store__DOT__GEN_W;
    l.class_w = Root::mg_sweeper__DOT__u_node_store__DOT__CLASS_W;
    l.key_w = Root::mg_sweeper__DOT__u_node_store__DOT__KEY_W;
    l.count_w = Root::mg_sweeper__DOT__u_node_store__DOT__COUNT_W;
    l.state_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_STATE_LSB;
    l.list_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_LIST_LSB;
    l.gen_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_GEN_LSB;
    l.class_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_CLASS_LSB;
    l.key_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_KEY_LSB;
    l.head_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__ENTRY_HEAD_LSB;
    l.tail_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__ENTRY_TAIL_LSB;
    l.count_lsb = Root::mg_sweeper__DOT__u_node_store__DOT__ENTRY_COUNT_LSB;
    l.linked = Root::mg_sweeper__DOT__u_node_store__DOT__NODE_LINKED;
    l.ptr_code_w = Root::mg_sweeper__DOT__u_node_store__DOT__PTR_CODE_W;
    l.info_code_w = Root::mg_sweeper__DOT__u_node_store__DOT__INFO_CODE_W;
    l.entry_code_w = Root::mg_sweeper__DOT__u_node_store__DOT__ENTRY_CODE_W;
    if ((std::size_t(1) << l.node_aw) != kNodeDepth)
      throw Fail(format("NODE_AW is %u, the model's info RAM holds %zu words", l.node_aw, kNodeDepth));
    if (l.list_count != kListDepth)
      throw Fail(format("LIST_COUNT is %u, the model's slot table holds %zu", l.list_count, kListDepth));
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
  check_address(ram, addr);
  Root& root = Backdoor::root(env);
  switch (ram) {
    case Ram::kNext: return root.mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr];
    case Ram::kPrev: return root.mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr];
    case Ram::kInfo: return root.mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr];
    default: return root.mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr];
  }
}

void ram_write(Env& env, Ram ram, unsigned addr, uint64_t word) {
  check_address(ram, addr);
  Root& root = Backdoor::root(env);
  word &= mask(layout().code_width(ram));
  switch (ram) {
    case Ram::kNext: root.mg_sweeper__DOT__u_node_store__DOT__u_next_ram__DOT__mem[addr] = uint32_t(word); break;
    case Ram::kPrev: root.mg_sweeper__DOT__u_node_store__DOT__u_prev_ram__DOT__mem[addr] = uint32_t(word); break;
    case Ram::kInfo: root.mg_sweeper__DOT__u_node_store__DOT__u_info_ram__DOT__mem[addr] = word; break;
    default: root.mg_sweeper__DOT__u_slot_table__DOT__u_ram__DOT__mem[addr] = word; break;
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
  return word == secded_encode(ram, word & mask(width));
}

uint64_t clean_data(Env& env, Ram ram, unsigned addr) {
  uint64_t word = ram_read(env, ram, addr);
  if (!is_codeword(ram, word))
    throw Fail(format("%s word %u = 0x%" PRIx64 " is not a codeword of the SECDED code of the design document",
                      ram_name(ram), addr, word));
  return word & mask(layout().data_width(ram));
}

void write_data(Env& env, Ram ram, unsigned addr, uint64_t data) {
  ram_write(env, ram, addr, secded_encode(ram, data));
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
  return Backdoor::root(env).mg_sweeper__DOT__u_list_engine__DOT__u_list_checker__DOT__pair_holds;
}

}  // namespace tb
